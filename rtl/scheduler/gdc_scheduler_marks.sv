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

  // The next marks are written bit by bit at the issued and stored channels,
  // because a one-hot decode of a channel costs the simulator a shift of the
  // whole vector on every clock. The channels are read only under their
  // valid, so that a channel number left unknown between jobs leaves the
  // marks known in the four-state runs.
  logic                issue_arm;
  logic                store_clear;
  logic [CHANNELS-1:0] old_next;
  logic [CHANNELS-1:0] new_next;
  logic [CHANNELS-1:0] blank_next;
  logic [CHANNELS-1:0] armed_next;

  // STATUS stays blank from a change until a job under the new entry stores
  // status. A change wins over an issue, and an issue over a store.
  assign issue_arm   = issue_load && status_blank[issue_channel]
                       && !(activate && changed[issue_channel])
                       && (issue_active || !status_wait_new[issue_channel]);
  assign store_clear = status_store && status_armed[status_store_channel]
                       && !(activate && changed[status_store_channel])
                       && !(issue_arm && (issue_channel == status_store_channel));

  always_comb begin
    old_next   = restart_old;
    new_next   = restart_new;
    blank_next = status_blank;
    armed_next = status_armed;

    if (issue_load) begin
      old_next[issue_channel] = 1'b0;
      if (issue_active) begin
        new_next[issue_channel] = 1'b0;
      end
    end

    if (activate) begin
      old_next   = old_next | new_next;
      new_next   = changed;
      blank_next = blank_next | changed;
      armed_next = armed_next & ~changed;
    end
    if (restart_all) begin
      old_next = old_next | active_enabled;
    end

    if (issue_arm) begin
      armed_next[issue_channel] = 1'b1;
    end
    if (store_clear) begin
      blank_next[status_store_channel] = 1'b0;
      armed_next[status_store_channel] = 1'b0;
    end
  end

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
      status_blank <= blank_next;
      status_armed <= armed_next;
      if (activate) begin
        status_wait_new <= changed;
      end
    end
  end

endmodule
