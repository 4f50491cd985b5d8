// =============================================================================
// gdc_syn_condition.sv : flat-port synthesis wrapper for channel conditioning
// =============================================================================

module gdc_syn_condition
  import gdc_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,

  input  logic                        mf_valid,
  input  logic [MF_W-1:0]             mf_re,
  input  logic [MF_W-1:0]             mf_im,
  input  logic [6:0]                mf_index,
  input  logic                        mf_first,
  input  logic                        mf_last,
  input  logic [JOB_DESC_W-1:0]       mf_tag,

  output logic                        ctx_load_req,
  output logic [CHANNEL_W-1:0]        ctx_load_channel,
  input  logic                        ctx_load_valid,
  input  logic [CTX_BEAT_INDEX_W-1:0] ctx_load_index,
  input  logic [CTX_BEAT_W-1:0]       ctx_load_data,
  output logic                        ctx_store_valid,
  output logic [CHANNEL_W-1:0]        ctx_store_channel,
  output logic [CTX_BEAT_INDEX_W-1:0] ctx_store_index,
  output logic [CTX_BEAT_W-1:0]       ctx_store_data,
  input  logic                        ctx_store_ready,

  output logic                        sample_valid,
  output logic [COND_W-1:0]           sample_re,
  output logic [COND_W-1:0]           sample_im,
  output logic [5:0]                sample_index,
  output logic                        sample_first,
  output logic                        sample_last,
  output logic [JOB_DESC_W-1:0]       sample_tag
);

  gdc_stream_if #(.W(MF_W), .INDEX_W(7), .TAG_W(JOB_DESC_W))   mf_link     (.clk(clk));
  gdc_ctx_if                                                   ctx_link    (.clk(clk));
  gdc_stream_if #(.W(COND_W), .INDEX_W(6), .TAG_W(JOB_DESC_W)) sample_link (.clk(clk));

  // ===========================================================================
  // Port mapping
  // ===========================================================================

  assign mf_link.valid = mf_valid;
  assign mf_link.re    = mf_re;
  assign mf_link.im    = mf_im;
  assign mf_link.index = mf_index;
  assign mf_link.first = mf_first;
  assign mf_link.last  = mf_last;
  assign mf_link.tag   = mf_tag;

  assign ctx_load_req         = ctx_link.load_req;
  assign ctx_load_channel     = ctx_link.load_channel;
  assign ctx_link.load_valid  = ctx_load_valid;
  assign ctx_link.load_index  = ctx_load_index;
  assign ctx_link.load_data   = ctx_load_data;
  assign ctx_store_valid      = ctx_link.store_valid;
  assign ctx_store_channel    = ctx_link.store_channel;
  assign ctx_store_index      = ctx_link.store_index;
  assign ctx_store_data       = ctx_link.store_data;
  assign ctx_link.store_ready = ctx_store_ready;

  assign sample_valid = sample_link.valid;
  assign sample_re    = sample_link.re;
  assign sample_im    = sample_link.im;
  assign sample_index = sample_link.index;
  assign sample_first = sample_link.first;
  assign sample_last  = sample_link.last;
  assign sample_tag   = sample_link.tag;

  gdc_condition u_condition (
    .clk   (clk),
    .rst_n (rst_n),
    .mf    (mf_link.sink),
    .ctx   (ctx_link.client),
    .out   (sample_link.source)
  );

endmodule
