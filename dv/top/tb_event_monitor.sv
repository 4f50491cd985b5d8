// =============================================================================
// tb_event_monitor.sv : scheduler slot starts and event posts
// =============================================================================

module tb_event_monitor
  import gdc_pkg::*;
(
  input logic                      clk,
  input logic                      slot_start,
  input logic [SUBBAND_W-1:0]      slot_number,
  input logic [FRAME_NUMBER_W-1:0] slot_frame,
  input logic                      event_valid,
  input event_t                    event_entry
);

  always @(posedge clk) begin
    tb_top_pkg::scheduler_clock++;
    if (slot_start) begin
      tb_top_pkg::slot_started     = int'(slot_number);
      tb_top_pkg::frame_started    = int'(slot_frame);
      tb_top_pkg::slot_start_clock = tb_top_pkg::scheduler_clock;
    end
    if (event_valid && event_entry.kind == EVENT_SUBBAND_OVERRUN)
      tb_top_pkg::overrun_posts.push_back(tb_top_pkg::scheduler_clock);
    if (event_valid && event_entry.kind == EVENT_COMMIT_REJECTED)
      tb_top_pkg::rejected_posts.push_back(tb_top_pkg::scheduler_clock);
  end

endmodule
