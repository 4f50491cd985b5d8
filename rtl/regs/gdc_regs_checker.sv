// =============================================================================
// gdc_regs_checker.sv : APB completer and unit access assertions
// =============================================================================

module gdc_regs_checker #(
  parameter int IRQ_BITS = 9
) (
  input logic                clk,
  input logic                rst_n,
  input logic                psel,
  input logic                penable,
  input logic                pready,
  input logic                pslverr,
  input logic [4:0]          unit_req,
  input logic [4:0]          unit_done,
  input logic                irq,
  input logic [IRQ_BITS-1:0] irq_status,
  input logic [IRQ_BITS-1:0] irq_enable
);

  a_no_ready_in_reset : assert property (@(posedge clk) !rst_n |-> !pready);

  a_error_with_ready : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    pslverr |-> pready);

  a_ready_in_access : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    pready |-> psel);

  a_one_unit : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    $onehot0(unit_req));

  a_request_held : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    (unit_req != '0) && ((unit_req & unit_done) == '0) |=> $stable(unit_req));

  a_request_ends : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    (unit_req & unit_done) != '0 |=> unit_req == '0);

  a_irq_follows : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    irq == $past(|(irq_status & irq_enable)));

endmodule
