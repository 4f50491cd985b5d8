// =============================================================================
// gdc_record_fifo.sv : record FIFO in paired single-port RAM
// =============================================================================

module gdc_record_fifo #(
  parameter int DEPTH     = 4096,
  parameter int WIDTH     = 64,
  parameter int OUT_DEPTH = 16
) (
  input  logic             clk,
  input  logic             rst_n,

  input  logic             in_valid,
  input  logic [WIDTH-1:0] in_data,
  output logic             in_drop,

  output logic             out_valid,
  input  logic             out_ready,
  output logic [WIDTH-1:0] out_data
);

  import gdc_pkg::*;

  localparam int PAIRS       = DEPTH / 2;
  localparam int PAIR_W      = $clog2(PAIRS);
  localparam int HELD_W      = $clog2(DEPTH + 1);
  localparam int BUF_PTR_W   = $clog2(OUT_DEPTH);
  localparam int BUF_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int FLIGHT_W    = $clog2(RAM_READ_LATENCY + 1);
  localparam int SPACE_W     = BUF_COUNT_W + FLIGHT_W + 1;

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  logic [HELD_W-1:0] held;
  logic [HELD_W-1:0] held_next;
  logic              full;
  logic              accept;
  logic              out_fire;

  assign accept    = in_valid && !full;
  assign in_drop   = in_valid && full;
  assign out_fire  = out_valid && out_ready;
  assign held_next = held + HELD_W'(accept) - HELD_W'(out_fire);

  // Full is registered because the drop decision returns to the engine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      full <= 1'b0;
    end else begin
      held <= held_next;
      full <= (held_next == HELD_W'(DEPTH));
    end
  end

  // ===========================================================================
  // Path selection
  // ===========================================================================

  // Records bypass the RAM while nothing older is on the RAM path, and a lone
  // half pair moves to the output buffer once it is the oldest record, since
  // it would otherwise wait for a partner that may never come.

  logic                   low_valid;
  logic [WIDTH-1:0]       low_data;
  logic                   pair_valid;
  logic [2*WIDTH-1:0]     pair_data;
  logic [PAIR_W:0]        ram_pairs;
  logic [FLIGHT_W-1:0]    in_flight;
  logic [BUF_COUNT_W-1:0] buf_count;

  logic ram_path_empty;
  logic buf_has_room;
  logic direct;
  logic flush;
  logic to_ram;

  assign ram_path_empty = !low_valid && !pair_valid && (ram_pairs == '0) && (in_flight == '0);
  assign buf_has_room   = (buf_count < BUF_COUNT_W'(OUT_DEPTH));
  assign direct         = accept && ram_path_empty && buf_has_room;
  assign to_ram         = accept && !direct;
  assign flush          = !accept && low_valid && !pair_valid && (ram_pairs == '0)
                        && (in_flight == '0) && buf_has_room;

  // ===========================================================================
  // Pair assembly
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_valid  <= 1'b0;
      pair_valid <= 1'b0;
    end else begin
      pair_valid <= to_ram && low_valid;
      if (to_ram) begin
        low_valid <= !low_valid;
      end else if (flush) begin
        low_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (to_ram && !low_valid) begin
      low_data <= in_data;
    end
    if (to_ram && low_valid) begin
      pair_data <= {in_data, low_data};
    end
  end

  // ===========================================================================
  // RAM port
  // ===========================================================================

  // A formed pair is written in the next clock. Pairs form at most every
  // other clock, so reads get every clock that the writes leave free.

  logic [PAIR_W-1:0]         write_pointer;
  logic [PAIR_W-1:0]         read_pointer;
  logic                      ram_read;
  logic [RAM_READ_LATENCY-1:0] read_pipe;
  logic [2*WIDTH-1:0]        ram_read_data;
  logic                      ram_return;

  assign ram_read = !pair_valid && (ram_pairs != '0)
                  && (SPACE_W'(buf_count) + SPACE_W'({in_flight, 1'b0}) + SPACE_W'(2)
                      <= SPACE_W'(OUT_DEPTH));
  assign ram_return = read_pipe[RAM_READ_LATENCY-1];

  gdc_ram_sp #(
    .DEPTH (PAIRS),
    .WIDTH (2 * WIDTH),
    .MACRO ("2048x39")
  ) u_ram (
    .clk        (clk),
    .enable     (pair_valid || ram_read),
    .write      (pair_valid),
    .address    (pair_valid ? write_pointer : read_pointer),
    .write_data (pair_data),
    .read_data  (ram_read_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      ram_pairs     <= '0;
      read_pipe     <= '0;
      in_flight     <= '0;
    end else begin
      if (pair_valid) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (ram_read) begin
        read_pointer <= read_pointer + 1'b1;
      end
      ram_pairs <= ram_pairs + (PAIR_W + 1)'(pair_valid) - (PAIR_W + 1)'(ram_read);
      read_pipe <= {read_pipe[RAM_READ_LATENCY-2:0], ram_read};
      in_flight <= in_flight + FLIGHT_W'(ram_read) - FLIGHT_W'(ram_return);
    end
  end

  // ===========================================================================
  // Output buffer
  // ===========================================================================

  logic [WIDTH-1:0]     buffer [OUT_DEPTH];
  logic [BUF_PTR_W-1:0] buf_write;
  logic [BUF_PTR_W-1:0] buf_read;
  logic                 buf_pop;
  logic [1:0]           buf_push;

  assign buf_push = ram_return ? 2'd2 : 2'((direct || flush) ? 1 : 0);
  assign buf_pop  = (buf_count != '0) && (!out_valid || out_ready);

  always_ff @(posedge clk) begin
    if (ram_return) begin
      buffer[buf_write]                     <= ram_read_data[WIDTH-1:0];
      buffer[buf_write + BUF_PTR_W'(1)]     <= ram_read_data[2*WIDTH-1:WIDTH];
    end else if (direct) begin
      buffer[buf_write] <= in_data;
    end else if (flush) begin
      buffer[buf_write] <= low_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_write <= '0;
      buf_read  <= '0;
      buf_count <= '0;
    end else begin
      buf_write <= buf_write + BUF_PTR_W'(buf_push);
      if (buf_pop) begin
        buf_read <= buf_read + 1'b1;
      end
      buf_count <= buf_count + BUF_COUNT_W'(buf_push) - BUF_COUNT_W'(buf_pop);
    end
  end

  // ===========================================================================
  // Stream register
  // ===========================================================================

  logic valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (buf_pop) begin
      valid_q <= 1'b1;
    end else if (out_ready) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (buf_pop) begin
      out_data <= buffer[buf_read];
    end
  end

  // Gate with reset so that no transfer is offered before the first edge
  assign out_valid = valid_q && rst_n;

endmodule
