// =============================================================================
// gdc_syn_tx_scheduler.sv : flat-port synthesis wrapper for the transmit scheduler
// =============================================================================

module gdc_syn_tx_scheduler
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         run,

  input  logic                         timeline_tick,
  input  logic [TX_PFB_FRAME_W-1:0]    timeline_pfb_frame,
  input  logic [FRAME_NUMBER_W-1:0]    timeline_frame,
  input  logic                         timeline_running,

  output logic                         job_valid,
  input  logic                         job_ready,
  output logic [TX_JOB_DESC_W-1:0]     job_desc,

  output logic                         inverse_valid,
  input  logic                         inverse_ready,
  output logic [TX_INVERSE_DESC_W-1:0] inverse_desc,
  output logic [JOB_LIST_W-1:0]        inverse_jobs,
  input  logic                         inverse_release_valid,
  input  logic [TX_POOL_BUF_W-1:0]     inverse_release_spectrum,

  input  logic                         done_valid,
  input  logic [CHANNEL_W-1:0]         done_channel,
  input  logic [TX_STATUS_W-1:0]       done_status,

  input  logic                         chan_req,
  input  logic                         chan_write,
  input  logic [CHAN_INDEX_W-1:0]      chan_index,
  input  logic [REG_W-1:0]             chan_wdata,
  output logic                         chan_done,
  output logic [REG_W-1:0]             chan_rdata,
  output logic                         chan_error,

  input  logic                         status_req,
  input  logic                         status_write,
  input  logic [STATUS_INDEX_W-1:0]    status_index,
  input  logic [REG_W-1:0]             status_wdata,
  output logic                         status_done,
  output logic [REG_W-1:0]             status_rdata,
  output logic                         status_error,

  input  logic                         commit_request,
  output logic                         commit_pending,
  output logic                         commit_applied,
  output logic                         commit_rejected,
  output logic [3:0]                   reject_reason,
  output logic [CHANNEL_FIELD_W-1:0]   reject_index,

  output logic [CHANNELS-1:0]          channel_enabled,
  output logic                         running,
  output logic                         event_valid,
  output logic [$bits(event_t)-1:0]    event_entry
);

  gdc_tx_timeline_if timeline_link (.clk(clk));
  gdc_tx_job_if      job_link      (.clk(clk));
  gdc_tx_inverse_if  inverse_link  (.clk(clk));
  gdc_tx_done_if     done_link     (.clk(clk));
  gdc_event_if       event_link    (.clk(clk));

  gdc_access_if #(.INDEX_W(CHAN_INDEX_W),   .DATA_W(REG_W)) chan_link   (.clk(clk));
  gdc_access_if #(.INDEX_W(STATUS_INDEX_W), .DATA_W(REG_W)) status_link (.clk(clk));

  // ===========================================================================
  // Port mapping
  // ===========================================================================

  assign timeline_link.tick      = timeline_tick;
  assign timeline_link.pfb_frame = timeline_pfb_frame;
  assign timeline_link.frame     = timeline_frame;
  assign timeline_link.running   = timeline_running;

  assign job_valid      = job_link.valid;
  assign job_link.ready = job_ready;
  assign job_desc       = job_link.desc;

  assign inverse_valid                 = inverse_link.valid;
  assign inverse_link.ready            = inverse_ready;
  assign inverse_desc                  = inverse_link.desc;
  assign inverse_jobs                  = inverse_link.jobs;
  assign inverse_link.release_valid    = inverse_release_valid;
  assign inverse_link.release_spectrum = inverse_release_spectrum;

  assign done_link.valid   = done_valid;
  assign done_link.channel = done_channel;
  assign done_link.status  = done_status;

  assign chan_link.req   = chan_req;
  assign chan_link.write = chan_write;
  assign chan_link.index = chan_index;
  assign chan_link.wdata = chan_wdata;
  assign chan_done       = chan_link.done;
  assign chan_rdata      = chan_link.rdata;
  assign chan_error      = chan_link.error;

  assign status_link.req   = status_req;
  assign status_link.write = status_write;
  assign status_link.index = status_index;
  assign status_link.wdata = status_wdata;
  assign status_done       = status_link.done;
  assign status_rdata      = status_link.rdata;
  assign status_error      = status_link.error;

  assign event_valid = event_link.valid;
  assign event_entry = event_link.entry;

  gdc_tx_scheduler u_scheduler (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (run),
    .timeline        (timeline_link.follower),
    .job             (job_link.source),
    .inverse         (inverse_link.scheduler),
    .done            (done_link.sink),
    .chan_access     (chan_link.completer),
    .status_access   (status_link.completer),
    .commit_request  (commit_request),
    .commit_pending  (commit_pending),
    .commit_applied  (commit_applied),
    .commit_rejected (commit_rejected),
    .reject_reason   (reject_reason),
    .reject_index    (reject_index),
    .channel_enabled (channel_enabled),
    .running         (running),
    .events          (event_link.source)
  );

endmodule
