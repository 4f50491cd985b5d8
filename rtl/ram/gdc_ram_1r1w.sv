// =============================================================================
// gdc_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module gdc_ram_1r1w #(
  parameter int    DEPTH = 64,
  parameter int    WIDTH = 64,
  parameter string MACRO = "64x64"
) (
  input  logic                     clk,
  input  logic                     write_enable,
  input  logic [$clog2(DEPTH)-1:0] write_address,
  input  logic [WIDTH-1:0]         write_data,
  input  logic                     read_enable,
  input  logic [$clog2(DEPTH)-1:0] read_address,
  output logic [WIDTH-1:0]         read_data
);

  import gdc_pkg::*;

  localparam bit KNOWN_MACRO = (MACRO == "128x64") || (MACRO == "32x46") || (MACRO == "64x64");

  if (!KNOWN_MACRO) begin : g_unknown_macro
    $error("gdc_ram_1r1w: unknown MACRO \"%s\"", MACRO);
  end

  // A read of the address written in the same cycle returns the old word
`ifdef GDC_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH) > RAM_FLOP_MAX_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] memory [DEPTH];
    logic [WIDTH-1:0] read_stage [RAM_READ_LATENCY];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
      if (read_enable) begin
        read_stage[0] <= memory[read_address];
      end
      for (int stage = 1; stage < RAM_READ_LATENCY; stage++) begin
        read_stage[stage] <= read_stage[stage-1];
      end
    end

    assign read_data = read_stage[RAM_READ_LATENCY-1];

  end else begin : g_macro
    localparam int MACRO_DEPTH = (MACRO == "128x64") ? 128 :
                                 (MACRO == "32x46")  ? 32 : 64;
    localparam int MACRO_WIDTH = (MACRO == "32x46") ? 46 : 64;
    localparam int ADDR_W      = $clog2(DEPTH);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS        = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS     = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W       = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W    = COLUMNS * MACRO_WIDTH;

    logic [ROW_W-1:0]    write_row;
    logic [ROW_W-1:0]    read_row;
    logic [PADDED_W-1:0] padded_write;
    logic [PADDED_W-1:0] tile_out [ROWS];
    logic [PADDED_W-1:0] tile_stage [ROWS];
    logic [ROW_W-1:0]    row_stage [2];
    logic [WIDTH-1:0]    read_stage;
    logic [PADDED_W-1:0] row_data;

    if (ROWS > 1) begin : g_rows
      assign write_row = write_address[ADDR_W-1 -: ROW_W];
      assign read_row  = read_address[ADDR_W-1 -: ROW_W];
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    assign padded_write = PADDED_W'(write_data);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_read;

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO == "128x64") begin : g_128x64
          fakeregfile_128x64 u_macro (
            .wclk      (clk),
            .wen_in    (write_enable && (write_row == ROW_W'(r))),
            .waddr_in  (MACRO_ADDR_W'(write_address)),
            .wdata_in  (padded_write[c*MACRO_WIDTH +: MACRO_WIDTH]),
            .wmask_in  ({MACRO_WIDTH{1'b1}}),
            .rclk      (clk),
            .ren_in    (read_enable && (read_row == ROW_W'(r))),
            .raddr_in  (MACRO_ADDR_W'(read_address)),
            .rdata_out (tile_out[r][c*MACRO_WIDTH +: MACRO_WIDTH])
          );
        end else if (MACRO == "32x46") begin : g_32x46
          fakeregfile_32x46 u_macro (
            .wclk      (clk),
            .wen_in    (write_enable && (write_row == ROW_W'(r))),
            .waddr_in  (MACRO_ADDR_W'(write_address)),
            .wdata_in  (padded_write[c*MACRO_WIDTH +: MACRO_WIDTH]),
            .wmask_in  ({MACRO_WIDTH{1'b1}}),
            .rclk      (clk),
            .ren_in    (read_enable && (read_row == ROW_W'(r))),
            .raddr_in  (MACRO_ADDR_W'(read_address)),
            .rdata_out (tile_out[r][c*MACRO_WIDTH +: MACRO_WIDTH])
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
            .wclk      (clk),
            .wen_in    (write_enable && (write_row == ROW_W'(r))),
            .waddr_in  (MACRO_ADDR_W'(write_address)),
            .wdata_in  (padded_write[c*MACRO_WIDTH +: MACRO_WIDTH]),
            .wmask_in  ({MACRO_WIDTH{1'b1}}),
            .rclk      (clk),
            .ren_in    (read_enable && (read_row == ROW_W'(r))),
            .raddr_in  (MACRO_ADDR_W'(read_address)),
            .rdata_out (tile_out[r][c*MACRO_WIDTH +: MACRO_WIDTH])
          );
        end
      end

      // Loaded only after a read of this row
      always_ff @(posedge clk) begin
        row_read <= read_enable && (read_row == ROW_W'(r));
        if (row_read) begin
          tile_stage[r] <= tile_out[r];
        end
      end
    end

    // Row select follows the read through the macro and tile stages. The
    // select compares against each row that exists, so a row number past
    // ROWS reads zero rather than an element outside the array.
    always_comb begin
      row_data = '0;
      for (int r = 0; r < ROWS; r++) begin
        if (row_stage[1] == ROW_W'(r)) begin
          row_data = tile_stage[r];
        end
      end
    end

    always_ff @(posedge clk) begin
      row_stage[0] <= read_row;
      row_stage[1] <= row_stage[0];
      read_stage   <= row_data[WIDTH-1:0];
    end

    assign read_data = read_stage;
  end

endmodule
