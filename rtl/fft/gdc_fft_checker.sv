// =============================================================================
// gdc_fft_checker.sv : stream framing and latency assertions of gdc_fft
// =============================================================================

module gdc_fft_checker #(
  parameter int POINTS        = 256,
  parameter bit NATURAL_ORDER = 1'b1,
  parameter int LATENCY       = 540,
  parameter int TAG_DEPTH     = 4
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      in_valid,
  input logic                      in_first,
  input logic                      in_last,
  input logic                      input_valid,
  input logic [$clog2(POINTS)-1:0] in_position,
  input logic                      out_valid,
  input logic                      final_valid,
  input logic                      out_first,
  input logic                      out_last,
  input logic [$clog2(POINTS)-1:0] out_index,
  input logic [$clog2(TAG_DEPTH):0] tag_count
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  localparam int LEVELS   = $clog2(POINTS);
  localparam int STAMPS   = 4;
  localparam int STAMP_W  = 32;

  logic [LEVELS-1:0]  in_seen;
  logic [LEVELS-1:0]  out_seen;
  logic [LEVELS-1:0]  expected_index;
  logic [STAMP_W-1:0] cycle;
  logic [STAMP_W-1:0] stamp [STAMPS];
  logic [1:0]         stamp_write;
  logic [1:0]         stamp_read;
  logic [2:0]         stamp_count;
  logic [STAMP_W-1:0] elapsed;

  // ===========================================================================
  // Reference counters
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_seen     <= '0;
      out_seen    <= '0;
      cycle       <= '0;
      stamp_write <= '0;
      stamp_read  <= '0;
      stamp_count <= '0;
    end else begin
      cycle <= cycle + 1'b1;
      // Counts restart on every first point, so a framing error is flagged
      // where it happens and not on every later transform
      if (in_valid) begin
        in_seen <= in_first ? LEVELS'(1) : in_seen + 1'b1;
      end
      if (out_valid) begin
        out_seen <= out_first ? LEVELS'(1) : out_seen + 1'b1;
      end
      if (in_valid && in_last) begin
        stamp[stamp_write] <= cycle;
        stamp_write        <= stamp_write + 1'b1;
      end
      if (out_valid && out_last) begin
        stamp_read <= stamp_read + 1'b1;
      end
      stamp_count <= stamp_count + 3'(in_valid && in_last) - 3'(out_valid && out_last);
    end
  end

  always_comb begin
    if (NATURAL_ORDER) begin
      expected_index = out_seen;
    end else begin
      for (int bit_index = 0; bit_index < LEVELS; bit_index++) begin
        expected_index[bit_index] = out_seen[LEVELS-1-bit_index];
      end
    end
  end

  assign elapsed = cycle - stamp[stamp_read];

  // ===========================================================================
  // Reset
  // ===========================================================================

  reset_holds_input: assert property (@(posedge clk)
    !rst_n |=> !input_valid && (in_position == '0));

  reset_holds_output: assert property (@(posedge clk)
    !rst_n |=> !final_valid);

  // ===========================================================================
  // Input framing
  // ===========================================================================

  input_first: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    in_valid |-> (in_first == (in_seen == '0)));

  input_last: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    in_valid |-> (in_last == (in_seen == LEVELS'(POINTS - 1))));

  // ===========================================================================
  // Output framing, count and index
  // ===========================================================================

  output_first: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    out_valid |-> (out_first == (out_seen == '0)));

  output_last: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    out_valid |-> (out_last == (out_seen == LEVELS'(POINTS - 1))));

  output_index: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    out_valid |-> (out_index == expected_index));

  output_has_input: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    out_valid && out_last |-> (stamp_count != '0));

  // ===========================================================================
  // Flush bound and tag queue
  // ===========================================================================

  output_latency: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    out_valid && out_last |-> (elapsed == STAMP_W'(LATENCY)));

  output_overdue: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    (stamp_count != '0) |-> (elapsed <= STAMP_W'(LATENCY)));

  tag_queue_bound: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    tag_count <= ($clog2(TAG_DEPTH) + 1)'(TAG_DEPTH));

endmodule
