// =============================================================================
// gdc_syn_tx_place.sv : flat-port synthesis wrapper for bin placement
// =============================================================================

module gdc_syn_tx_place
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  localparam int POINT_W = $clog2(TX_JOB_POINTS)
) (
  input  logic                          clk,
  input  logic                          rst_n,

  input  logic                          bins_valid,
  input  logic [TX_CHAN_BIN_W-1:0]      bins_re,
  input  logic [TX_CHAN_BIN_W-1:0]      bins_im,
  input  logic [POINT_W-1:0]            bins_index,
  input  logic                          bins_first,
  input  logic                          bins_last,
  input  logic [TX_CHAN_TAG_W-1:0]      bins_tag,

  input  logic                          profile_req,
  input  logic                          profile_write,
  input  logic [TX_PROFILE_INDEX_W-1:0] profile_index,
  input  logic [REG_W-1:0]              profile_wdata,
  output logic                          profile_done,
  output logic [REG_W-1:0]              profile_rdata,
  output logic                          profile_error,

  input  logic                          inverse_valid,
  output logic                          inverse_ready,
  input  logic [TX_INVERSE_DESC_W-1:0]  inverse_desc,
  input  logic [JOB_LIST_W-1:0]         inverse_jobs,
  output logic                          inverse_release_valid,
  output logic [TX_POOL_BUF_W-1:0]      inverse_release_spectrum,

  output logic                          spectrum_valid,
  output logic [TX_POOL_W-1:0]          spectrum_re,
  output logic [TX_POOL_W-1:0]          spectrum_im,
  output logic [TX_BIN_W-1:0]           spectrum_index,
  output logic                          spectrum_first,
  output logic                          spectrum_last,
  output logic [TX_BLOCK_TAG_W-1:0]     spectrum_tag
);

  gdc_stream_if #(.W(TX_CHAN_BIN_W), .INDEX_W(POINT_W),  .TAG_W(TX_CHAN_TAG_W))  bins_link     (.clk(clk));
  gdc_stream_if #(.W(TX_POOL_W),     .INDEX_W(TX_BIN_W), .TAG_W(TX_BLOCK_TAG_W)) spectrum_link (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PROFILE_INDEX_W), .DATA_W(REG_W))                  profile_link  (.clk(clk));
  gdc_tx_inverse_if                                                              inverse_link  (.clk(clk));

  // ===========================================================================
  // Port mapping
  // ===========================================================================

  assign bins_link.valid = bins_valid;
  assign bins_link.re    = bins_re;
  assign bins_link.im    = bins_im;
  assign bins_link.index = bins_index;
  assign bins_link.first = bins_first;
  assign bins_link.last  = bins_last;
  assign bins_link.tag   = bins_tag;

  assign profile_link.req   = profile_req;
  assign profile_link.write = profile_write;
  assign profile_link.index = profile_index;
  assign profile_link.wdata = profile_wdata;
  assign profile_done       = profile_link.done;
  assign profile_rdata      = profile_link.rdata;
  assign profile_error      = profile_link.error;

  assign inverse_link.valid       = inverse_valid;
  assign inverse_ready            = inverse_link.ready;
  assign inverse_link.desc        = inverse_desc;
  assign inverse_link.jobs        = inverse_jobs;
  assign inverse_release_valid    = inverse_link.release_valid;
  assign inverse_release_spectrum = inverse_link.release_spectrum;

  assign spectrum_valid = spectrum_link.valid;
  assign spectrum_re    = spectrum_link.re;
  assign spectrum_im    = spectrum_link.im;
  assign spectrum_index = spectrum_link.index;
  assign spectrum_first = spectrum_link.first;
  assign spectrum_last  = spectrum_link.last;
  assign spectrum_tag   = spectrum_link.tag;

  gdc_tx_place u_place (
    .clk          (clk),
    .rst_n        (rst_n),
    .bins_in      (bins_link.sink),
    .profile      (profile_link.completer),
    .inverse      (inverse_link.place),
    .spectrum_out (spectrum_link.source)
  );

endmodule
