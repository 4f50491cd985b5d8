// =============================================================================
// gdc_eqy_scheduler.sv : flat-port shell of the scheduler for eqy
// =============================================================================

module gdc_eqy_scheduler
  import gdc_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        run,

  // Slot timeline
  input  logic                        slot_start,
  input  logic [SUBBAND_W-1:0]        slot_slot,
  input  logic [SUBBAND_W-1:0]        slot_subband,
  input  logic [FRAME_NUMBER_W-1:0]   slot_frame,
  input  logic                        slot_primed,
  input  logic                        slot_done,
  output logic                        slot_issue,

  // Spectrum pool
  input  logic                        spectrum_complete,
  input  logic [SPEC_BUF_W-1:0]       spectrum_buffer,
  input  logic [SUBBAND_W-1:0]        spectrum_subband,
  input  logic [FRAME_NUMBER_W-1:0]   spectrum_frame,
  input  logic                        spectrum_overload,
  input  logic                        spectrum_overrun,
  input  logic [SUBBAND_W-1:0]        spectrum_overrun_subband,
  input  logic                        spectrum_release_valid,
  input  logic [SPEC_BUF_W-1:0]       spectrum_release_buffer,

  // Jobs and credits
  output logic                        job_valid,
  input  logic                        job_ready,
  output job_desc_t                   job_desc,
  input  logic                        credit_valid,
  input  logic [CHANNEL_W-1:0]        credit_channel,

  // Context ports
  input  logic [2:0]                  ctx_load_req,
  input  logic [CHANNEL_W-1:0]        ctx_load_channel [3],
  output logic [2:0]                  ctx_load_valid,
  output logic [CTX_BEAT_INDEX_W-1:0] ctx_load_index [3],
  output logic [CTX_BEAT_W-1:0]       ctx_load_data [3],
  input  logic [2:0]                  ctx_store_valid,
  input  logic [CHANNEL_W-1:0]        ctx_store_channel [3],
  input  logic [CTX_BEAT_INDEX_W-1:0] ctx_store_index [3],
  input  logic [CTX_BEAT_W-1:0]       ctx_store_data [3],
  output logic [2:0]                  ctx_store_ready,

  // Register access
  input  logic                        chan_req,
  input  logic                        chan_write,
  input  logic [CHAN_INDEX_W-1:0]     chan_index,
  input  logic [REG_W-1:0]            chan_wdata,
  output logic                        chan_done,
  output logic [REG_W-1:0]            chan_rdata,
  output logic                        chan_error,
  input  logic                        status_req,
  input  logic                        status_write,
  input  logic [STATUS_INDEX_W-1:0]   status_index,
  input  logic [REG_W-1:0]            status_wdata,
  output logic                        status_done,
  output logic [REG_W-1:0]            status_rdata,
  output logic                        status_error,

  // Commit and events
  input  logic                        commit_request,
  output logic                        commit_pending,
  output logic                        commit_applied,
  output logic                        commit_rejected,
  output reject_reason_e              reject_reason,
  output logic [CHANNEL_FIELD_W-1:0]  reject_index,
  output logic                        event_valid,
  output event_t                      event_entry
);

  gdc_slot_if     slot (.clk(clk));
  gdc_spectrum_if spectrum (.clk(clk));
  gdc_job_if      job (.clk(clk));
  gdc_credit_if   credit (.clk(clk));
  gdc_ctx_if      cond_ctx (.clk(clk));
  gdc_ctx_if      sym_ctx (.clk(clk));
  gdc_ctx_if      status_ctx (.clk(clk));
  gdc_event_if    events (.clk(clk));

  gdc_access_if #(.INDEX_W(CHAN_INDEX_W), .DATA_W(REG_W))   chan_access (.clk(clk));
  gdc_access_if #(.INDEX_W(STATUS_INDEX_W), .DATA_W(REG_W)) status_access (.clk(clk));

  // ===========================================================================
  // Flat ports to interfaces
  // ===========================================================================

  assign slot.start               = slot_start;
  assign slot.slot                = slot_slot;
  assign slot.subband             = slot_subband;
  assign slot.frame               = slot_frame;
  assign slot.primed              = slot_primed;
  assign slot.done                = slot_done;
  assign slot_issue               = slot.issue;

  assign spectrum.complete        = spectrum_complete;
  assign spectrum.buffer          = spectrum_buffer;
  assign spectrum.subband         = spectrum_subband;
  assign spectrum.frame           = spectrum_frame;
  assign spectrum.overload        = spectrum_overload;
  assign spectrum.overrun         = spectrum_overrun;
  assign spectrum.overrun_subband = spectrum_overrun_subband;
  assign spectrum.release_valid   = spectrum_release_valid;
  assign spectrum.release_buffer  = spectrum_release_buffer;

  assign job_valid                = job.valid;
  assign job.ready                = job_ready;
  assign job_desc                 = job.desc;
  assign credit.valid             = credit_valid;
  assign credit.channel           = credit_channel;

  assign cond_ctx.load_req        = ctx_load_req[0];
  assign cond_ctx.load_channel    = ctx_load_channel[0];
  assign cond_ctx.store_valid     = ctx_store_valid[0];
  assign cond_ctx.store_channel   = ctx_store_channel[0];
  assign cond_ctx.store_index     = ctx_store_index[0];
  assign cond_ctx.store_data      = ctx_store_data[0];
  assign ctx_load_valid[0]        = cond_ctx.load_valid;
  assign ctx_load_index[0]        = cond_ctx.load_index;
  assign ctx_load_data[0]         = cond_ctx.load_data;
  assign ctx_store_ready[0]       = cond_ctx.store_ready;

  assign sym_ctx.load_req         = ctx_load_req[1];
  assign sym_ctx.load_channel     = ctx_load_channel[1];
  assign sym_ctx.store_valid      = ctx_store_valid[1];
  assign sym_ctx.store_channel    = ctx_store_channel[1];
  assign sym_ctx.store_index      = ctx_store_index[1];
  assign sym_ctx.store_data       = ctx_store_data[1];
  assign ctx_load_valid[1]        = sym_ctx.load_valid;
  assign ctx_load_index[1]        = sym_ctx.load_index;
  assign ctx_load_data[1]         = sym_ctx.load_data;
  assign ctx_store_ready[1]       = sym_ctx.store_ready;

  assign status_ctx.load_req      = ctx_load_req[2];
  assign status_ctx.load_channel  = ctx_load_channel[2];
  assign status_ctx.store_valid   = ctx_store_valid[2];
  assign status_ctx.store_channel = ctx_store_channel[2];
  assign status_ctx.store_index   = ctx_store_index[2];
  assign status_ctx.store_data    = ctx_store_data[2];
  assign ctx_load_valid[2]        = status_ctx.load_valid;
  assign ctx_load_index[2]        = status_ctx.load_index;
  assign ctx_load_data[2]         = status_ctx.load_data;
  assign ctx_store_ready[2]       = status_ctx.store_ready;

  assign chan_access.req          = chan_req;
  assign chan_access.write        = chan_write;
  assign chan_access.index        = chan_index;
  assign chan_access.wdata        = chan_wdata;
  assign chan_done                = chan_access.done;
  assign chan_rdata               = chan_access.rdata;
  assign chan_error               = chan_access.error;
  assign status_access.req        = status_req;
  assign status_access.write      = status_write;
  assign status_access.index      = status_index;
  assign status_access.wdata      = status_wdata;
  assign status_done              = status_access.done;
  assign status_rdata             = status_access.rdata;
  assign status_error             = status_access.error;

  assign event_valid              = events.valid;
  assign event_entry              = events.entry;

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  gdc_scheduler u_scheduler (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (run),
    .slot            (slot),
    .spectrum        (spectrum),
    .job             (job),
    .credit          (credit),
    .cond_ctx        (cond_ctx),
    .sym_ctx         (sym_ctx),
    .status_ctx      (status_ctx),
    .chan_access     (chan_access),
    .status_access   (status_access),
    .commit_request  (commit_request),
    .commit_pending  (commit_pending),
    .commit_applied  (commit_applied),
    .commit_rejected (commit_rejected),
    .reject_reason   (reject_reason),
    .reject_index    (reject_index),
    .events          (events)
  );

endmodule
