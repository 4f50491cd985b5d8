// =============================================================================
// gdc_scheduler_checker.sv : scheduler invariants, bound into gdc_scheduler
// =============================================================================

module gdc_scheduler_checker
  import gdc_pkg::*;
#(
  parameter int CREDIT_BOUND       = 200000,
  parameter int CREDIT_HOLD_CLOCKS = ENGINE_SLOTS * CHANNEL_JOB_CLOCKS
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      run,

  input logic                      slot_start,
  input logic [SUBBAND_W-1:0]      slot_number,
  input logic                      slot_issue,
  input logic                      spectrum_complete,
  input logic [SPEC_BUF_W-1:0]     spectrum_buffer,
  input logic [SUBBAND_W-1:0]      spectrum_subband,
  input logic [FRAME_NUMBER_W-1:0] spectrum_frame,
  input logic                      spectrum_overrun,
  input logic                      release_valid,
  input logic [SPEC_BUF_W-1:0]     release_buffer,

  input logic                      job_valid,
  input logic                      job_ready,
  input job_desc_t                 job_desc,
  input logic                      credit_valid,
  input logic [CHANNEL_W-1:0]      credit_channel,

  input logic                      cond_load_req,
  input logic [CHANNEL_W-1:0]      cond_load_channel,
  input logic                      cond_store_valid,
  input logic [CHANNEL_W-1:0]      cond_store_channel,
  input logic                      sym_load_req,
  input logic [CHANNEL_W-1:0]      sym_load_channel,
  input logic                      sym_store_valid,
  input logic [CHANNEL_W-1:0]      sym_store_channel,

  input logic                      chan_done,
  input logic                      status_done,

  // Internal state of the scheduler
  input logic                      activate,
  input logic                      activate_at_boundary,
  input logic                      run_mark,
  input logic                      issue_idle,
  input logic [CHANNELS-1:0]       changed,
  input logic [CHANNELS-1:0]       active_enabled,
  input logic                      active_buffer,
  input logic                      old_valid,
  input logic [FRAME_NUMBER_W-1:0] activation_frame,
  input logic                      build_buffer,
  input logic                      build_start,
  input logic [1:0]                plan_busy,
  input logic                      entry_write,
  input logic                      walk_entry_read,
  input logic                      walk_entry_buffer,
  input logic                      walk_list_read,
  input logic                      walk_list_buffer,
  input logic                      job_plan,
  input logic                      retry_issue,
  input logic [FWD_QUEUE_DEPTH:0]  forward_count,
  input logic [SUBBAND_W-1:0]      forward_subband,
  input logic [FRAME_NUMBER_W-1:0] forward_frame,
  input logic [$clog2(SPEC_POOL):0] walk_count
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  // ===========================================================================
  // Checker state
  // ===========================================================================

  logic                      handshake;
  logic [CHANNELS-1:0]       issued;
  logic [CHANNELS-1:0]       frame_seen;
  logic [FRAME_NUMBER_W-1:0] last_frame [CHANNELS];
  logic [CHANNELS-1:0]       restart_due;
  logic [CHANNELS-1:0]       restart_due_new;
  logic [CHANNELS-1:0]       change_restart;
  logic                      job_active;
  logic                      restart_expected;
  logic [SPEC_POOL-1:0]      spectrum_ready;
  int unsigned               credit_wait;
  int unsigned               outstanding;
  longint unsigned           clock_count;
  longint unsigned           issue_clock [CHANNELS];

  assign handshake        = job_valid && job_ready;
  assign job_active       = (job_plan == active_buffer);
  assign restart_expected = restart_due[job_desc.channel]
                         || (restart_due_new[job_desc.channel] && job_active);

  // Restart marks that the next job must take. The restarted channel is
  // cleared bit by bit, since a one-hot vector of it would cost the simulator
  // a shift of the whole vector on every clock.
  logic                restart_taken;
  logic [CHANNELS-1:0] due_next;
  logic [CHANNELS-1:0] due_new_next;
  logic [CHANNELS-1:0] change_next;

  assign restart_taken = handshake && job_desc.restart;

  always_comb begin
    due_next     = restart_due;
    due_new_next = restart_due_new;
    change_next  = change_restart;
    if (restart_taken) begin
      due_next[job_desc.channel]    = 1'b0;
      change_next[job_desc.channel] = 1'b0;
      if (job_active) begin
        due_new_next[job_desc.channel] = 1'b0;
      end
    end
    if (activate) begin
      due_next     = due_next | due_new_next;
      due_new_next = changed;
      change_next  = change_next | changed;
    end
    if (run_mark) begin
      due_next = due_next | active_enabled;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued          <= '0;
      frame_seen      <= '0;
      restart_due     <= '0;
      restart_due_new <= '0;
      change_restart  <= '0;
      spectrum_ready  <= '0;
      outstanding     <= 0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        last_frame[channel] <= '0;
      end
      credit_wait <= 0;
      clock_count <= 0;
    end else begin
      clock_count <= clock_count + 1;

      outstanding <= outstanding + (handshake ? 1 : 0) - (credit_valid ? 1 : 0);

      if (spectrum_complete) begin
        spectrum_ready[spectrum_buffer] <= 1'b1;
      end
      if (release_valid) begin
        spectrum_ready[release_buffer] <= 1'b0;
      end

      credit_wait <= (credit_valid || outstanding == 0) ? 0 : credit_wait + 1;

      if (run_mark) begin
        frame_seen <= '0;
      end

      if (credit_valid) begin
        issued[credit_channel] <= 1'b0;
      end

      restart_due     <= due_next;
      restart_due_new <= due_new_next;
      change_restart  <= change_next;

      if (handshake) begin
        issued[job_desc.channel]      <= 1'b1;
        issue_clock[job_desc.channel] <= clock_count;
        frame_seen[job_desc.channel]  <= 1'b1;
        last_frame[job_desc.channel]  <= job_desc.frame;
      end
    end
  end

  // ===========================================================================
  // Jobs and credits
  // ===========================================================================

  a_job_stable: assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    job_valid && !job_ready |=> job_valid && $stable(job_desc));

  a_no_two_in_flight: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    handshake |-> !issued[job_desc.channel]);

  a_credit_of_issued: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    credit_valid |-> issued[credit_channel]);

  a_credit_count: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    outstanding <= ENGINE_SLOTS);

  a_job_from_complete_spectrum: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    handshake |-> spectrum_ready[job_desc.spectrum]);

  a_job_frame_order: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    handshake && frame_seen[job_desc.channel]
    |-> $signed(job_desc.frame - last_frame[job_desc.channel]) > 0);

  a_credit_returned: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    credit_wait < CREDIT_BOUND);

  // The retry margin of the load check assumes this hold bound
  a_credit_hold: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    credit_valid && issued[credit_channel]
    |-> clock_count - issue_clock[credit_channel] <= CREDIT_HOLD_CLOCKS);

  // ===========================================================================
  // Epochs and restarts
  // ===========================================================================

  a_activation_boundary: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    activate |-> activate_at_boundary || (!run && issue_idle));

  a_boundary_is_slot_zero: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    activate && activate_at_boundary |-> slot_start && (slot_number == '0));

  a_epoch_of_job: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    handshake && old_valid
    |-> ($signed(job_desc.frame - activation_frame) >= 0) == (job_plan == active_buffer));

  a_restart_once: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    handshake && job_desc.restart |-> restart_expected);

  a_restart_taken: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    handshake && restart_expected |-> job_desc.restart);

  c_commit_in_flight: cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    activate && ((changed & issued) != '0));

  c_restart_after_change: cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    handshake && job_desc.restart && change_restart[job_desc.channel]);

  a_build_after_release: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    build_start || entry_write |-> !plan_busy[build_buffer] && !(old_valid && !activate));

  a_build_buffer_free: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    entry_write |-> !(walk_entry_read && (walk_entry_buffer == build_buffer))
                 && !(walk_list_read && (walk_list_buffer == build_buffer)));

  // ===========================================================================
  // Queues
  // ===========================================================================

  a_forward_queue: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    forward_count <= (FWD_QUEUE_DEPTH + 1)'(FWD_QUEUE_DEPTH));

  a_forward_no_underflow: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    spectrum_complete || spectrum_overrun |-> forward_count != '0);

  a_one_spectrum_event: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    !(spectrum_complete && spectrum_overrun));

  a_spectrum_matches: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    spectrum_complete |-> (spectrum_subband == forward_subband)
                       && (spectrum_frame == forward_frame));

  a_walk_queue: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    32'(walk_count) <= SPEC_POOL);

  // A retry is decided only for a channel that an earlier pass left behind
  c_retried_channel: cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    retry_issue);

  // ===========================================================================
  // Contexts and access
  // ===========================================================================

  a_cond_load_in_flight: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    cond_load_req |-> issued[cond_load_channel]);

  a_cond_store_in_flight: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    cond_store_valid |-> issued[cond_store_channel]);

  a_sym_load_in_flight: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    sym_load_req |-> issued[sym_load_channel]);

  a_sym_store_in_flight: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    sym_store_valid |-> issued[sym_store_channel]);

  a_chan_done_pulse: assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    chan_done |=> !chan_done);

  a_status_done_pulse: assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    status_done |=> !status_done);

  a_issue_only_at_start: assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    slot_issue |-> $past(slot_start));

endmodule
