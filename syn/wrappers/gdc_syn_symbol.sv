// =============================================================================
// gdc_syn_symbol.sv : flat-port synthesis wrapper for the symbol engine
// =============================================================================

module gdc_syn_symbol
  import gdc_pkg::*;
(
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic [$bits(loop_cfg_t)-1:0] loop_cfg,

  input  logic                         sample_valid,
  input  logic [COND_W-1:0]            sample_re,
  input  logic [COND_W-1:0]            sample_im,
  input  logic [5:0]                 sample_index,
  input  logic                         sample_first,
  input  logic                         sample_last,
  input  logic [JOB_DESC_W-1:0]        sample_tag,

  output logic                         symbol_load_req,
  output logic [CHANNEL_W-1:0]         symbol_load_channel,
  input  logic                         symbol_load_valid,
  input  logic [CTX_BEAT_INDEX_W-1:0]  symbol_load_index,
  input  logic [CTX_BEAT_W-1:0]        symbol_load_data,
  output logic                         symbol_store_valid,
  output logic [CHANNEL_W-1:0]         symbol_store_channel,
  output logic [CTX_BEAT_INDEX_W-1:0]  symbol_store_index,
  output logic [CTX_BEAT_W-1:0]        symbol_store_data,
  input  logic                         symbol_store_ready,

  output logic                         status_load_req,
  output logic [CHANNEL_W-1:0]         status_load_channel,
  input  logic                         status_load_valid,
  input  logic [CTX_BEAT_INDEX_W-1:0]  status_load_index,
  input  logic [CTX_BEAT_W-1:0]        status_load_data,
  output logic                         status_store_valid,
  output logic [CHANNEL_W-1:0]         status_store_channel,
  output logic [CTX_BEAT_INDEX_W-1:0]  status_store_index,
  output logic [CTX_BEAT_W-1:0]        status_store_data,
  input  logic                         status_store_ready,

  output logic                         credit_valid,
  output logic [CHANNEL_W-1:0]         credit_channel,

  output logic                         record_valid,
  output logic [$bits(record_t)-1:0]   record_data,
  output logic                         record_job_end,
  input  logic                         record_dropped,

  output logic                         event_valid,
  output logic [$bits(event_t)-1:0]    event_entry
);

  gdc_stream_if #(.W(COND_W), .INDEX_W(6), .TAG_W(JOB_DESC_W)) sample_link (.clk(clk));
  gdc_ctx_if                                                   symbol_link (.clk(clk));
  gdc_ctx_if                                                   status_link (.clk(clk));
  gdc_credit_if                                                credit_link (.clk(clk));
  gdc_record_if                                                record_link (.clk(clk));
  gdc_event_if                                                 event_link (.clk(clk));

  // ===========================================================================
  // Port mapping
  // ===========================================================================

  assign sample_link.valid = sample_valid;
  assign sample_link.re    = sample_re;
  assign sample_link.im    = sample_im;
  assign sample_link.index = sample_index;
  assign sample_link.first = sample_first;
  assign sample_link.last  = sample_last;
  assign sample_link.tag   = sample_tag;

  assign symbol_load_req         = symbol_link.load_req;
  assign symbol_load_channel     = symbol_link.load_channel;
  assign symbol_link.load_valid  = symbol_load_valid;
  assign symbol_link.load_index  = symbol_load_index;
  assign symbol_link.load_data   = symbol_load_data;
  assign symbol_store_valid      = symbol_link.store_valid;
  assign symbol_store_channel    = symbol_link.store_channel;
  assign symbol_store_index      = symbol_link.store_index;
  assign symbol_store_data       = symbol_link.store_data;
  assign symbol_link.store_ready = symbol_store_ready;

  assign status_load_req         = status_link.load_req;
  assign status_load_channel     = status_link.load_channel;
  assign status_link.load_valid  = status_load_valid;
  assign status_link.load_index  = status_load_index;
  assign status_link.load_data   = status_load_data;
  assign status_store_valid      = status_link.store_valid;
  assign status_store_channel    = status_link.store_channel;
  assign status_store_index      = status_link.store_index;
  assign status_store_data       = status_link.store_data;
  assign status_link.store_ready = status_store_ready;

  assign credit_valid   = credit_link.valid;
  assign credit_channel = credit_link.channel;

  assign record_valid        = record_link.valid;
  assign record_data       = record_link.record;
  assign record_job_end      = record_link.job_end;
  assign record_link.dropped = record_dropped;

  assign event_valid = event_link.valid;
  assign event_entry = event_link.entry;

  gdc_symbol_engine u_symbol (
    .clk            (clk),
    .rst_n          (rst_n),
    .loop_cfg       (loop_cfg),
    .samples        (sample_link.sink),
    .symbol_context (symbol_link.client),
    .status         (status_link.client),
    .credit         (credit_link.engine),
    .records        (record_link.source),
    .events         (event_link.source)
  );

endmodule
