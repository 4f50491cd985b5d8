// =============================================================================
// gdc_scheduler_commit_checker.sv : commit and activation assertions
// =============================================================================

module gdc_scheduler_commit_checker #(
  parameter bit RECHECK = 1'b0
) (
  input logic       clk,
  input logic       rst_n,
  input logic       running,
  input logic       commit_request,
  input logic       commit_pending,
  input logic       commit_applied,
  input logic       commit_rejected,
  input logic       build_start,
  input logic       build_done,
  input logic       build_rejected,
  input logic       build_requested,
  input logic       built_valid,
  input logic       boundary,
  input logic       immediate,
  input logic       activate,
  input logic       recheck,
  input logic       idle_checked,
  input logic       active_valid,
  input logic       active_buffer,
  input logic       old_valid,
  input logic [1:0] plan_busy
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;
  logic old_busy;

  assign old_busy = active_buffer ? plan_busy[0] : plan_busy[1];

  always_ff @(posedge clk) reset_done <= rst_n;

  // ===========================================================================
  // Commit
  // ===========================================================================

  a_one_outcome : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    !(commit_applied && commit_rejected));

  a_build_when_pending : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    (build_requested || built_valid) |-> commit_pending);

  a_pending_held : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    commit_pending && !activate && !(build_done && build_rejected) |=> commit_pending);

  a_build_after_release : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    build_start |-> !old_valid && !built_valid);

  // ===========================================================================
  // Activation
  // ===========================================================================

  a_activate_built : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    activate |-> built_valid && (boundary || immediate));

  a_buffer_switch : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    activate |=> active_valid && (active_buffer != $past(active_buffer)));

  a_buffer_held : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    !$past(activate) |-> $stable(active_buffer));

  a_old_from_boundary : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    $rose(old_valid) |-> $past(activate && boundary && active_valid));

  a_old_released_free : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    $fell(old_valid) |-> !$past(old_busy));

  // ===========================================================================
  // Recheck
  // ===========================================================================

  if (RECHECK) begin : g_recheck
    a_no_stale_activation : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      activate |-> !(idle_checked && running));

    a_recheck_requests : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
      recheck |=> build_requested && !built_valid);

    c_recheck : cover property (@(posedge clk) disable iff (!$sampled(rst_n)) recheck);
  end else begin : g_no_recheck
    a_never_recheck : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !recheck);
  end

  c_boundary_activation : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    activate && boundary);

  c_immediate_activation : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    activate && !boundary);

  c_request_while_pending : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    commit_request && commit_pending);

endmodule
