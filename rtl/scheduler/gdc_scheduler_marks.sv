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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_old     <= '0;
      restart_new     <= '0;
      status_blank    <= '0;
      status_armed    <= '0;
      status_wait_new <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic this_issue;
        logic old_next;
        logic new_next;
        logic stored;
        this_issue = issue_load && (issue_channel == CHANNEL_W'(channel));
        stored     = status_store && (status_store_channel == CHANNEL_W'(channel));
        old_next   = restart_old[channel] && !this_issue;
        new_next   = restart_new[channel] && !(this_issue && issue_active);

        if (activate) begin
          old_next = old_next || new_next;
          new_next = changed[channel];
        end
        if (restart_all && active_enabled[channel]) begin
          old_next = 1'b1;
        end
        restart_old[channel] <= old_next;
        restart_new[channel] <= new_next;

        // Blank from a change until a job under the new entry stores status
        if (activate) begin
          status_wait_new[channel] <= changed[channel];
        end
        if (activate && changed[channel]) begin
          status_blank[channel] <= 1'b1;
          status_armed[channel] <= 1'b0;
        end else if (this_issue && status_blank[channel]
                     && (issue_active || !status_wait_new[channel])) begin
          status_armed[channel] <= 1'b1;
        end else if (stored && status_armed[channel]) begin
          status_blank[channel] <= 1'b0;
          status_armed[channel] <= 1'b0;
        end
      end
    end
  end

endmodule
