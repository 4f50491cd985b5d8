// =============================================================================
// gdc_slot_if.sv : slot timeline and forward-job issue
// =============================================================================

interface gdc_slot_if (
  input logic clk
);

  import gdc_pkg::*;

  // Slot start, from the sub-band buffer
  logic                      start;
  logic [SUBBAND_W-1:0]      slot;
  logic [SUBBAND_W-1:0]      subband;
  logic [FRAME_NUMBER_W-1:0] frame;
  logic                      primed;

  // Forward-job decision, from the scheduler, in the cycle after start
  logic                      issue;

  // Forward job read done, from the sub-band buffer
  logic                      done;

  modport timer (
    output start,
    output slot,
    output subband,
    output frame,
    output primed,
    input  issue,
    output done
  );

  modport scheduler (
    input  start,
    input  slot,
    input  subband,
    input  frame,
    input  primed,
    output issue,
    input  done
  );

  modport monitor (
    input clk,
    input start,
    input slot,
    input subband,
    input frame,
    input primed,
    input issue,
    input done
  );

endinterface
