// =============================================================================
// gdc_tx_timeline_if.sv : PFB frames made by the synthesis bank
// =============================================================================

interface gdc_tx_timeline_if (
  input logic clk
);

  import gdc_pkg::FRAME_NUMBER_W;
  import gdc_tx_pkg::*;

  // tick starts PFB frame pfb_frame of frame, counted from CTRL.RUN. The
  // sub-band buffer streams the frame's 256 sub-band samples after it.
  logic                      tick;
  logic [TX_PFB_FRAME_W-1:0] pfb_frame;
  logic [FRAME_NUMBER_W-1:0] frame;
  logic                      running;

  modport bank (
    output tick,
    output pfb_frame,
    output frame,
    output running
  );

  modport follower (
    input tick,
    input pfb_frame,
    input frame,
    input running
  );

  modport monitor (
    input clk,
    input tick,
    input pfb_frame,
    input frame,
    input running
  );

endinterface
