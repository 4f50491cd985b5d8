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
  logic                      old_valid;
  logic                      built_valid;
  logic                      build_requested;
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

  assign build_buffer = !active_buffer;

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
  logic release_old;

  assign build_start          = build_requested && clear_done && !old_valid && !build_busy;
  assign activate_at_boundary = slot.start && (slot.slot == '0);
  // An immediate activation waits out a forward decision still in flight, so
  // it never coincides with a forward job of the old plan when RUN falls
  // just after a slot start
  assign activate             = built_valid && (activate_at_boundary || (!run && issue_idle && !start_seen));
  assign release_old          = old_valid && !plan_busy[!active_buffer];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_pending       <= 1'b0;
      commit_applied       <= 1'b0;
      commit_rejected      <= 1'b0;
      reject_reason        <= REJECT_NONE;
      reject_index         <= '0;
      build_requested      <= 1'b0;
      built_valid          <= 1'b0;
      active_valid         <= 1'b0;
      active_buffer        <= 1'b1;
      old_valid            <= 1'b0;
      activation_frame     <= '0;
      activation_immediate <= 1'b0;
      active_has_channels  <= '0;
      active_enabled       <= '0;
    end else begin
      if (commit_request && !commit_pending) begin
        commit_pending  <= 1'b1;
        build_requested <= 1'b1;
      end

      if (build_start) begin
        build_requested <= 1'b0;
      end

      if (build_done) begin
        if (build_rejected) begin
          commit_pending  <= 1'b0;
          commit_applied  <= 1'b0;
          commit_rejected <= 1'b1;
          reject_reason   <= build_reason;
          reject_index    <= CHANNEL_FIELD_W'(build_offending);
        end else begin
          built_valid <= 1'b1;
        end
      end

      if (activate) begin
        commit_pending       <= 1'b0;
        commit_applied       <= 1'b1;
        commit_rejected      <= 1'b0;
        reject_reason        <= REJECT_NONE;
        reject_index         <= '0;
        built_valid          <= 1'b0;
        active_valid         <= 1'b1;
        active_buffer        <= build_buffer;
        old_valid            <= active_valid && activate_at_boundary;
        activation_frame     <= activate_at_boundary ? slot.frame : '0;
        activation_immediate <= !activate_at_boundary;
        active_has_channels  <= built_has_channels;
        active_enabled       <= built_enabled;
      end else if (release_old) begin
        old_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Restart and status marks
  // ===========================================================================

  // Two restart marks per channel. restart_new belongs to the latest
  // activation, so only a job of the active plan takes it, because a late job
  // of the previous plan still runs the old entry. restart_old may be taken by
  // any job.
  logic [CHANNELS-1:0]  restart_old;
  logic [CHANNELS-1:0]  restart_new;
  logic [CHANNELS-1:0]  status_blank;
  logic [CHANNELS-1:0]  status_armed;
  logic [CHANNELS-1:0]  status_wait_new;
  logic                 status_store;
  logic [CHANNEL_W-1:0] status_store_channel;
  logic                 issue_active;

  assign issue_active  = (issue_plan == active_buffer);
  assign issue_restart = restart_old[issue_channel] || (restart_new[issue_channel] && issue_active);

  // One-hot decodes of the issued channel and the channel whose status is stored
  logic [CHANNELS-1:0]  issue_select;
  logic [CHANNELS-1:0]  store_select;
  logic [CHANNELS-1:0]  change_select;
  logic [CHANNELS-1:0]  old_next;
  logic [CHANNELS-1:0]  new_next;
  logic [CHANNELS-1:0]  status_arm;
  logic [CHANNELS-1:0]  status_clear;

  assign issue_select  = CHANNELS'(issue_load) << issue_channel;
  assign store_select  = CHANNELS'(status_store) << status_store_channel;
  assign change_select = activate ? changed : '0;

  always_comb begin
    old_next = restart_old & ~issue_select;
    new_next = restart_new & ~(issue_active ? issue_select : '0);
    if (activate) begin
      old_next = old_next | new_next;
      new_next = changed;
    end
    if (run_mark) begin
      old_next = old_next | active_enabled;
    end
  end

  // STATUS stays blank until a job under the new entry stores status. A
  // change wins over an issue, and an issue over a store.
  assign status_arm   = issue_select & status_blank & ~change_select
                        & (issue_active ? '1 : ~status_wait_new);
  assign status_clear = store_select & status_armed & ~change_select & ~status_arm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_old     <= '0;
      restart_new     <= '0;
      status_blank    <= '0;
      status_armed    <= '0;
      status_wait_new <= '0;
    end else begin
      restart_old  <= old_next;
      restart_new  <= new_next;
      status_blank <= (status_blank | change_select) & ~status_clear;
      status_armed <= (status_armed | status_arm) & ~change_select & ~status_clear;
      if (activate) begin
        status_wait_new <= changed;
      end
    end
  end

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

  logic                      applied_waiting;
  logic                      rejected_waiting;
  logic                      overrun_waiting;
  logic [27:0]               rejected_info;
  logic [27:0]               overrun_info;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      applied_waiting  <= 1'b0;
      rejected_waiting <= 1'b0;
      overrun_waiting  <= 1'b0;
      rejected_info    <= '0;
      overrun_info     <= '0;
      events.valid     <= 1'b0;
      events.entry     <= '0;
    end else begin
      events.valid <= 1'b0;

      if (overrun_waiting) begin
        events.valid    <= 1'b1;
        events.entry    <= '{kind: EVENT_SUBBAND_OVERRUN, info: overrun_info};
        overrun_waiting <= 1'b0;
      end else if (rejected_waiting) begin
        events.valid     <= 1'b1;
        events.entry     <= '{kind: EVENT_COMMIT_REJECTED, info: rejected_info};
        rejected_waiting <= 1'b0;
      end else if (applied_waiting) begin
        events.valid    <= 1'b1;
        events.entry    <= '{kind: EVENT_COMMIT_APPLIED,
                             info: 28'({activation_immediate, activation_frame})};
        applied_waiting <= 1'b0;
      end

      if (overrun_valid) begin
        overrun_waiting <= 1'b1;
        overrun_info    <= 28'({overrun_frame, SUBBAND_FIELD_W'(overrun_subband)});
      end
      if (build_done && build_rejected) begin
        rejected_waiting <= 1'b1;
        rejected_info    <= 28'({CHANNEL_FIELD_W'(build_offending), build_reason});
      end
      if (activate) begin
        applied_waiting <= 1'b1;
      end
    end
  end

endmodule
