// =============================================================================
// gdc_syn_tx_subband.sv : flat-port synthesis wrapper for the overlap-add buffer
// =============================================================================

module gdc_syn_tx_subband
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  localparam int BRANCH_W = $clog2(TX_BANK_BRANCHES)
) (
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         run,

  input  logic                         block_valid,
  input  logic [TX_SUB_W-1:0]          block_re,
  input  logic [TX_SUB_W-1:0]          block_im,
  input  logic [TX_BIN_W-1:0]          block_index,
  input  logic                         block_first,
  input  logic                         block_last,
  input  logic [TX_BLOCK_TAG_W-1:0]    block_tag,

  input  logic                         timeline_tick,
  input  logic [TX_PFB_FRAME_W-1:0]    timeline_pfb_frame,
  input  logic [FRAME_NUMBER_W-1:0]    timeline_frame,
  input  logic                         timeline_running,

  output logic                         samples_valid,
  output logic [TX_SUB_W-1:0]          samples_re,
  output logic [TX_SUB_W-1:0]          samples_im,
  output logic [BRANCH_W-1:0]          samples_index,
  output logic                         samples_first,
  output logic                         samples_last,
  output logic [0:0]                   samples_tag,

  output logic                         event_valid,
  output logic [$bits(event_t)-1:0]    event_entry,
  output logic                         overrun_pulse
);

  gdc_stream_if #(.W(TX_SUB_W), .INDEX_W(TX_BIN_W), .TAG_W(TX_BLOCK_TAG_W)) block_link    (.clk(clk));
  gdc_stream_if #(.W(TX_SUB_W), .INDEX_W(BRANCH_W), .TAG_W(1))              samples_link  (.clk(clk));
  gdc_tx_timeline_if                                                        timeline_link (.clk(clk));
  gdc_event_if                                                              event_link    (.clk(clk));

  // ===========================================================================
  // Port mapping
  // ===========================================================================

  assign block_link.valid = block_valid;
  assign block_link.re    = block_re;
  assign block_link.im    = block_im;
  assign block_link.index = block_index;
  assign block_link.first = block_first;
  assign block_link.last  = block_last;
  assign block_link.tag   = block_tag;

  assign timeline_link.tick      = timeline_tick;
  assign timeline_link.pfb_frame = timeline_pfb_frame;
  assign timeline_link.frame     = timeline_frame;
  assign timeline_link.running   = timeline_running;

  assign samples_valid = samples_link.valid;
  assign samples_re    = samples_link.re;
  assign samples_im    = samples_link.im;
  assign samples_index = samples_link.index;
  assign samples_first = samples_link.first;
  assign samples_last  = samples_link.last;
  assign samples_tag   = samples_link.tag;

  assign event_valid = event_link.valid;
  assign event_entry = event_link.entry;

  gdc_tx_subband u_subband (
    .clk           (clk),
    .rst_n         (rst_n),
    .run           (run),
    .block_in      (block_link.sink),
    .timeline      (timeline_link.follower),
    .samples_out   (samples_link.source),
    .overrun_event (event_link.source),
    .overrun_pulse (overrun_pulse)
  );

endmodule
