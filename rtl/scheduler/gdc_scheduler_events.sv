// =============================================================================
// gdc_scheduler_events.sv : commit and overrun events of a scheduler
// =============================================================================

module gdc_scheduler_events
  import gdc_pkg::*;
#(
  parameter event_type_e APPLIED_KIND  = EVENT_COMMIT_APPLIED,
  parameter event_type_e REJECTED_KIND = EVENT_COMMIT_REJECTED,
  parameter event_type_e OVERRUN_KIND  = EVENT_SUBBAND_OVERRUN
) (
  input  logic                      clk,
  input  logic                      rst_n,

  input  logic                      activate,
  input  logic                      activation_immediate,
  input  logic [FRAME_NUMBER_W-1:0] activation_frame,
  input  logic                      build_done,
  input  logic                      build_rejected,
  input  reject_reason_e            build_reason,
  input  logic [CHANNEL_W-1:0]      build_offending,
  input  logic                      overrun_valid,
  input  logic [SUBBAND_W-1:0]      overrun_subband,
  input  logic [FRAME_NUMBER_W-1:0] overrun_frame,

  gdc_event_if.source               events
);

  logic        applied_waiting;
  logic        rejected_waiting;
  logic        overrun_waiting;
  logic [27:0] rejected_info;
  logic [27:0] overrun_info;

  // Overrun first, then rejection, then application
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
        events.entry    <= '{kind: OVERRUN_KIND, info: overrun_info};
        overrun_waiting <= 1'b0;
      end else if (rejected_waiting) begin
        events.valid     <= 1'b1;
        events.entry     <= '{kind: REJECTED_KIND, info: rejected_info};
        rejected_waiting <= 1'b0;
      end else if (applied_waiting) begin
        events.valid    <= 1'b1;
        events.entry    <= '{kind: APPLIED_KIND,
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
