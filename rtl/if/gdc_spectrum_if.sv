// =============================================================================
// gdc_spectrum_if.sv : spectrum pool status to the scheduler
// =============================================================================

interface gdc_spectrum_if (
  input logic clk
);

  import gdc_pkg::*;

  // Spectrum complete in a pool buffer
  logic                      complete;
  logic [SPEC_BUF_W-1:0]     buffer;
  logic [SUBBAND_W-1:0]      subband;
  logic [FRAME_NUMBER_W-1:0] frame;
  logic                      overload;

  // Forward job dropped for want of a free buffer
  logic                      overrun;
  logic [SUBBAND_W-1:0]      overrun_subband;

  // Buffer released after its last channel job
  logic                      release_valid;
  logic [SPEC_BUF_W-1:0]     release_buffer;

  modport pool (
    output complete,
    output buffer,
    output subband,
    output frame,
    output overload,
    output overrun,
    output overrun_subband,
    output release_valid,
    output release_buffer
  );

  modport scheduler (
    input complete,
    input buffer,
    input subband,
    input frame,
    input overload,
    input overrun,
    input overrun_subband,
    input release_valid,
    input release_buffer
  );

  modport monitor (
    input clk,
    input complete,
    input buffer,
    input subband,
    input frame,
    input overload,
    input overrun,
    input overrun_subband,
    input release_valid,
    input release_buffer
  );

endinterface
