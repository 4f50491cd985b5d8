// =============================================================================
// gdc_scheduler.sv : channel scheduler and context manager
// =============================================================================

module gdc_scheduler
  import gdc_pkg::*;
#(
  parameter int ADMIT_POOL   = SPEC_POOL,
  parameter int ADMIT_MARGIN = RETRY_MARGIN_H
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       run,

  gdc_slot_if.scheduler              slot,
  gdc_spectrum_if.scheduler          spectrum,
  gdc_job_if.source                  job,
  gdc_credit_if.scheduler            credit,
  gdc_ctx_if.manager                 cond_ctx,
  gdc_ctx_if.manager                 sym_ctx,
  gdc_ctx_if.manager                 status_ctx,
  gdc_access_if.completer            chan_access,
  gdc_access_if.completer            status_access,

  input  logic                       commit_request,
  output logic                       commit_pending,
  output logic                       commit_applied,
  output logic                       commit_rejected,
  output reject_reason_e             reject_reason,
  output logic [CHANNEL_FIELD_W-1:0] reject_index,

  gdc_event_if.source                events
);

  // ===========================================================================
  // Shadow table and builder
  // ===========================================================================

  logic                  clear_done;
  logic                  shadow_read;
  logic [CHANNEL_W-1:0]  shadow_channel;
  logic                  shadow_grant;
  chan_entry_t           shadow_entry;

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
  chan_entry_t           compare_entry;
  logic                  entry_write;
  logic [CHANNEL_W-1:0]  entry_channel;
  chan_entry_t           entry_data;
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
  logic [SUBBANDS-1:0]       active_has_channels;
  logic [CHANNELS-1:0]       active_enabled;

  gdc_scheduler_shadow u_shadow (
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

  gdc_scheduler_builder u_builder (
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

  gdc_scheduler_admit #(
    .POOL   (ADMIT_POOL),
    .MARGIN (ADMIT_MARGIN)
  ) u_admit (
    .clk           (clk),
    .rst_n         (rst_n),
    .run           (run),
    .start         (admit_start),
    .moved         (admit_moved),
    .done          (admit_done),
    .rejected      (admit_rejected),
    .offending     (admit_offending),
    .count_subband (admit_subband),
    .count         (admit_count)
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
  chan_entry_t           walk_entry;

  gdc_scheduler_plans u_plans (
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
  // Slot decision
  // ===========================================================================

  logic                      run_seen;
  logic                      run_rise;
  logic                      run_waiting;
  logic                      run_hold;
  logic                      run_mark;
  logic                      issue_idle;
  logic                      start_seen;
  logic                      start_primed;
  logic [SUBBAND_W-1:0]      start_subband;
  logic [FRAME_NUMBER_W-1:0] start_frame;
  logic                      forward_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_seen      <= 1'b0;
      start_seen    <= 1'b0;
      start_primed  <= 1'b0;
      start_subband <= '0;
      start_frame   <= '0;
    end else begin
      run_seen      <= run;
      start_seen    <= slot.start;
      start_primed  <= slot.primed && run;
      start_subband <= slot.subband;
      start_frame   <= slot.frame;
    end
  end

  assign run_rise     = run && !run_seen;
  assign run_hold     = run_waiting || (run_rise && !issue_idle);
  assign run_mark     = (run_rise || run_waiting) && issue_idle;
  assign forward_push = start_seen && start_primed && active_valid && !run_hold
                     && active_has_channels[start_subband];
  assign slot.issue   = forward_push;

  // Work from before a RUN rise drains before the first new forward job, so
  // that the restarts marked at the rise go to jobs of the new run.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_waiting <= 1'b0;
    end else begin
      run_waiting <= run && (run_rise || run_waiting) && !issue_idle;
    end
  end

  // ===========================================================================
  // Job issue
  // ===========================================================================

  logic                      overrun_valid;
  logic [SUBBAND_W-1:0]      overrun_subband;
  logic [FRAME_NUMBER_W-1:0] overrun_frame;
  logic                      issue_load;
  logic [CHANNEL_W-1:0]      issue_channel;
  logic                      issue_plan;
  logic                      issue_restart;
  logic [1:0]                plan_busy;

  gdc_scheduler_issue u_issue (
    .clk             (clk),
    .rst_n           (rst_n),
    .forward_push    (forward_push),
    .forward_plan    (active_buffer),
    .forward_subband (start_subband),
    .forward_frame   (start_frame),
    .spectrum        (spectrum),
    .overrun_valid   (overrun_valid),
    .overrun_subband (overrun_subband),
    .overrun_frame   (overrun_frame),
    .index_read      (walk_index_read),
    .index_buffer    (walk_index_buffer),
    .index_subband   (walk_index_subband),
    .range_start     (walk_range_start),
    .range_count     (walk_range_count),
    .list_read       (walk_list_read),
    .list_buffer     (walk_list_buffer),
    .list_position   (walk_list_position),
    .list_channel    (walk_list_channel),
    .entry_read      (walk_entry_read),
    .entry_buffer    (walk_entry_buffer),
    .entry_channel   (walk_entry_channel),
    .entry           (walk_entry),
    .credit          (credit),
    .job             (job),
    .issue_load      (issue_load),
    .issue_channel   (issue_channel),
    .issue_plan      (issue_plan),
    .issue_restart   (issue_restart),
    .plan_busy       (plan_busy),
    .idle            (issue_idle)
  );

  // ===========================================================================
  // Commit and activation
  // ===========================================================================

  logic activate;
  logic activate_at_boundary;
  logic activate_idle;

  // An immediate activation waits out a forward decision still in flight, so
  // it never coincides with a forward job of the old plan when RUN falls
  // just after a slot start
  assign activate_at_boundary = slot.start && (slot.slot == '0);
  assign activate_idle        = !run && issue_idle && !start_seen;

  gdc_scheduler_commit u_commit (
    .clk                  (clk),
    .rst_n                (rst_n),
    .running              (run),
    .commit_request       (commit_request),
    .commit_pending       (commit_pending),
    .commit_applied       (commit_applied),
    .commit_rejected      (commit_rejected),
    .reject_reason        (reject_reason),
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
    .boundary_frame       (slot.frame),
    .immediate            (activate_idle),
    .plan_busy            (plan_busy),
    .activate             (activate),
    .active_valid         (active_valid),
    .active_buffer        (active_buffer),
    .activation_frame     (activation_frame),
    .activation_immediate (activation_immediate),
    .active_has_channels  (active_has_channels),
    .active_enabled       (active_enabled)
  );

  // ===========================================================================
  // Restart and status marks
  // ===========================================================================

  logic [CHANNELS-1:0]  status_blank;
  logic                 status_store;
  logic [CHANNEL_W-1:0] status_store_channel;

  gdc_scheduler_marks u_marks (
    .clk                  (clk),
    .rst_n                (rst_n),
    .activate             (activate),
    .changed              (changed),
    .restart_all          (run_mark),
    .active_enabled       (active_enabled),
    .active_buffer        (active_buffer),
    .issue_load           (issue_load),
    .issue_channel        (issue_channel),
    .issue_plan           (issue_plan),
    .issue_restart        (issue_restart),
    .status_store         (status_store),
    .status_store_channel (status_store_channel),
    .status_blank         (status_blank)
  );

  // ===========================================================================
  // Contexts
  // ===========================================================================

  logic                  status_read;
  logic [CHANNEL_W-1:0]  status_read_channel;
  logic                  status_grant;
  logic                  status_valid;
  logic [STATUS_W-1:0]   status_data;
  logic                  unused_cond_store;
  logic [CHANNEL_W-1:0]  unused_cond_channel;
  logic                  unused_sym_store;
  logic [CHANNEL_W-1:0]  unused_sym_channel;
  logic                  unused_cond_valid;
  logic                  unused_cond_grant;
  logic [CTX_BEAT_W-1:0] unused_cond_data;
  logic                  unused_sym_valid;
  logic                  unused_sym_grant;
  logic [CTX_BEAT_W-1:0] unused_sym_data;

  gdc_scheduler_context #(
    .BEATS      (COND_CTX_BEATS),
    .LOAD_FIRST (1'b1)
  ) u_cond_context (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctx                   (cond_ctx),
    .side_read             (1'b0),
    .side_channel          ('0),
    .side_grant            (unused_cond_grant),
    .side_valid            (unused_cond_valid),
    .side_data             (unused_cond_data),
    .store_written         (unused_cond_store),
    .store_written_channel (unused_cond_channel)
  );

  gdc_scheduler_context #(
    .BEATS (SYM_CTX_BEATS)
  ) u_sym_context (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctx                   (sym_ctx),
    .side_read             (1'b0),
    .side_channel          ('0),
    .side_grant            (unused_sym_grant),
    .side_valid            (unused_sym_valid),
    .side_data             (unused_sym_data),
    .store_written         (unused_sym_store),
    .store_written_channel (unused_sym_channel)
  );

  gdc_scheduler_context #(
    .BEATS (1)
  ) u_status_context (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctx                   (status_ctx),
    .side_read             (status_read),
    .side_channel          (status_read_channel),
    .side_grant            (status_grant),
    .side_valid            (status_valid),
    .side_data             (status_data),
    .store_written         (status_store),
    .store_written_channel (status_store_channel)
  );

  // ===========================================================================
  // STATUS access
  // ===========================================================================

  typedef enum logic [1:0] {
    STATUS_IDLE,
    STATUS_GRANT,
    STATUS_WAIT,
    STATUS_DONE
  } status_state_e;

  localparam int STATUS_SELECT_W = $clog2(STATUS_WORDS);

  status_state_e              status_state;
  logic                       status_zero;
  logic [STATUS_SELECT_W-1:0] status_word;
  logic [31:0]                status_index;
  logic                       status_in_range;

  assign status_index    = 32'(status_access.index);
  assign status_in_range = ((status_index >> (STATUS_SELECT_W + CHANNEL_W)) == '0);
  assign status_read     = (status_state == STATUS_GRANT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_state        <= STATUS_IDLE;
      status_read_channel <= '0;
      status_word         <= '0;
      status_zero         <= 1'b0;
      status_access.done  <= 1'b0;
      status_access.error <= 1'b0;
      status_access.rdata <= '0;
    end else begin
      status_access.done <= 1'b0;

      case (status_state)
        STATUS_IDLE: begin
          if (status_access.req && !status_access.done) begin
            if (status_access.write || !status_in_range) begin
              status_state        <= STATUS_DONE;
              status_access.done  <= 1'b1;
              status_access.error <= 1'b1;
              status_access.rdata <= '0;
            end else begin
              status_state        <= STATUS_GRANT;
              status_read_channel <= status_index[STATUS_SELECT_W +: CHANNEL_W];
              status_word         <= status_index[STATUS_SELECT_W-1:0];
            end
          end
        end

        STATUS_GRANT: begin
          if (status_grant) begin
            status_state <= STATUS_WAIT;
            status_zero  <= status_blank[status_read_channel]
                         || !active_enabled[status_read_channel];
          end
        end

        STATUS_WAIT: begin
          if (status_valid) begin
            status_state        <= STATUS_DONE;
            status_access.done  <= 1'b1;
            status_access.error <= 1'b0;
            status_access.rdata <= status_zero ? '0 : status_data[status_word*32 +: 32];
          end
        end

        default: begin
          status_state <= STATUS_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  gdc_scheduler_events u_events (
    .clk                  (clk),
    .rst_n                (rst_n),
    .activate             (activate),
    .activation_immediate (activation_immediate),
    .activation_frame     (activation_frame),
    .build_done           (build_done),
    .build_rejected       (build_rejected),
    .build_reason         (build_reason),
    .build_offending      (build_offending),
    .overrun_valid        (overrun_valid),
    .overrun_subband      (overrun_subband),
    .overrun_frame        (overrun_frame),
    .events               (events)
  );

endmodule
