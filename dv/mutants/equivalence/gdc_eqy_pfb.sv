// =============================================================================
// gdc_eqy_pfb.sv : flat-port shell of the front end for eqy
// =============================================================================

module gdc_eqy_pfb
  import gdc_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        run,
  input  overload_cfg_t               overload_cfg,
  input  logic                        overflow_clear,
  input  logic                        overload_clear,
  output logic                        stopped,
  output logic                        overflow_flag,
  output logic [OVERFLOW_COUNT_W-1:0] overflow_count,
  output logic                        overload_flag,
  input  logic                        s_axis_tvalid,
  output logic                        s_axis_tready,
  input  logic [2*IN_W-1:0]           s_axis_tdata,
  input  logic                        s_axis_tuser,
  input  logic                        coef_req,
  input  logic                        coef_write,
  input  logic [PFB_COEF_INDEX_W-1:0] coef_index,
  input  logic [REG_W-1:0]            coef_wdata,
  output logic                        coef_done,
  output logic [REG_W-1:0]            coef_rdata,
  output logic                        coef_error,
  output logic                        event_valid,
  output event_t                      event_entry,
  output logic                        fold_valid,
  output logic signed [FOLD_W-1:0]    fold_re,
  output logic signed [FOLD_W-1:0]    fold_im,
  output logic [7:0]                  fold_index,
  output logic                        fold_first,
  output logic                        fold_last,
  output fold_tag_t                   fold_tag
);

  gdc_access_if #(.INDEX_W(PFB_COEF_INDEX_W), .DATA_W(REG_W)) coef_access (.clk(clk));
  gdc_event_if front_event (.clk(clk));
  gdc_stream_if #(.W(FOLD_W), .INDEX_W(8), .TAG_W($bits(fold_tag_t))) fold_link (.clk(clk));

  // The access interface defines error only with done, so it is observed only then
  assign coef_access.req   = coef_req;
  assign coef_access.write = coef_write;
  assign coef_access.index = coef_index;
  assign coef_access.wdata = coef_wdata;
  assign coef_done         = coef_access.done;
  assign coef_rdata        = coef_access.rdata;
  assign coef_error        = coef_access.error && coef_access.done;
  assign event_valid       = front_event.valid;
  assign event_entry       = front_event.entry;
  assign fold_valid        = fold_link.valid;
  assign fold_re           = fold_link.re;
  assign fold_im           = fold_link.im;
  assign fold_index        = fold_link.index;
  assign fold_first        = fold_link.first;
  assign fold_last         = fold_link.last;
  assign fold_tag          = fold_link.tag;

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
    .coef_access    (coef_access),
    .event_out      (front_event),
    .fold_out       (fold_link)
  );

endmodule
