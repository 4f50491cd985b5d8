// =============================================================================
// gdc_syn_pfb.sv : flat-port synthesis wrapper for the polyphase front end
// =============================================================================

module gdc_syn_pfb
  import gdc_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             run,
  input  logic [$bits(overload_cfg_t)-1:0] overload_cfg,
  input  logic                             overflow_clear,
  input  logic                             overload_clear,
  output logic                             stopped,
  output logic                             overflow_flag,
  output logic [OVERFLOW_COUNT_W-1:0]      overflow_count,
  output logic                             overload_flag,
  input  logic                             s_axis_tvalid,
  output logic                             s_axis_tready,
  input  logic [2*IN_W-1:0]                s_axis_tdata,
  input  logic                             s_axis_tuser,

  input  logic                             coef_req,
  input  logic                             coef_write,
  input  logic [PFB_COEF_INDEX_W-1:0]      coef_index,
  input  logic [REG_W-1:0]                 coef_wdata,
  output logic                             coef_done,
  output logic [REG_W-1:0]                 coef_rdata,
  output logic                             coef_error,

  output logic                             event_valid,
  output logic [$bits(event_t)-1:0]        event_entry,

  output logic                             fold_valid,
  output logic [FOLD_W-1:0]                fold_re,
  output logic [FOLD_W-1:0]                fold_im,
  output logic [7:0]                     fold_index,
  output logic                             fold_first,
  output logic                             fold_last,
  output logic [$bits(fold_tag_t)-1:0]     fold_tag
);

  gdc_access_if #(.INDEX_W(PFB_COEF_INDEX_W), .DATA_W(REG_W))         coef_link  (.clk(clk));
  gdc_event_if                                                        event_link (.clk(clk));
  gdc_stream_if #(.W(FOLD_W), .INDEX_W(8), .TAG_W($bits(fold_tag_t))) fold_link  (.clk(clk));

  // ===========================================================================
  // Port mapping
  // ===========================================================================

  assign coef_link.req   = coef_req;
  assign coef_link.write = coef_write;
  assign coef_link.index = coef_index;
  assign coef_link.wdata = coef_wdata;
  assign coef_done       = coef_link.done;
  assign coef_rdata      = coef_link.rdata;
  assign coef_error      = coef_link.error;

  assign event_valid = event_link.valid;
  assign event_entry = event_link.entry;

  assign fold_valid = fold_link.valid;
  assign fold_re    = fold_link.re;
  assign fold_im    = fold_link.im;
  assign fold_index = fold_link.index;
  assign fold_first = fold_link.first;
  assign fold_last  = fold_link.last;
  assign fold_tag   = fold_link.tag;

  gdc_pfb u_pfb (
    .clk            (clk),
    .rst_n          (rst_n),
    .run            (run),
    .overload_cfg   (overload_cfg),
    .overflow_clear (overflow_clear),
    .overload_clear (overload_clear),
    .stopped        (stopped),
    .overflow_flag  (overflow_flag),
    .overflow_count (overflow_count),
    .overload_flag  (overload_flag),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tdata   (s_axis_tdata),
    .s_axis_tuser   (s_axis_tuser),
    .coef_access    (coef_link.completer),
    .event_out      (event_link.source),
    .fold_out       (fold_link.source)
  );

endmodule
