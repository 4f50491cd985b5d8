// =============================================================================
// gdc_output_checker.sv : record FIFO and output stream assertions
// =============================================================================

module gdc_output_checker #(
  parameter int DEPTH     = 4096,
  parameter int WIDTH     = 64,
  parameter int OUT_DEPTH = 16,
  parameter int HELD_W    = 13,
  parameter int PAIR_W    = 11,
  parameter int BUF_COUNT_W = 5,
  parameter int FLIGHT_W  = 2
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   in_valid,
  input logic [WIDTH-1:0]       in_data,
  input logic                   in_drop,
  input logic                   accept,
  input logic                   out_valid,
  input logic                   out_ready,
  input logic [WIDTH-1:0]       out_data,
  input logic [HELD_W-1:0]      held,
  input logic [PAIR_W:0]        ram_pairs,
  input logic [BUF_COUNT_W-1:0] buf_count,
  input logic [FLIGHT_W-1:0]    in_flight,
  input logic                   low_valid,
  input logic                   pair_valid,
  input logic                   to_ram,
  input logic                   ram_read,
  input logic                   buf_pop
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  // ===========================================================================
  // Stream handshake
  // ===========================================================================

  a_no_valid_in_reset : assert property (@(posedge clk) !rst_n |-> !out_valid);

  a_valid_held : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    out_valid && !out_ready |=> out_valid);

  a_data_stable : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    out_valid && !out_ready |=> $stable(out_data));

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  a_held_bound : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    held <= HELD_W'(DEPTH));

  a_drop_only_full : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    in_drop |-> (held == HELD_W'(DEPTH)) && in_valid);

  a_accept_not_full : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    accept |-> (held < HELD_W'(DEPTH)));

  a_held_total : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    32'(held) == 32'(out_valid) + 32'(buf_count) + 2 * 32'(in_flight)
               + 2 * 32'(ram_pairs) + 2 * 32'(pair_valid) + 32'(low_valid));

  a_ram_bound : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    32'(ram_pairs) <= DEPTH / 2);

  a_ram_no_underflow : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    ram_read |-> (ram_pairs != '0) && !pair_valid);

  a_buffer_bound : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    32'(buf_count) <= OUT_DEPTH);

  a_buffer_no_underflow : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    buf_pop |-> (buf_count != '0));

  a_one_pair_pending : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    pair_valid |-> !(to_ram && low_valid));

  // ===========================================================================
  // Records in order, none lost or duplicated
  // ===========================================================================

  logic [WIDTH-1:0] expected [$];
  logic             out_fire;
  logic [WIDTH-1:0] expected_head;
  int unsigned      expected_count;

  assign out_fire       = out_valid && out_ready;
  assign expected_count = expected.size();
  assign expected_head  = (expected.size() != 0) ? expected[0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (out_fire && (expected.size() != 0)) begin
        void'(expected.pop_front());
      end
      if (accept) begin
        expected.push_back(in_data);
      end
    end
  end

  a_record_count : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    32'(held) == expected_count);

  a_record_in_turn : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    out_fire |-> (expected_count != 0) && (out_data == expected_head));

  c_drop : cover property (@(posedge clk) disable iff (!$sampled(rst_n)) in_drop);

endmodule
