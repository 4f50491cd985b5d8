// =============================================================================
// gdc_tx_input_poster.sv : posts each job's requests in sequence order
// =============================================================================

module gdc_tx_input_poster
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  parameter int TASKS = 4
) (
  input  logic                             clk,
  input  logic                             rst_n,

  input  logic                             task_valid,
  input  logic [CHANNEL_W-1:0]             task_channel,
  input  logic [TX_GENERATION_W-1:0]       task_generation,
  input  logic [TX_SEQUENCE_W-1:0]         task_first,
  input  logic [TX_QUEUE_BLOCK_W:0]        task_count,
  output logic [$clog2(TASKS+1)-1:0]       tasks_held,

  output logic                             request_valid,
  output tx_request_t                      request
);

  localparam int TASK_W  = $clog2(TASKS);
  localparam int COUNT_W = TX_QUEUE_BLOCK_W + 1;
  localparam int HELD_W  = $clog2(TASKS + 1);

  // ===========================================================================
  // Task queue
  // ===========================================================================

  logic [CHANNEL_W-1:0]       channel    [TASKS];
  logic [TX_GENERATION_W-1:0] generation [TASKS];
  logic [TX_SEQUENCE_W-1:0]   first      [TASKS];
  logic [COUNT_W-1:0]         count      [TASKS];
  logic [TASK_W-1:0]          write_index;
  logic [TASK_W-1:0]          read_index;
  logic [COUNT_W-1:0]         posted;
  logic                       last;
  logic                       accept;

  assign accept        = task_valid && (task_count != '0);
  assign request_valid = (tasks_held != '0);
  assign last          = request_valid && (posted + COUNT_W'(1) == count[read_index]);

  always_ff @(posedge clk) begin
    if (accept) begin
      channel[write_index]    <= task_channel;
      generation[write_index] <= task_generation;
      first[write_index]      <= task_first;
      count[write_index]      <= task_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      tasks_held  <= '0;
      posted      <= '0;
    end else begin
      if (accept) begin
        write_index <= write_index + 1'b1;
      end
      if (last) begin
        read_index <= read_index + 1'b1;
        posted     <= '0;
      end else if (request_valid) begin
        posted <= posted + COUNT_W'(1);
      end
      tasks_held <= tasks_held + HELD_W'(accept) - HELD_W'(last);
    end
  end

  // ===========================================================================
  // Request word
  // ===========================================================================

  always_comb begin
    request                 = '0;
    request.channel         = CHANNEL_FIELD_W'(channel[read_index]);
    request.generation      = generation[read_index];
    request.sequence_number = first[read_index] + TX_SEQUENCE_W'(posted);
  end

endmodule
