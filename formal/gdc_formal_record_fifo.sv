// =============================================================================
// gdc_formal_record_fifo.sv : record FIFO proof harness
// =============================================================================

module gdc_formal_record_fifo #(
  parameter int DEPTH      = 8,
  parameter int OUT_DEPTH  = 4,
  parameter int WAIT_LIMIT = 8
) (
  input logic clk,
  input logic rst_n,
  input logic in_valid,
  input logic in_mark,
  input logic out_ready
);

  localparam int WIDTH   = 1;
  localparam int COUNT_W = $clog2(DEPTH + 1) + 1;

  typedef enum logic [1:0] {
    MARK_IDLE,
    MARK_TRACKED,
    MARK_GONE
  } mark_state_e;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  // The record chosen freely by the solver carries a 1, every other a 0
  logic             mark_now;
  logic [WIDTH-1:0] in_data;
  logic             in_drop;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;

  assign in_data = mark_now;

  gdc_record_fifo #(
    .DEPTH     (DEPTH),
    .WIDTH     (WIDTH),
    .OUT_DEPTH (OUT_DEPTH)
  ) u_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_data   (in_data),
    .in_drop   (in_drop),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Reference count and tracked record
  // ===========================================================================

  logic               accept;
  logic               out_fire;
  logic [COUNT_W-1:0] stored;
  logic [COUNT_W-1:0] ahead;
  mark_state_e        mark_state;
  logic [3:0]         wait_count;
  logic               stalled;
  logic [WIDTH-1:0]   stalled_data;
  logic               mark_dropped;
  logic               seen_drop;

  assign accept   = in_valid && !in_drop;
  assign out_fire = out_valid && out_ready;
  assign mark_now = in_valid && in_mark && (mark_state == MARK_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored       <= '0;
      ahead        <= '0;
      mark_state   <= MARK_IDLE;
      mark_dropped <= 1'b0;
      seen_drop    <= 1'b0;
      wait_count   <= '0;
      stalled      <= 1'b0;
      stalled_data <= '0;
    end else begin
      stored <= stored + COUNT_W'(accept) - COUNT_W'(out_fire);

      if (in_drop) begin
        seen_drop <= 1'b1;
      end

      case (mark_state)
        MARK_IDLE: begin
          if (mark_now) begin
            mark_state   <= in_drop ? MARK_GONE : MARK_TRACKED;
            mark_dropped <= in_drop;
            ahead        <= stored - COUNT_W'(out_fire);
          end
        end
        MARK_TRACKED: begin
          if (out_fire) begin
            if (ahead == '0) begin
              mark_state <= MARK_GONE;
            end else begin
              ahead <= ahead - 1'b1;
            end
          end
        end
        default: begin
        end
      endcase

      wait_count   <= ((stored != '0) && !out_valid) ? wait_count + 1'b1 : '0;
      stalled      <= out_valid && !out_ready;
      stalled_data <= out_data;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Capacity
      a_inside_bound : assert (stored <= COUNT_W'(DEPTH));
      a_drop_only_full : assert (in_drop == (in_valid && (stored == COUNT_W'(DEPTH))));
      a_no_output_empty : assert (!out_valid || (stored != '0));

      // Order, loss and duplication
      a_mark_in_turn : assert (!(out_fire && out_data[0])
                               || ((mark_state == MARK_TRACKED) && (ahead == '0)));
      a_mark_delivered : assert (!(out_fire && (mark_state == MARK_TRACKED) && (ahead == '0))
                                 || out_data[0]);
      a_mark_ahead : assert ((mark_state != MARK_TRACKED) || (ahead < stored));

      // Progress and stream rules
      a_output_wait : assert (wait_count < 4'(WAIT_LIMIT));
      a_valid_held : assert (!stalled || out_valid);
      a_data_held : assert (!stalled || (out_data == stalled_data));

      c_mark_after_drop : cover (out_fire && out_data[0] && seen_drop && !mark_dropped);
      c_mark_dropped : cover ((mark_state == MARK_GONE) && mark_dropped);
    end
  end

endmodule
