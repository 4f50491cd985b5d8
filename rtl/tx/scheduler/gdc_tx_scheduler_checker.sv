// =============================================================================
// gdc_tx_scheduler_checker.sv : transmit scheduler invariants
// =============================================================================

module gdc_tx_scheduler_checker
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  parameter int SLOT_QUEUE_DEPTH = TX_SLOT_QUEUE_DEPTH,
  parameter int SLOT_ENTRY_W     = 1 + SUBBAND_W + FRAME_NUMBER_W
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      run,
  input logic                      run_rise,

  input logic                      job_valid,
  input logic                      job_ready,
  input tx_job_desc_t              job_desc,
  input logic                      inverse_valid,
  input logic                      inverse_ready,
  input tx_inverse_desc_t          inverse_desc,
  input logic [JOB_LIST_W-1:0]     inverse_jobs,
  input logic                      release_valid,
  input logic [TX_POOL_BUF_W-1:0]  release_spectrum,
  input logic                      done_valid,
  input logic [CHANNEL_W-1:0]      done_channel,

  // Scheduler state
  input logic                      activate,
  input logic                      issue_start,
  input logic [SUBBAND_W-1:0]      issue_slot,
  input logic                      issue_idle,
  input logic [CHANNELS-1:0]       changed,
  input logic [CHANNELS-1:0]       active_enabled,
  input logic                      active_buffer,
  input logic                      old_valid,
  input logic [FRAME_NUMBER_W-1:0] activation_frame,
  input logic                      build_busy,
  input logic                      build_buffer,
  input logic [1:0]                plan_busy,

  // Issue state
  input logic                      issue_load,
  input logic [CHANNEL_W-1:0]      issue_channel,
  input logic                      issue_plan,
  input logic                      issue_restart,
  input logic [FRAME_NUMBER_W-1:0] issue_frame,
  input logic [CHANNELS-1:0]       in_flight,
  input logic [TX_POOL-1:0]        pool_held,
  input logic                      pool_claim,
  input logic [TX_POOL_BUF_W-1:0]  pool_pick,
  input logic                      slot_push,
  input logic [$clog2(SLOT_QUEUE_DEPTH):0] slot_count,
  input logic [$clog2(SLOT_QUEUE_DEPTH)-1:0] slot_head,
  input logic [SLOT_ENTRY_W-1:0]   slot_queue [SLOT_QUEUE_DEPTH],
  input logic [$clog2(SLOT_QUEUE_DEPTH):0] queued_plan [2],
  input logic                      entry_read,
  input logic                      retry_pass,
  input logic                      channel_deferred,
  input logic                      inverse_push,
  input logic                      inverse_empty,
  input logic [JOB_LIST_W-1:0]     inverse_count,
  input logic [JOB_LIST_W-1:0]     walk_length,
  input logic [JOB_LIST_W-1:0]     walk_issued,
  input logic [$clog2(TX_CHANNEL_JOB_CLOCKS+1)-1:0] pace
);

  // ===========================================================================
  // Checker state
  // ===========================================================================

  logic [CHANNELS-1:0]       issued_in_run;
  logic [FRAME_NUMBER_W-1:0] last_frame [CHANNELS];
  logic [CHANNELS-1:0]       restart_taken;
  logic [CHANNELS-1:0]       change_owed;
  logic [CHANNELS-1:0]       run_owed;
  logic [JOB_LIST_W-1:0]     jobs_since_inverse;
  logic                      issue_active;
  logic signed [FRAME_NUMBER_W-1:0] frame_offset;

  assign issue_active = (issue_plan == active_buffer);
  assign frame_offset = $signed(issue_frame - activation_frame);

  // Block order and the frame of each channel's next job
  logic                 block_started;
  logic [CHANNEL_W-1:0] block_last;
  logic [CHANNELS-1:0]  enabled_since_job;
  logic [CHANNELS-1:0]  enabled_next;

  // The issued channel's bit is set alone, because a loop or a one-hot shift
  // over every channel costs the simulator most of a scheduler test
  always_comb begin
    enabled_next = enabled_since_job;
    if (issue_load) begin
      enabled_next[issue_channel] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_started     <= 1'b0;
      block_last        <= '0;
      enabled_since_job <= '0;
    end else begin
      if (inverse_push) begin
        block_started <= 1'b0;
      end else if (issue_load && !retry_pass) begin
        block_started <= 1'b1;
        block_last    <= issue_channel;
      end
      enabled_since_job <= enabled_next & active_enabled & {CHANNELS{!run_rise}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_in_run      <= '0;
      restart_taken      <= '0;
      change_owed        <= '0;
      run_owed           <= '0;
      jobs_since_inverse <= '0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        last_frame[channel] <= '0;
      end
    end else begin
      if (run_rise) begin
        issued_in_run <= '0;
        restart_taken <= '0;
        run_owed      <= active_enabled;
      end
      if (issue_load) begin
        run_owed[issue_channel]      <= 1'b0;
        issued_in_run[issue_channel] <= 1'b1;
        last_frame[issue_channel]    <= issue_frame;
        restart_taken[issue_channel] <= restart_taken[issue_channel] || issue_restart;
        if (issue_active || issue_restart) begin
          change_owed[issue_channel] <= 1'b0;
        end
      end
      if (activate) begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          if (changed[channel]) begin
            change_owed[channel]   <= 1'b1;
            restart_taken[channel] <= 1'b0;
          end
        end
      end
      if (inverse_push) begin
        jobs_since_inverse <= '0;
      end else if (issue_load) begin
        jobs_since_inverse <= jobs_since_inverse + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Jobs
  // ===========================================================================

  // Each property is one expression, a step over $past in place of |=>, so
  // that the formal set can bind the checker as well as the simulators. The
  // $past of rst_n keeps a property from reading the clock before reset.
  logic [FRAME_NUMBER_W-1:0] issue_last_frame;

  assign issue_last_frame = last_frame[issue_channel];

  // One job per channel per issue frame
  a_one_job_per_frame : assert property (@(posedge clk) disable iff (!rst_n)
    !(issue_load && issued_in_run[issue_channel]) || (issue_last_frame != issue_frame));

  a_no_two_in_flight : assert property (@(posedge clk) disable iff (!rst_n)
    !issue_load || !in_flight[issue_channel]);

  a_done_of_in_flight : assert property (@(posedge clk) disable iff (!rst_n)
    !done_valid || in_flight[done_channel]);

  // A retry pass takes only channels passed over by the first pass
  a_retry_after_rest : assert property (@(posedge clk) disable iff (!rst_n)
    !(entry_read && retry_pass) || channel_deferred);

  // The first pass of a block loads its list in channel order
  a_list_order : assert property (@(posedge clk) disable iff (!rst_n)
    !(issue_load && !retry_pass && block_started) || (issue_channel > block_last));

  // A channel enabled throughout gets a job in every frame, also across a
  // move between sub-bands
  a_frame_in_turn : assert property (@(posedge clk) disable iff (!rst_n)
    !(issue_load && issued_in_run[issue_channel] && enabled_since_job[issue_channel]
      && active_enabled[issue_channel])
    || (issue_frame == issue_last_frame + 1'b1));

  a_job_stable : assert property (@(posedge clk) disable iff (!rst_n)
    !$past(rst_n && job_valid && !job_ready) || (job_valid && (job_desc == $past(job_desc))));

  a_job_under_run : assert property (@(posedge clk) disable iff (!rst_n)
    !issue_load || run);

  // ===========================================================================
  // Inverse jobs and pool
  // ===========================================================================

  a_inverse_after_jobs : assert property (@(posedge clk) disable iff (!rst_n)
    !inverse_push || !job_valid);

  a_inverse_count : assert property (@(posedge clk) disable iff (!rst_n)
    !(inverse_push && !inverse_empty) || ((inverse_count == jobs_since_inverse)
                                          && (inverse_count == walk_issued)
                                          && (inverse_count != '0)));

  a_inverse_full_block : assert property (@(posedge clk) disable iff (!rst_n)
    !(inverse_push && !inverse_empty && run) || (inverse_count == walk_length));

  a_inverse_empty : assert property (@(posedge clk) disable iff (!rst_n)
    !(inverse_push && inverse_empty) || ((jobs_since_inverse == '0) && (inverse_count == '0)));

  a_inverse_stable : assert property (@(posedge clk) disable iff (!rst_n)
    !$past(rst_n && inverse_valid && !inverse_ready)
    || (inverse_valid && (inverse_desc == $past(inverse_desc)) && (inverse_jobs == $past(inverse_jobs))));

  a_claim_free : assert property (@(posedge clk) disable iff (!rst_n)
    !pool_claim || !pool_held[pool_pick]);

  a_release_held : assert property (@(posedge clk) disable iff (!rst_n)
    !release_valid || pool_held[release_spectrum]);

  a_job_spectrum_held : assert property (@(posedge clk) disable iff (!rst_n)
    !job_valid || pool_held[job_desc.spectrum]);

  // Queued slots of each plan, counted over the queue entries that lie within
  // slot_count of its head. The plan is the top bit of a queue entry. Each
  // entry is counted at its own place, so that a push or a pop changes one
  // term, which keeps the count within reach of an induction step.
  localparam int SLOT_PTR_W = $clog2(SLOT_QUEUE_DEPTH);

  logic [SLOT_PTR_W:0] queue_plan_count [2];

  always_comb begin
    logic [SLOT_PTR_W-1:0] offset;
    queue_plan_count[0] = '0;
    queue_plan_count[1] = '0;
    for (int index = 0; index < SLOT_QUEUE_DEPTH; index++) begin
      offset = SLOT_PTR_W'(index) - slot_head;
      if ((SLOT_PTR_W + 1)'(offset) < slot_count) begin
        if (slot_queue[index][SLOT_ENTRY_W-1]) begin
          queue_plan_count[1] = queue_plan_count[1] + 1'b1;
        end else begin
          queue_plan_count[0] = queue_plan_count[0] + 1'b1;
        end
      end
    end
  end

  a_queued_plan : assert property (@(posedge clk) disable iff (!rst_n)
    (queued_plan[0] == queue_plan_count[0]) && (queued_plan[1] == queue_plan_count[1]));

  a_slot_queue_room : assert property (@(posedge clk) disable iff (!rst_n)
    !slot_push || (slot_count < (SLOT_PTR_W + 1)'(SLOT_QUEUE_DEPTH)));

  // Job pacing counts up from 1 to its limit and holds there
  a_pace_range : assert property (@(posedge clk) disable iff (!rst_n)
    (32'(pace) >= 1) && (32'(pace) <= TX_CHANNEL_JOB_CLOCKS));

  a_pace_step : assert property (@(posedge clk) disable iff (!rst_n)
    !$past(rst_n && !issue_load && (32'(pace) < TX_CHANNEL_JOB_CLOCKS))
    || (32'(pace) == 32'($past(pace)) + 1));

  // ===========================================================================
  // Plans and restarts
  // ===========================================================================

  a_activation_boundary : assert property (@(posedge clk) disable iff (!rst_n)
    !activate || (issue_start && run && (issue_slot == '0)) || (!run && issue_idle));

  // Jobs of the activation frame and later read the new plan, earlier ones the old
  a_epoch_of_job : assert property (@(posedge clk) disable iff (!rst_n)
    !(issue_load && old_valid) || (issue_active == (frame_offset >= 0)));

  a_active_plan_only : assert property (@(posedge clk) disable iff (!rst_n)
    !(issue_load && !old_valid) || issue_active);

  a_restart_once : assert property (@(posedge clk) disable iff (!rst_n)
    !(issue_load && issue_restart) || !restart_taken[issue_channel]);

  a_restart_of_change : assert property (@(posedge clk) disable iff (!rst_n)
    !(issue_load && issue_active && change_owed[issue_channel]) || issue_restart);

  // A job restarts only for a restarting change or a RUN rise, so a gain,
  // frequency, offset, profile or sub-band change keeps the burst
  a_restart_owed : assert property (@(posedge clk) disable iff (!rst_n)
    !(issue_load && issue_restart) || (change_owed[issue_channel] || run_owed[issue_channel]));

  a_build_buffer_free : assert property (@(posedge clk) disable iff (!rst_n)
    !build_busy || !plan_busy[build_buffer]);

  a_enabled_stable : assert property (@(posedge clk) disable iff (!rst_n)
    !$past(rst_n && !activate) || (active_enabled == $past(active_enabled)));

endmodule
