// =============================================================================
// gdc_tx_scheduler.sv : transmit scheduler and context manager
// =============================================================================

module gdc_tx_scheduler
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  parameter int ADMIT_POOL   = TX_POOL,
  parameter int ADMIT_MARGIN = 6,
  parameter int DRAIN_CLOCKS = 8192
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       run,

  gdc_tx_timeline_if.follower        timeline,
  gdc_tx_job_if.source               job,
  gdc_tx_inverse_if.scheduler        inverse,
  gdc_tx_done_if.sink                done,
  gdc_access_if.completer            chan_access,
  gdc_access_if.completer            status_access,

  input  logic                       commit_request,
  output logic                       commit_pending,
  output logic                       commit_applied,
  output logic                       commit_rejected,
  output logic [3:0]                 reject_reason,
  output logic [CHANNEL_FIELD_W-1:0] reject_index,

  output logic [CHANNELS-1:0]        channel_enabled,
  output logic                       running,

  gdc_event_if.source                events
);

  localparam int SLOT_SHIFT = $clog2(TX_SLOT_PFB_FRAMES);

  function automatic logic [SUBBAND_W-1:0] reverse(input logic [SUBBAND_W-1:0] value);
    for (int bit_index = 0; bit_index < SUBBAND_W; bit_index++) begin
      reverse[bit_index] = value[SUBBAND_W-1-bit_index];
    end
  endfunction

  // ===========================================================================
  // Shadow table and builder
  // ===========================================================================

  logic                  clear_done;
  logic                  shadow_read;
  logic [CHANNEL_W-1:0]  shadow_channel;
  logic                  shadow_grant;
  tx_chan_entry_t        shadow_entry;

  logic                  build_start;
  logic                  build_busy;
  logic                  build_done;
  logic                  build_rejected;
  reject_reason_e        build_reason;
  logic [CHANNEL_W-1:0]  build_offending;
  logic                  admit_start;
  logic                  admit_moved;
  logic                  admit_done;
  logic                  admit_rejected;
  logic [SUBBAND_W-1:0]  admit_offending;
  logic [SUBBAND_W-1:0]  admit_subband;
  logic [JOB_LIST_W-1:0] admit_count;
  logic                  compare_read;
  logic [CHANNEL_W-1:0]  compare_channel;
  logic                  compare_grant;
  tx_chan_entry_t        compare_entry;
  logic                  entry_write;
  logic [CHANNEL_W-1:0]  entry_channel;
  tx_chan_entry_t        entry_data;
  logic                  list_write;
  logic [CHANNEL_W-1:0]  list_position;
  logic [CHANNEL_W-1:0]  list_channel;
  logic                  index_write;
  logic [SUBBAND_W-1:0]  index_subband;
  logic [CHANNEL_W-1:0]  index_start;
  logic [JOB_LIST_W-1:0] index_count;
  logic [SUBBANDS-1:0]   built_has_channels;
  logic [CHANNELS-1:0]   changed;
  logic [CHANNELS-1:0]   built_enabled;

  logic                      active_valid;
  logic                      active_buffer;
  logic                      build_buffer;
  logic [FRAME_NUMBER_W-1:0] activation_frame;
  logic                      activation_immediate;
  logic [CHANNELS-1:0]       active_enabled;
  logic [SUBBANDS-1:0]       active_has_channels;
  logic                      activate;
  logic                      activate_at_boundary;

  gdc_scheduler_shadow #(
    .ENTRY_T   (tx_chan_entry_t),
    .TX_LAYOUT (1'b1)
  ) u_shadow (
    .clk            (clk),
    .rst_n          (rst_n),
    .commit_pending (commit_pending),
    .chan_access    (chan_access),
    .clear_done     (clear_done),
    .build_read     (shadow_read),
    .build_channel  (shadow_channel),
    .build_grant    (shadow_grant),
    .build_entry    (shadow_entry)
  );

  gdc_scheduler_builder #(
    .ENTRY_T       (tx_chan_entry_t),
    .RATE_CHECK    (1'b1),
    .RATE_STEP_MIN (TX_RATE_STEP_MIN),
    .RATE_STEP_MAX (TX_RATE_STEP_MAX),
    .RATE_REASON   (TX_REJECT_RATE),
    .MARK_RESTARTS (1'b1)
  ) u_builder (
    .clk             (clk),
    .rst_n           (rst_n),
    .start           (build_start),
    .compare_valid   (active_valid),
    .busy            (build_busy),
    .done            (build_done),
    .rejected        (build_rejected),
    .reason          (build_reason),
    .offending       (build_offending),
    .admit_start     (admit_start),
    .admit_moved     (admit_moved),
    .admit_done      (admit_done),
    .admit_rejected  (admit_rejected),
    .admit_offending (admit_offending),
    .admit_subband   (admit_subband),
    .admit_count     (admit_count),
    .shadow_read     (shadow_read),
    .shadow_channel  (shadow_channel),
    .shadow_grant    (shadow_grant),
    .shadow_entry    (shadow_entry),
    .compare_read    (compare_read),
    .compare_channel (compare_channel),
    .compare_grant   (compare_grant),
    .compare_entry   (compare_entry),
    .entry_write     (entry_write),
    .entry_channel   (entry_channel),
    .entry_data      (entry_data),
    .list_write      (list_write),
    .list_position   (list_position),
    .list_channel    (list_channel),
    .index_write     (index_write),
    .index_subband   (index_subband),
    .index_start     (index_start),
    .index_count     (index_count),
    .has_channels    (built_has_channels),
    .changed         (changed),
    .enabled         (built_enabled)
  );

  gdc_tx_scheduler_admit #(
    .POOL   (ADMIT_POOL),
    .MARGIN (ADMIT_MARGIN)
  ) u_admit (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (running),
    .start           (admit_start),
    .apply           (activate),
    .moved           (admit_moved),
    .active_subbands (active_has_channels),
    .done            (admit_done),
    .rejected        (admit_rejected),
    .offending       (admit_offending),
    .count_subband   (admit_subband),
    .count           (admit_count)
  );

  // ===========================================================================
  // Plan buffers
  // ===========================================================================

  logic                  walk_index_read;
  logic                  walk_index_buffer;
  logic [SUBBAND_W-1:0]  walk_index_subband;
  logic [CHANNEL_W-1:0]  walk_range_start;
  logic [JOB_LIST_W-1:0] walk_range_count;
  logic                  walk_list_read;
  logic                  walk_list_buffer;
  logic [CHANNEL_W-1:0]  walk_list_position;
  logic [CHANNEL_W-1:0]  walk_list_channel;
  logic                  walk_entry_read;
  logic                  walk_entry_buffer;
  logic [CHANNEL_W-1:0]  walk_entry_channel;
  tx_chan_entry_t        walk_entry;

  gdc_scheduler_plans #(
    .ENTRY_T (tx_chan_entry_t)
  ) u_plans (
    .clk                (clk),
    .rst_n              (rst_n),
    .build_buffer       (build_buffer),
    .entry_write        (entry_write),
    .entry_channel      (entry_channel),
    .entry_data         (entry_data),
    .list_write         (list_write),
    .list_position      (list_position),
    .list_channel       (list_channel),
    .index_write        (index_write),
    .index_subband      (index_subband),
    .index_start        (index_start),
    .index_count        (index_count),
    .active_buffer      (active_buffer),
    .compare_read       (compare_read),
    .compare_channel    (compare_channel),
    .compare_grant      (compare_grant),
    .compare_entry      (compare_entry),
    .walk_index_read    (walk_index_read),
    .walk_index_buffer  (walk_index_buffer),
    .walk_index_subband (walk_index_subband),
    .walk_range_start   (walk_range_start),
    .walk_range_count   (walk_range_count),
    .walk_list_read     (walk_list_read),
    .walk_list_buffer   (walk_list_buffer),
    .walk_list_position (walk_list_position),
    .walk_list_channel  (walk_list_channel),
    .walk_entry_read    (walk_entry_read),
    .walk_entry_buffer  (walk_entry_buffer),
    .walk_entry_channel (walk_entry_channel),
    .walk_entry         (walk_entry)
  );

  // ===========================================================================
  // RUN grant
  // ===========================================================================

  // A rise of run reaches the transmitter only when the previous run has
  // drained, and DRAIN_CLOCKS more for inverse jobs still in the transform
  // and the sub-band buffer's writes, so that no late write lands after the
  // tails are cleared and the first walk finds every spectrum free. Only the
  // proof harness, which has no transform or buffer behind it, shortens it.
  localparam int DRAIN_W = $clog2(DRAIN_CLOCKS + 1);

  logic               issue_idle;
  logic [DRAIN_W-1:0] drain_count;
  logic               drained;

  assign drained = (drain_count == DRAIN_W'(DRAIN_CLOCKS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_count <= DRAIN_W'(DRAIN_CLOCKS);
      running     <= 1'b0;
    end else begin
      if (running || !issue_idle) begin
        drain_count <= '0;
      end else if (!drained) begin
        drain_count <= drain_count + 1'b1;
      end
      running <= run && (running || drained);
    end
  end

  // ===========================================================================
  // Issue timeline
  // ===========================================================================

  // Issue slot u of issue frame n starts with bank slot u - TX_LEAD, which
  // falls in bank frame n - 1 for the first TX_LEAD issue slots
  logic                      run_seen;
  logic                      run_rise;
  logic                      tick_seen;
  logic [TX_PFB_FRAME_W-1:0] tick_pfb_frame;
  logic [FRAME_NUMBER_W-1:0] tick_frame;
  logic [SUBBAND_W:0]        lead_slot;
  logic                      issue_start;
  logic [SUBBAND_W-1:0]      issue_slot;
  logic [FRAME_NUMBER_W-1:0] issue_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_seen       <= 1'b0;
      tick_seen      <= 1'b0;
      tick_pfb_frame <= '0;
      tick_frame     <= '0;
    end else begin
      run_seen       <= running;
      tick_seen      <= timeline.tick && running;
      tick_pfb_frame <= timeline.pfb_frame;
      tick_frame     <= timeline.frame;
    end
  end

  assign run_rise  = running && !run_seen;
  assign lead_slot = (SUBBAND_W + 1)'(tick_pfb_frame >> SLOT_SHIFT) + (SUBBAND_W + 1)'(TX_LEAD);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_start <= 1'b0;
      issue_slot  <= '0;
      issue_frame <= '0;
    end else begin
      issue_start <= tick_seen && running
                  && (tick_pfb_frame[SLOT_SHIFT-1:0] == '0);
      issue_slot  <= lead_slot[SUBBAND_W-1:0];
      issue_frame <= tick_frame + FRAME_NUMBER_W'(lead_slot[SUBBAND_W]);
    end
  end

  // ===========================================================================
  // Job issue
  // ===========================================================================

  logic                 slot_push;
  logic                 slot_plan;
  logic                 issue_load;
  logic [CHANNEL_W-1:0] issue_channel;
  logic                 issue_plan;
  logic                 issue_restart;
  logic [1:0]           plan_busy;

  assign slot_push = issue_start && running && (active_valid || activate);
  assign slot_plan = activate ? build_buffer : active_buffer;

  gdc_tx_scheduler_issue u_issue (
    .clk           (clk),
    .rst_n         (rst_n),
    .run           (running),
    .run_rise      (run_rise),
    .slot_push     (slot_push),
    .slot_plan     (slot_plan),
    .slot_subband  (reverse(issue_slot)),
    .slot_frame    (issue_frame),
    .index_read    (walk_index_read),
    .index_buffer  (walk_index_buffer),
    .index_subband (walk_index_subband),
    .range_start   (walk_range_start),
    .range_count   (walk_range_count),
    .list_read     (walk_list_read),
    .list_buffer   (walk_list_buffer),
    .list_position (walk_list_position),
    .list_channel  (walk_list_channel),
    .entry_read    (walk_entry_read),
    .entry_buffer  (walk_entry_buffer),
    .entry_channel (walk_entry_channel),
    .entry         (walk_entry),
    .job           (job),
    .inverse       (inverse),
    .done          (done),
    .issue_load    (issue_load),
    .issue_channel (issue_channel),
    .issue_plan    (issue_plan),
    .issue_restart (issue_restart),
    .plan_busy     (plan_busy),
    .idle          (issue_idle)
  );

  // ===========================================================================
  // Commit and activation
  // ===========================================================================

  reject_reason_e commit_reason;

  assign activate_at_boundary = issue_start && running && (issue_slot == '0);

  gdc_scheduler_commit #(
    .RECHECK (1'b1)
  ) u_commit (
    .clk                  (clk),
    .rst_n                (rst_n),
    .running              (running),
    .commit_request       (commit_request),
    .commit_pending       (commit_pending),
    .commit_applied       (commit_applied),
    .commit_rejected      (commit_rejected),
    .reject_reason        (commit_reason),
    .reject_index         (reject_index),
    .clear_done           (clear_done),
    .build_busy           (build_busy),
    .build_done           (build_done),
    .build_rejected       (build_rejected),
    .build_reason         (build_reason),
    .build_offending      (build_offending),
    .admit_start          (admit_start),
    .built_has_channels   (built_has_channels),
    .built_enabled        (built_enabled),
    .build_start          (build_start),
    .build_buffer         (build_buffer),
    .boundary             (activate_at_boundary),
    .boundary_frame       (issue_frame),
    .immediate            (!running && issue_idle),
    .plan_busy            (plan_busy),
    .activate             (activate),
    .active_valid         (active_valid),
    .active_buffer        (active_buffer),
    .activation_frame     (activation_frame),
    .activation_immediate (activation_immediate),
    .active_has_channels  (active_has_channels),
    .active_enabled       (active_enabled)
  );

  assign reject_reason   = commit_reason;
  assign channel_enabled = active_enabled;

  // ===========================================================================
  // Restart and status marks
  // ===========================================================================

  // changed holds only the channels that the commit restarts, so a gain,
  // frequency, offset, profile or sub-band change keeps the channel's burst
  // and its STATUS. STATUS is blank until the first job of the new entry ends.
  logic [CHANNELS-1:0] status_blank;
  logic [CHANNELS-1:0] status_zero;

  gdc_scheduler_marks u_marks (
    .clk                  (clk),
    .rst_n                (rst_n),
    .activate             (activate),
    .changed              (changed),
    .restart_all          (run_rise),
    .active_enabled       (active_enabled),
    .active_buffer        (active_buffer),
    .issue_load           (issue_load),
    .issue_channel        (issue_channel),
    .issue_plan           (issue_plan),
    .issue_restart        (issue_restart),
    .status_store         (done.valid),
    .status_store_channel (done.channel),
    .status_blank         (status_blank)
  );

  assign status_zero = status_blank | ~active_enabled;

  // ===========================================================================
  // Status
  // ===========================================================================

  gdc_tx_scheduler_status u_status (
    .clk           (clk),
    .rst_n         (rst_n),
    .done          (done),
    .status_access (status_access),
    .blank         (status_zero)
  );

  // ===========================================================================
  // Events
  // ===========================================================================

  gdc_scheduler_events #(
    .APPLIED_KIND  (event_type_e'(TX_EVENT_COMMIT_APPLIED)),
    .REJECTED_KIND (event_type_e'(TX_EVENT_COMMIT_REJECTED)),
    .OVERRUN_KIND  (event_type_e'(TX_EVENT_SUBBAND_OVERRUN))
  ) u_events (
    .clk                  (clk),
    .rst_n                (rst_n),
    .activate             (activate),
    .activation_immediate (activation_immediate),
    .activation_frame     (activation_frame),
    .build_done           (build_done),
    .build_rejected       (build_rejected),
    .build_reason         (build_reason),
    .build_offending      (build_offending),
    .overrun_valid        (1'b0),
    .overrun_subband      ('0),
    .overrun_frame        ('0),
    .events               (events)
  );

endmodule
