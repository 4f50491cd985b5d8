// =============================================================================
// gdc_scheduler_marks.sv : per-channel restart and STATUS blank marks
// =============================================================================

module gdc_scheduler_marks
  import gdc_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,

  // Plan changes
  input  logic                 activate,
  input  logic [CHANNELS-1:0]  changed,
  input  logic                 restart_all,
  input  logic [CHANNELS-1:0]  active_enabled,
  input  logic                 active_buffer,

  // Job loads
  input  logic                 issue_load,
  input  logic [CHANNEL_W-1:0] issue_channel,
  input  logic                 issue_plan,
  output logic                 issue_restart,

  // Status stores
  input  logic                 status_store,
  input  logic [CHANNEL_W-1:0] status_store_channel,
  output logic [CHANNELS-1:0]  status_blank
);

  // restart_new belongs to the latest activation and is taken only by a job
  // of the active plan, because a late job of the previous plan still runs
  // the old entry. restart_old may be taken by any job.
  logic [CHANNELS-1:0] restart_old;
  logic [CHANNELS-1:0] restart_new;
  logic [CHANNELS-1:0] status_armed;
  logic [CHANNELS-1:0] status_wait_new;
  logic                issue_active;

  assign issue_active  = (issue_plan == active_buffer);
  assign issue_restart = restart_old[issue_channel] || (restart_new[issue_channel] && issue_active);

  // One-hot decodes of the issued channel and the channel whose status is stored
  logic [CHANNELS-1:0] issue_select;
  logic [CHANNELS-1:0] store_select;
  logic [CHANNELS-1:0] change_select;
  logic [CHANNELS-1:0] old_next;
  logic [CHANNELS-1:0] new_next;
  logic [CHANNELS-1:0] status_arm;
  logic [CHANNELS-1:0] status_clear;

  // The channel is decoded only under its valid, so that a channel number
  // left unknown between jobs leaves the marks known in the four-state runs
  assign issue_select  = issue_load ? CHANNELS'(1) << issue_channel : '0;
  assign store_select  = status_store ? CHANNELS'(1) << status_store_channel : '0;
  assign change_select = activate ? changed : '0;

  always_comb begin
    old_next = restart_old & ~issue_select;
    new_next = restart_new & ~(issue_active ? issue_select : '0);
    if (activate) begin
      old_next = old_next | new_next;
      new_next = changed;
    end
    if (restart_all) begin
      old_next = old_next | active_enabled;
    end
  end

  // STATUS stays blank from a change until a job under the new entry stores
  // status. A change wins over an issue, and an issue over a store.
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

endmodule
