// =============================================================================
// gdc_syn_tx_pfb.sv : flat-port synthesis wrapper for the synthesis bank
// =============================================================================

module gdc_syn_tx_pfb
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  localparam int BRANCH_W = $clog2(TX_BANK_BRANCHES)
) (
  input  logic                           clk,
  input  logic                           rst_n,
  input  logic                           run,
  input  logic [TX_SCALE_W-1:0]          out_scale,

  output logic                           timeline_tick,
  output logic [TX_PFB_FRAME_W-1:0]      timeline_pfb_frame,
  output logic [FRAME_NUMBER_W-1:0]      timeline_frame,
  output logic                           timeline_running,

  input  logic                           subband_valid,
  input  logic [TX_SUB_W-1:0]            subband_re,
  input  logic [TX_SUB_W-1:0]            subband_im,
  input  logic [BRANCH_W-1:0]            subband_index,
  input  logic                           subband_first,
  input  logic                           subband_last,
  input  logic [0:0]                     subband_tag,

  input  logic                           coef_req,
  input  logic                           coef_write,
  input  logic [TX_PFB_COEF_INDEX_W-1:0] coef_index,
  input  logic [REG_W-1:0]               coef_wdata,
  output logic                           coef_done,
  output logic [REG_W-1:0]               coef_rdata,
  output logic                           coef_error,

  output logic                           m_axis_tvalid,
  input  logic                           m_axis_tready,
  output logic [31:0]                    m_axis_tdata,
  output logic [0:0]                     m_axis_tuser,

  output logic                           clip_pulse,
  output logic                           clip_flag,
  input  logic                           clip_clear,
  output logic                           underflow_pulse,
  output logic                           underflow_flag,
  input  logic                           underflow_clear,
  output logic                           event_valid,
  output logic [$bits(event_t)-1:0]      event_entry
);

  gdc_tx_timeline_if                                             timeline_link (.clk(clk));
  gdc_stream_if #(.W(TX_SUB_W), .INDEX_W(BRANCH_W), .TAG_W(1))   subband_link  (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PFB_COEF_INDEX_W), .DATA_W(REG_W)) coef_link     (.clk(clk));
  gdc_event_if                                                   event_link    (.clk(clk));

  // ===========================================================================
  // Port mapping
  // ===========================================================================

  assign timeline_tick      = timeline_link.tick;
  assign timeline_pfb_frame = timeline_link.pfb_frame;
  assign timeline_frame     = timeline_link.frame;
  assign timeline_running   = timeline_link.running;

  assign subband_link.valid = subband_valid;
  assign subband_link.re    = subband_re;
  assign subband_link.im    = subband_im;
  assign subband_link.index = subband_index;
  assign subband_link.first = subband_first;
  assign subband_link.last  = subband_last;
  assign subband_link.tag   = subband_tag;

  assign coef_link.req   = coef_req;
  assign coef_link.write = coef_write;
  assign coef_link.index = coef_index;
  assign coef_link.wdata = coef_wdata;
  assign coef_done       = coef_link.done;
  assign coef_rdata      = coef_link.rdata;
  assign coef_error      = coef_link.error;

  assign event_valid = event_link.valid;
  assign event_entry = event_link.entry;

  gdc_tx_pfb u_pfb (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (run),
    .out_scale       (out_scale),
    .timeline        (timeline_link.bank),
    .subband_in      (subband_link.sink),
    .coef_access     (coef_link.completer),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tuser    (m_axis_tuser),
    .clip_pulse      (clip_pulse),
    .clip_flag       (clip_flag),
    .clip_clear      (clip_clear),
    .underflow_pulse (underflow_pulse),
    .underflow_flag  (underflow_flag),
    .underflow_clear (underflow_clear),
    .event_out       (event_link.source)
  );

endmodule
