// =============================================================================
// gdc_reg_access_checker.sv : APB completer and unit access assertions
// =============================================================================

module gdc_reg_access_checker #(
  parameter int TARGETS  = 5,
  parameter int TARGET_W = 3
) (
  input logic                clk,
  input logic                rst_n,
  input logic                psel,
  input logic                penable,
  input logic                pready,
  input logic                pslverr,
  input logic                waiting,
  input logic [TARGET_W-1:0] target,
  input logic                direct_write,
  input logic [TARGETS-1:0]  unit_req,
  input logic [TARGETS-1:0]  unit_done
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  // ===========================================================================
  // APB completer
  // ===========================================================================

  a_no_ready_in_reset : assert property (@(posedge clk) !rst_n |-> !pready);

  a_error_with_ready : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    pslverr |-> pready);

  a_ready_in_access : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    pready |-> psel);

  a_ready_once : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    pready && penable |=> !pready);

  // ===========================================================================
  // Unit requests
  // ===========================================================================

  a_wait_on_unit : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    waiting |-> (target != '0) && (32'(target) <= TARGETS));

  a_direct_alone : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    direct_write |-> !waiting && (unit_req == '0));

  a_one_unit : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    $onehot0(unit_req));

  a_request_held : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    (unit_req != '0) && ((unit_req & unit_done) == '0) |=> $stable(unit_req));

  a_request_ends : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    (unit_req & unit_done) != '0 |=> unit_req == '0);

  c_unit_access : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    (unit_req & unit_done) != '0);

endmodule
