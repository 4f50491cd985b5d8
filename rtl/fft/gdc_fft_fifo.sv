// =============================================================================
// gdc_fft_fifo.sv : first-word-fall-through FIFO in flops
// =============================================================================

module gdc_fft_fifo #(
  parameter int DEPTH = 4,
  parameter int WIDTH = 32
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             push,
  input  logic [WIDTH-1:0] push_data,
  input  logic             pop,
  output logic             head_valid,
  output logic [WIDTH-1:0] head_data
);

  localparam int ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W   = $clog2(DEPTH + 1);

  logic [WIDTH-1:0]     memory_head;
  logic [ADDRESS_W-1:0] write_pointer;
  logic [ADDRESS_W-1:0] read_pointer;
  logic [COUNT_W-1:0]   count;
  logic                 refill;
  logic                 from_memory;
  logic                 bypass;
  logic                 store;

  // ===========================================================================
  // Head register refill
  // ===========================================================================

  assign refill      = !head_valid || pop;
  assign from_memory = refill && (count != '0);
  assign bypass      = refill && (count == '0) && push;
  assign store       = push && !bypass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid    <= 1'b0;
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
    end else begin
      if (refill) begin
        head_valid <= from_memory || bypass;
      end
      if (store) begin
        write_pointer <= (write_pointer == ADDRESS_W'(DEPTH - 1)) ? '0 : write_pointer + 1'b1;
      end
      if (from_memory) begin
        read_pointer <= (read_pointer == ADDRESS_W'(DEPTH - 1)) ? '0 : read_pointer + 1'b1;
      end
      count <= count + COUNT_W'(store) - COUNT_W'(from_memory);
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  // A one-entry memory is a plain register, so no pointer indexes it
  if (DEPTH > 1) begin : g_memory
    logic [WIDTH-1:0] memory [DEPTH];

    always_ff @(posedge clk) begin
      if (store) begin
        memory[write_pointer] <= push_data;
      end
    end

    assign memory_head = memory[read_pointer];
  end else begin : g_word
    logic [WIDTH-1:0] word;

    always_ff @(posedge clk) begin
      if (store) begin
        word <= push_data;
      end
    end

    assign memory_head = word;
  end

  always_ff @(posedge clk) begin
    if (from_memory) begin
      head_data <= memory_head;
    end else if (bypass) begin
      head_data <= push_data;
    end
  end

endmodule
