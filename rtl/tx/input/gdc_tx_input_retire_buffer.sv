// =============================================================================
// gdc_tx_input_retire_buffer.sv : job ends waiting for a pipeline clock
// =============================================================================

module gdc_tx_input_retire_buffer
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  parameter int ENTRIES  = 4,
  parameter int PATIENCE = 256
) (
  input  logic                             clk,
  input  logic                             rst_n,

  gdc_tx_retire_if.sink                    retire,

  input  logic                             take,
  output logic [$clog2(ENTRIES+1)-1:0]     count,
  output logic                             waited,
  output logic [CHANNEL_W-1:0]             head_channel,
  output logic [TX_QUEUE_BLOCK_W:0]        head_advance,
  output logic                             head_running,
  output logic [TX_COUNT_W-1:0]            head_underrun_count,
  output logic [FRAME_NUMBER_W-1:0]        head_start_frame
);

  localparam int INDEX_W    = $clog2(ENTRIES);
  localparam int COUNT_W    = $clog2(ENTRIES + 1);
  localparam int PATIENCE_W = $clog2(PATIENCE + 1);

  typedef struct packed {
    logic [TX_QUEUE_BLOCK_W:0] advance;
    logic                      running;
    logic [TX_COUNT_W-1:0]     underrun_count;
    logic [FRAME_NUMBER_W-1:0] start_frame;
    logic [CHANNEL_W-1:0]      channel;
  } entry_t;

  entry_t                buffer [ENTRIES];
  entry_t                head;
  logic [INDEX_W-1:0]    write_index;
  logic [INDEX_W-1:0]    read_index;
  logic [PATIENCE_W-1:0] wait_count;

  assign head                = buffer[read_index];
  assign head_channel        = head.channel;
  assign head_advance        = head.advance;
  assign head_running        = head.running;
  assign head_underrun_count = head.underrun_count;
  assign head_start_frame    = head.start_frame;
  assign waited              = (wait_count == PATIENCE_W'(PATIENCE));

  always_ff @(posedge clk) begin
    if (retire.valid) begin
      buffer[write_index] <= '{
        advance:        retire.advance,
        running:        retire.running,
        underrun_count: retire.underrun_count,
        start_frame:    retire.start_frame,
        channel:        retire.channel
      };
    end
  end

  // The wait counts the clocks in which the oldest entry found no clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      count       <= '0;
      wait_count  <= '0;
    end else begin
      if (retire.valid) begin
        write_index <= write_index + 1'b1;
      end
      if (take) begin
        read_index <= read_index + 1'b1;
      end
      count <= count + COUNT_W'(retire.valid) - COUNT_W'(take);
      if (take || (count == '0)) begin
        wait_count <= '0;
      end else if (!waited) begin
        wait_count <= wait_count + 1'b1;
      end
    end
  end

endmodule
