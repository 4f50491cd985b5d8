// =============================================================================
// gdc_eqy_tx_scheduler_issue.sv : flat-port shell of the job issue for eqy
// =============================================================================

module gdc_eqy_tx_scheduler_issue
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      run,
  input  logic                      run_rise,

  // Issue slots
  input  logic                      slot_push,
  input  logic                      slot_plan,
  input  logic [SUBBAND_W-1:0]      slot_subband,
  input  logic [FRAME_NUMBER_W-1:0] slot_frame,

  // Plan reads
  output logic                      index_read,
  output logic                      index_buffer,
  output logic [SUBBAND_W-1:0]      index_subband,
  input  logic [CHANNEL_W-1:0]      range_start,
  input  logic [JOB_LIST_W-1:0]     range_count,
  output logic                      list_read,
  output logic                      list_buffer,
  output logic [CHANNEL_W-1:0]      list_position,
  input  logic [CHANNEL_W-1:0]      list_channel,
  output logic                      entry_read,
  output logic                      entry_buffer,
  output logic [CHANNEL_W-1:0]      entry_channel,
  input  tx_chan_entry_t            entry,

  // Channel jobs
  output logic                      job_valid,
  input  logic                      job_ready,
  output tx_job_desc_t              job_desc,

  // Inverse jobs
  output logic                      inverse_valid,
  input  logic                      inverse_ready,
  output tx_inverse_desc_t          inverse_desc,
  output logic [JOB_LIST_W-1:0]     inverse_jobs,
  input  logic                      inverse_release_valid,
  input  logic [TX_POOL_BUF_W-1:0]  inverse_release_spectrum,

  // Job completions
  input  logic                      done_valid,
  input  logic [CHANNEL_W-1:0]      done_channel,
  input  tx_status_t                done_status,

  // Loads and state
  output logic                      issue_load,
  output logic [CHANNEL_W-1:0]      issue_channel,
  output logic                      issue_plan,
  input  logic                      issue_restart,
  output logic [1:0]                plan_busy,
  output logic                      idle
);

  gdc_tx_job_if     job (.clk(clk));
  gdc_tx_inverse_if inverse (.clk(clk));
  gdc_tx_done_if    done (.clk(clk));

  assign job_valid = job.valid;
  assign job.ready = job_ready;
  assign job_desc  = job.desc;

  assign inverse_valid            = inverse.valid;
  assign inverse.ready            = inverse_ready;
  assign inverse_desc             = inverse.desc;
  assign inverse_jobs             = inverse.jobs;
  assign inverse.release_valid    = inverse_release_valid;
  assign inverse.release_spectrum = inverse_release_spectrum;

  assign done.valid   = done_valid;
  assign done.channel = done_channel;
  assign done.status  = done_status;

  gdc_tx_scheduler_issue u_issue (
    .clk           (clk),
    .rst_n         (rst_n),
    .run           (run),
    .run_rise      (run_rise),
    .slot_push     (slot_push),
    .slot_plan     (slot_plan),
    .slot_subband  (slot_subband),
    .slot_frame    (slot_frame),
    .index_read    (index_read),
    .index_buffer  (index_buffer),
    .index_subband (index_subband),
    .range_start   (range_start),
    .range_count   (range_count),
    .list_read     (list_read),
    .list_buffer   (list_buffer),
    .list_position (list_position),
    .list_channel  (list_channel),
    .entry_read    (entry_read),
    .entry_buffer  (entry_buffer),
    .entry_channel (entry_channel),
    .entry         (entry),
    .job           (job.source),
    .inverse       (inverse.scheduler),
    .done          (done.sink),
    .issue_load    (issue_load),
    .issue_channel (issue_channel),
    .issue_plan    (issue_plan),
    .issue_restart (issue_restart),
    .plan_busy     (plan_busy),
    .idle          (idle)
  );

endmodule
