// =============================================================================
// gdc_scheduler_events_checker.sv : scheduler event assertions
// =============================================================================

module gdc_scheduler_events_checker
  import gdc_pkg::*;
#(
  parameter event_type_e APPLIED_KIND  = EVENT_COMMIT_APPLIED,
  parameter event_type_e REJECTED_KIND = EVENT_COMMIT_REJECTED,
  parameter event_type_e OVERRUN_KIND  = EVENT_SUBBAND_OVERRUN
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      activation_immediate,
  input logic [FRAME_NUMBER_W-1:0] activation_frame,
  input logic                      applied_waiting,
  input logic                      rejected_waiting,
  input logic                      overrun_waiting,
  input logic                      event_valid,
  input event_t                    event_entry
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  a_event_was_waiting : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    event_valid |-> $past(applied_waiting || rejected_waiting || overrun_waiting));

  a_event_kind : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    event_valid |-> (event_entry.kind inside {APPLIED_KIND, REJECTED_KIND, OVERRUN_KIND}));

  a_overrun_first : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    overrun_waiting |=> event_valid && (event_entry.kind == OVERRUN_KIND));

  a_applied_info : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    event_valid && (event_entry.kind == APPLIED_KIND)
    |-> event_entry.info == $past(28'({activation_immediate, activation_frame})));

  a_waiting_drains : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    (applied_waiting || rejected_waiting || overrun_waiting) |=> event_valid);

  // Only one commit is pending at a time, so a commit result can wait only
  // beside an overrun, which goes first
  c_two_waiting : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    (applied_waiting || rejected_waiting) && overrun_waiting);

endmodule
