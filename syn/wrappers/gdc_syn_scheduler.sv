// =============================================================================
// gdc_syn_scheduler.sv : flat-port synthesis wrapper for the scheduler
// =============================================================================

module gdc_syn_scheduler
  import gdc_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              run,
  input  logic                              commit_request,
  output logic                              commit_pending,
  output logic                              commit_applied,
  output logic                              commit_rejected,
  output logic [$bits(reject_reason_e)-1:0] reject_reason,
  output logic [CHANNEL_FIELD_W-1:0]        reject_index,

  input  logic                              slot_start,
  input  logic [SUBBAND_W-1:0]              slot_slot,
  input  logic [SUBBAND_W-1:0]              slot_subband,
  input  logic [FRAME_NUMBER_W-1:0]         slot_frame,
  input  logic                              slot_primed,
  output logic                              slot_issue,
  input  logic                              slot_done,

  input  logic                              spectrum_complete,
  input  logic [SPEC_BUF_W-1:0]             spectrum_buffer,
  input  logic [SUBBAND_W-1:0]              spectrum_subband,
  input  logic [FRAME_NUMBER_W-1:0]         spectrum_frame,
  input  logic                              spectrum_overload,
  input  logic                              spectrum_overrun,
  input  logic [SUBBAND_W-1:0]              spectrum_overrun_subband,
  input  logic                              spectrum_release_valid,
  input  logic [SPEC_BUF_W-1:0]             spectrum_release_buffer,

  output logic                              job_valid,
  input  logic                              job_ready,
  output logic [JOB_DESC_W-1:0]             job_desc,

  input  logic                              credit_valid,
  input  logic [CHANNEL_W-1:0]              credit_channel,

  input  logic                              cond_load_req,
  input  logic [CHANNEL_W-1:0]              cond_load_channel,
  output logic                              cond_load_valid,
  output logic [CTX_BEAT_INDEX_W-1:0]       cond_load_index,
  output logic [CTX_BEAT_W-1:0]             cond_load_data,
  input  logic                              cond_store_valid,
  input  logic [CHANNEL_W-1:0]              cond_store_channel,
  input  logic [CTX_BEAT_INDEX_W-1:0]       cond_store_index,
  input  logic [CTX_BEAT_W-1:0]             cond_store_data,
  output logic                              cond_store_ready,

  input  logic                              sym_load_req,
  input  logic [CHANNEL_W-1:0]              sym_load_channel,
  output logic                              sym_load_valid,
  output logic [CTX_BEAT_INDEX_W-1:0]       sym_load_index,
  output logic [CTX_BEAT_W-1:0]             sym_load_data,
  input  logic                              sym_store_valid,
  input  logic [CHANNEL_W-1:0]              sym_store_channel,
  input  logic [CTX_BEAT_INDEX_W-1:0]       sym_store_index,
  input  logic [CTX_BEAT_W-1:0]             sym_store_data,
  output logic                              sym_store_ready,

  input  logic                              status_load_req,
  input  logic [CHANNEL_W-1:0]              status_load_channel,
  output logic                              status_load_valid,
  output logic [CTX_BEAT_INDEX_W-1:0]       status_load_index,
  output logic [CTX_BEAT_W-1:0]             status_load_data,
  input  logic                              status_store_valid,
  input  logic [CHANNEL_W-1:0]              status_store_channel,
  input  logic [CTX_BEAT_INDEX_W-1:0]       status_store_index,
  input  logic [CTX_BEAT_W-1:0]             status_store_data,
  output logic                              status_store_ready,

  input  logic                              chan_req,
  input  logic                              chan_write,
  input  logic [CHAN_INDEX_W-1:0]           chan_index,
  input  logic [REG_W-1:0]                  chan_wdata,
  output logic                              chan_done,
  output logic [REG_W-1:0]                  chan_rdata,
  output logic                              chan_error,

  input  logic                              status_access_req,
  input  logic                              status_access_write,
  input  logic [STATUS_INDEX_W-1:0]         status_access_index,
  input  logic [REG_W-1:0]                  status_access_wdata,
  output logic                              status_access_done,
  output logic [REG_W-1:0]                  status_access_rdata,
  output logic                              status_access_error,

  output logic                              event_valid,
  output logic [$bits(event_t)-1:0]         event_entry
);

  gdc_slot_if                                               slot_link          (.clk(clk));
  gdc_spectrum_if                                           spectrum_link      (.clk(clk));
  gdc_job_if                                                job_link           (.clk(clk));
  gdc_credit_if                                             credit_link        (.clk(clk));
  gdc_ctx_if                                                cond_link          (.clk(clk));
  gdc_ctx_if                                                sym_link           (.clk(clk));
  gdc_ctx_if                                                status_link        (.clk(clk));
  gdc_access_if #(.INDEX_W(CHAN_INDEX_W), .DATA_W(REG_W))   chan_link          (.clk(clk));
  gdc_access_if #(.INDEX_W(STATUS_INDEX_W), .DATA_W(REG_W)) status_access_link (.clk(clk));
  gdc_event_if                                              event_link         (.clk(clk));

  // ===========================================================================
  // Port mapping
  // ===========================================================================

  assign slot_link.start   = slot_start;
  assign slot_link.slot    = slot_slot;
  assign slot_link.subband = slot_subband;
  assign slot_link.frame   = slot_frame;
  assign slot_link.primed  = slot_primed;
  assign slot_issue        = slot_link.issue;
  assign slot_link.done    = slot_done;

  assign spectrum_link.complete        = spectrum_complete;
  assign spectrum_link.buffer          = spectrum_buffer;
  assign spectrum_link.subband         = spectrum_subband;
  assign spectrum_link.frame           = spectrum_frame;
  assign spectrum_link.overload        = spectrum_overload;
  assign spectrum_link.overrun         = spectrum_overrun;
  assign spectrum_link.overrun_subband = spectrum_overrun_subband;
  assign spectrum_link.release_valid   = spectrum_release_valid;
  assign spectrum_link.release_buffer  = spectrum_release_buffer;

  assign job_valid      = job_link.valid;
  assign job_link.ready = job_ready;
  assign job_desc       = job_link.desc;

  assign credit_link.valid   = credit_valid;
  assign credit_link.channel = credit_channel;

  assign cond_link.load_req      = cond_load_req;
  assign cond_link.load_channel  = cond_load_channel;
  assign cond_load_valid         = cond_link.load_valid;
  assign cond_load_index         = cond_link.load_index;
  assign cond_load_data          = cond_link.load_data;
  assign cond_link.store_valid   = cond_store_valid;
  assign cond_link.store_channel = cond_store_channel;
  assign cond_link.store_index   = cond_store_index;
  assign cond_link.store_data    = cond_store_data;
  assign cond_store_ready        = cond_link.store_ready;

  assign sym_link.load_req      = sym_load_req;
  assign sym_link.load_channel  = sym_load_channel;
  assign sym_load_valid         = sym_link.load_valid;
  assign sym_load_index         = sym_link.load_index;
  assign sym_load_data          = sym_link.load_data;
  assign sym_link.store_valid   = sym_store_valid;
  assign sym_link.store_channel = sym_store_channel;
  assign sym_link.store_index   = sym_store_index;
  assign sym_link.store_data    = sym_store_data;
  assign sym_store_ready        = sym_link.store_ready;

  assign status_link.load_req      = status_load_req;
  assign status_link.load_channel  = status_load_channel;
  assign status_load_valid         = status_link.load_valid;
  assign status_load_index         = status_link.load_index;
  assign status_load_data          = status_link.load_data;
  assign status_link.store_valid   = status_store_valid;
  assign status_link.store_channel = status_store_channel;
  assign status_link.store_index   = status_store_index;
  assign status_link.store_data    = status_store_data;
  assign status_store_ready        = status_link.store_ready;

  assign chan_link.req   = chan_req;
  assign chan_link.write = chan_write;
  assign chan_link.index = chan_index;
  assign chan_link.wdata = chan_wdata;
  assign chan_done       = chan_link.done;
  assign chan_rdata      = chan_link.rdata;
  assign chan_error      = chan_link.error;

  assign status_access_link.req   = status_access_req;
  assign status_access_link.write = status_access_write;
  assign status_access_link.index = status_access_index;
  assign status_access_link.wdata = status_access_wdata;
  assign status_access_done       = status_access_link.done;
  assign status_access_rdata      = status_access_link.rdata;
  assign status_access_error      = status_access_link.error;

  assign event_valid = event_link.valid;
  assign event_entry = event_link.entry;

  gdc_scheduler u_scheduler (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (run),
    .commit_request  (commit_request),
    .commit_pending  (commit_pending),
    .commit_applied  (commit_applied),
    .commit_rejected (commit_rejected),
    .reject_reason   (reject_reason),
    .reject_index    (reject_index),
    .slot            (slot_link.scheduler),
    .spectrum        (spectrum_link.scheduler),
    .job             (job_link.source),
    .credit          (credit_link.scheduler),
    .cond_ctx        (cond_link.manager),
    .sym_ctx         (sym_link.manager),
    .status_ctx      (status_link.manager),
    .chan_access     (chan_link.completer),
    .status_access   (status_access_link.completer),
    .events          (event_link.source)
  );

endmodule
