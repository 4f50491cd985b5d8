// =============================================================================
// gdc_scheduler_commit.sv : commit, plan activation and old-plan release
// =============================================================================

module gdc_scheduler_commit
  import gdc_pkg::*;
#(
  parameter bit RECHECK = 1'b0
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       running,

  // Commit request and status
  input  logic                       commit_request,
  output logic                       commit_pending,
  output logic                       commit_applied,
  output logic                       commit_rejected,
  output reject_reason_e             reject_reason,
  output logic [CHANNEL_FIELD_W-1:0] reject_index,

  // Builder
  input  logic                       clear_done,
  input  logic                       build_busy,
  input  logic                       build_done,
  input  logic                       build_rejected,
  input  reject_reason_e             build_reason,
  input  logic [CHANNEL_W-1:0]       build_offending,
  input  logic                       admit_start,
  input  logic [SUBBANDS-1:0]        built_has_channels,
  input  logic [CHANNELS-1:0]        built_enabled,
  output logic                       build_start,
  output logic                       build_buffer,

  // Activation points
  input  logic                       boundary,
  input  logic [FRAME_NUMBER_W-1:0]  boundary_frame,
  input  logic                       immediate,
  input  logic [1:0]                 plan_busy,
  output logic                       activate,

  // Active plan
  output logic                       active_valid,
  output logic                       active_buffer,
  output logic [FRAME_NUMBER_W-1:0]  activation_frame,
  output logic                       activation_immediate,
  output logic [SUBBANDS-1:0]        active_has_channels,
  output logic [CHANNELS-1:0]        active_enabled
);

  logic build_requested;
  logic old_valid;
  logic built_valid;
  logic release_old;
  logic recheck;

  assign build_buffer = !active_buffer;
  assign build_start  = build_requested && clear_done && !old_valid && !build_busy;
  assign activate     = built_valid && !recheck && (boundary || immediate);
  assign release_old  = old_valid && !plan_busy[!active_buffer];

  // ===========================================================================
  // Recheck after a RUN rise
  // ===========================================================================

  // A plan checked from idle is valid only on a stopped timeline, so a rise
  // of running before its activation builds and checks it again
  logic idle_checked;

  if (RECHECK) begin : g_recheck
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        idle_checked <= 1'b0;
      end else if (admit_start) begin
        idle_checked <= !running;
      end
    end

    assign recheck = built_valid && idle_checked && running;
  end else begin : g_no_recheck
    logic unused_recheck;

    assign idle_checked   = 1'b0;
    assign recheck        = 1'b0;
    assign unused_recheck = ^{running, admit_start, idle_checked};
  end

  // ===========================================================================
  // Commit and activation
  // ===========================================================================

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

      if (recheck) begin
        built_valid     <= 1'b0;
        build_requested <= 1'b1;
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
        old_valid            <= active_valid && boundary;
        activation_frame     <= boundary ? boundary_frame : '0;
        activation_immediate <= !boundary;
        active_has_channels  <= built_has_channels;
        active_enabled       <= built_enabled;
      end else if (release_old) begin
        old_valid <= 1'b0;
      end
    end
  end

endmodule
