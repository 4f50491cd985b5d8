// =============================================================================
// gdc_tx_subband_checker.sv : overlap-add buffer and bank read assertions
// =============================================================================

module gdc_tx_subband_checker
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input logic                      clk,
  input logic                      rst_n,
  input logic                      restart,

  input logic                      in_valid,
  input logic                      in_first,
  input logic                      in_last,
  input logic [TX_BIN_W-1:0]       in_index,
  input logic                      taking,

  input logic                      block_begin,
  input logic [SUBBAND_W-1:0]      begin_subband,
  input logic                      begin_half,
  input logic                      block_end,
  input logic                      in_time,
  input logic [SUBBAND_W-1:0]      end_subband,
  input logic [FRAME_NUMBER_W-1:0] end_frame,

  input logic                      read_issue,
  input logic [SUBBAND_W-1:0]      read_subband,
  input logic                      read_half,
  input logic [$clog2(TX_SUB_HALF)-1:0] read_index,
  input logic [FRAME_NUMBER_W-1:0] read_block,
  input logic                      done_valid,

  input logic                      tick,
  input logic                      walk_active,
  input logic                      pick_valid,
  input logic [3:0]                credit,
  input logic                      fifo_push,
  input logic [3:0]                fifo_count,

  input logic                      out_valid,
  input logic                      out_last
);

  localparam int TX_SUB_HALF_W     = $clog2(TX_SUB_HALF);
  localparam int STREAM_CLOCKS_MAX = 600;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!$sampled(rst_n));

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
  // Inverse transform output order
  // ===========================================================================

  a_first_on_index_0 : assert property (in_valid && in_first |-> in_index == '0);

  a_last_on_index_1023 : assert property (
    in_valid && in_last && (in_first || taking) |-> in_index == TX_BIN_W'(TX_SPEC_BINS - 1));

  // j + 512 follows j, so the tail write follows its read at one address
  a_pair_follows : assert property (disable iff (!$sampled(rst_n && reset_done))
    in_valid && (in_first || taking) && !in_index[TX_BIN_W-1]
    |=> in_valid && (in_index == $past(in_index) + TX_BIN_W'(TX_SUB_HALF)));

  // ===========================================================================
  // Completed half-blocks (review finding T1)
  // ===========================================================================

  // A half is written once its block ends in time, and stops being so when
  // the next block for it begins
  logic [SUBBANDS-1:0][1:0]                     written;
  logic [SUBBANDS-1:0][1:0][FRAME_NUMBER_W-1:0] written_block;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      written <= '0;
    end else begin
      if (block_begin) begin
        written[begin_subband][begin_half] <= 1'b0;
      end
      if (block_end && in_time) begin
        written[end_subband][end_frame[0]]       <= 1'b1;
        written_block[end_subband][end_frame[0]] <= end_frame;
      end
    end
  end

  a_read_after_write : assert property (
    read_issue |-> written[read_subband][read_half]
                && (written_block[read_subband][read_half] == read_block));

  a_read_port_free : assert property (read_issue |-> !done_valid);

  // The next block for a half begins only once the walk has read the last
  // sample of the block that it holds
  logic [SUBBANDS-1:0][1:0] read_through;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      read_through <= '0;
    end else begin
      if (block_end && in_time) begin
        read_through[end_subband][end_frame[0]] <= 1'b0;
      end
      if (read_issue && (read_index == TX_SUB_HALF_W'(TX_FRAME_PFB_FRAMES - 1))
          && (written_block[read_subband][read_half] == read_block)) begin
        read_through[read_subband][read_half] <= 1'b1;
      end
    end
  end

  a_write_after_read : assert property (
    block_begin && written[begin_subband][begin_half] |-> read_through[begin_subband][begin_half]);

  // ===========================================================================
  // In-time check
  // ===========================================================================

  // Until the first tick after reset or after run rises, every block is in
  // time. A tick in the clock of the rise counts as after it.
  logic ticked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ticked <= 1'b0;
    end else if (tick) begin
      ticked <= 1'b1;
    end else if (restart) begin
      ticked <= 1'b0;
    end
  end

  a_in_time_before_tick : assert property (block_end && !ticked && !tick |-> in_time);

  // ===========================================================================
  // Bank stream
  // ===========================================================================

  logic [9:0] stream_clocks;

  always_ff @(posedge clk) begin
    if (!rst_n || tick) begin
      stream_clocks <= '0;
    end else if (stream_clocks != '1) begin
      stream_clocks <= stream_clocks + 1'b1;
    end
  end

  a_stream_done_before_tick : assert property (tick |-> !walk_active && !pick_valid && (credit == '0));

  a_stream_within_bound : assert property (out_valid && out_last |-> stream_clocks <= 10'(STREAM_CLOCKS_MAX));

  a_fifo_room : assert property (fifo_push |-> fifo_count <= 4'd8);

  // ===========================================================================
  // Corner cases
  // ===========================================================================

  c_late_block : cover property (block_end && !in_time);

  c_read_waits_for_write : cover property (pick_valid && done_valid);

endmodule
