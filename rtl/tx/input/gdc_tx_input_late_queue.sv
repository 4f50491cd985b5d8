// =============================================================================
// gdc_tx_input_late_queue.sv : late-record drops waiting for the drop port
// =============================================================================

module gdc_tx_input_late_queue
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  parameter int ENTRIES  = 4,
  parameter int PATIENCE = 8
) (
  input  logic                         clk,
  input  logic                         rst_n,

  input  logic                         push,
  input  logic [CHANNEL_W-1:0]         push_channel,
  input  logic [TX_QUEUE_BLOCK_W:0]    push_count,

  input  logic                         post,
  input  logic                         slot,
  output logic                         valid,
  output logic [CHANNEL_W-1:0]         head_channel,
  output logic [$clog2(ENTRIES+1)-1:0] held,
  output logic                         waited
);

  localparam int INDEX_W    = $clog2(ENTRIES);
  localparam int HELD_W     = $clog2(ENTRIES + 1);
  localparam int COUNT_W    = TX_QUEUE_BLOCK_W + 1;
  localparam int PATIENCE_W = $clog2(PATIENCE + 1);

  logic [CHANNEL_W-1:0]  channel   [ENTRIES];
  logic [COUNT_W-1:0]    remaining [ENTRIES];
  logic [INDEX_W-1:0]    write_index;
  logic [INDEX_W-1:0]    read_index;
  logic [PATIENCE_W-1:0] wait_count;
  logic                  last;

  assign valid        = (held != '0);
  assign head_channel = channel[read_index];
  assign last         = post && (remaining[read_index] == COUNT_W'(1));
  assign waited       = (wait_count == PATIENCE_W'(PATIENCE));

  always_ff @(posedge clk) begin
    if (push) begin
      channel[write_index]   <= push_channel;
      remaining[write_index] <= push_count;
    end
    if (post && !last) begin
      remaining[read_index] <= remaining[read_index] - 1'b1;
    end
  end

  // One drop leaves per post, the entry when its last one has. The wait
  // starts again at a granted clock, whose update gives the next post.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      held        <= '0;
      wait_count  <= '0;
    end else begin
      if (push) begin
        write_index <= write_index + 1'b1;
      end
      if (last) begin
        read_index <= read_index + 1'b1;
      end
      held <= held + HELD_W'(push) - HELD_W'(last);
      if (post || slot || !valid) begin
        wait_count <= '0;
      end else if (!waited) begin
        wait_count <= wait_count + 1'b1;
      end
    end
  end

endmodule
