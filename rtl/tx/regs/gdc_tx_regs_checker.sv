// =============================================================================
// gdc_tx_regs_checker.sv : transmit register file assertions
// =============================================================================

module gdc_tx_regs_checker #(
  parameter int IRQ_BITS = 10,
  parameter int COUNTERS = 5
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      irq,
  input logic [IRQ_BITS-1:0]       irq_status,
  input logic [IRQ_BITS-1:0]       irq_enable,
  input logic [COUNTERS-1:0]       count_clear,
  input logic [COUNTERS-1:0][31:0] counter,
  input logic                      coef_target,
  input logic                      run,
  input logic [11:0]               coef_index
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  // An assertion that looks a clock back is disabled in the first clock after
  // reset, whose past still holds the state from before the reset edge. The
  // register is read through $sampled, because a four-state simulator reads a
  // disable condition after the clock's own updates.
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  // ===========================================================================
  // Prototype access
  // ===========================================================================

  // A prototype access is never made while the bank runs
  a_coef_stopped : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    coef_target |-> !run);

  a_coef_index_range : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    coef_index < 12'd3072);

  // ===========================================================================
  // Interrupt and counters
  // ===========================================================================

  a_irq_follows : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    irq == $past(|(irq_status & irq_enable)));

  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    a_count_rises : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
      !count_clear[index] |=> counter[index] >= $past(counter[index]));
  end

endmodule
