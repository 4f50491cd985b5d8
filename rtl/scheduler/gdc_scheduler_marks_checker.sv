// =============================================================================
// gdc_scheduler_marks_checker.sv : restart and STATUS blank mark assertions
// =============================================================================

module gdc_scheduler_marks_checker
  import gdc_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,
  input logic                 activate,
  input logic [CHANNELS-1:0]  changed,
  input logic                 restart_all,
  input logic [CHANNELS-1:0]  active_enabled,
  input logic                 issue_load,
  input logic [CHANNEL_W-1:0] issue_channel,
  input logic                 issue_active,
  input logic [CHANNELS-1:0]  restart_old,
  input logic [CHANNELS-1:0]  restart_new,
  input logic [CHANNELS-1:0]  status_blank,
  input logic [CHANNELS-1:0]  status_armed
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic                reset_done;
  logic [CHANNELS-1:0] activated_changes;

  always_ff @(posedge clk) begin
    reset_done        <= rst_n;
    activated_changes <= activate ? changed : '0;
  end

  // ===========================================================================
  // Restart marks
  // ===========================================================================

  a_new_from_change : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    (restart_new & ~$past(restart_new) & ~activated_changes) == '0);

  a_old_from_mark : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    (restart_old & ~$past(restart_old)
     & ~($past(activate) ? $past(restart_new) : '0)
     & ~($past(restart_all) ? $past(active_enabled) : '0)) == '0);

  a_restart_all : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    restart_all |=> (restart_old & $past(active_enabled)) == $past(active_enabled));

  a_restart_taken : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    issue_load && !activate && !restart_all |=> !restart_old[$past(issue_channel)]);

  a_new_taken_by_active : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    issue_load && issue_active && !activate |=> !restart_new[$past(issue_channel)]);

  // ===========================================================================
  // STATUS blank
  // ===========================================================================

  a_blank_from_change : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    (status_blank & ~$past(status_blank) & ~activated_changes) == '0);

  a_armed_while_blank : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    (status_armed & ~status_blank) == '0);

  c_restart_taken : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    issue_load && restart_old[issue_channel]);

  c_blank_cleared : cover property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    ((~status_blank & $past(status_blank)) != '0));

endmodule
