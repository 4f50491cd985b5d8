// =============================================================================
// gdc_stream_fifo.sv : stream FIFO in two-port RAM with read-ahead
// =============================================================================

module gdc_stream_fifo #(
  parameter int DEPTH     = 512,
  parameter int WIDTH     = 32,
  parameter int OUT_DEPTH = 8
) (
  input  logic                       clk,
  input  logic                       rst_n,

  input  logic                       in_valid,
  input  logic [WIDTH-1:0]           in_data,
  output logic [$clog2(DEPTH+1)-1:0] held,

  output logic                       out_valid,
  input  logic                       out_ready,
  output logic [WIDTH-1:0]           out_data
);

  import gdc_pkg::RAM_READ_LATENCY;

  localparam int PTR_W       = $clog2(DEPTH);
  localparam int COUNT_W     = $clog2(DEPTH + 1);
  localparam int BUF_PTR_W   = $clog2(OUT_DEPTH);
  localparam int BUF_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int FLIGHT_W    = $clog2(RAM_READ_LATENCY + 1);
  localparam int SPACE_W     = BUF_COUNT_W + 1;

  logic out_fire;
  logic valid_q;

  assign out_fire = out_valid && out_ready;

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + COUNT_W'(in_valid) - COUNT_W'(out_fire);
    end
  end

  // ===========================================================================
  // RAM
  // ===========================================================================

  logic [PTR_W-1:0]            write_pointer;
  logic [PTR_W-1:0]            read_pointer;
  logic [COUNT_W-1:0]          ram_count;
  logic                        ram_read;
  logic [RAM_READ_LATENCY-1:0] read_pipe;
  logic [FLIGHT_W-1:0]         in_flight;
  logic                        ram_return;
  logic [WIDTH-1:0]            ram_data;
  logic [BUF_COUNT_W-1:0]      buf_count;

  // Reads stop while the buffer could not take every word in flight
  assign ram_read   = (ram_count != '0)
                    && (SPACE_W'(buf_count) + SPACE_W'(in_flight) < SPACE_W'(OUT_DEPTH));
  assign ram_return = read_pipe[RAM_READ_LATENCY-1];

  // A word written in one clock is counted from the next, so a read never
  // meets the address being written
  gdc_ram_1r1w #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .MACRO ("128x64")
  ) u_ram (
    .clk           (clk),
    .write_enable  (in_valid),
    .write_address (write_pointer),
    .write_data    (in_data),
    .read_enable   (ram_read),
    .read_address  (read_pointer),
    .read_data     (ram_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      ram_count     <= '0;
      read_pipe     <= '0;
      in_flight     <= '0;
    end else begin
      if (in_valid) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (ram_read) begin
        read_pointer <= read_pointer + 1'b1;
      end
      ram_count <= ram_count + COUNT_W'(in_valid) - COUNT_W'(ram_read);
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

  assign buf_pop = (buf_count != '0) && (!valid_q || out_ready);

  always_ff @(posedge clk) begin
    if (ram_return) begin
      buffer[buf_write] <= ram_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_write <= '0;
      buf_read  <= '0;
      buf_count <= '0;
    end else begin
      if (ram_return) begin
        buf_write <= buf_write + 1'b1;
      end
      if (buf_pop) begin
        buf_read <= buf_read + 1'b1;
      end
      buf_count <= buf_count + BUF_COUNT_W'(ram_return) - BUF_COUNT_W'(buf_pop);
    end
  end

  // ===========================================================================
  // Stream register
  // ===========================================================================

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

  // Gated with reset so that no transfer is offered in a reset clock
  assign out_valid = valid_q && rst_n;

endmodule
