// =============================================================================
// gdc_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module gdc_ram_sp #(
  parameter int    DEPTH = 1024,
  parameter int    WIDTH = 32,
  parameter string MACRO = "2048x39"
) (
  input  logic                     clk,
  input  logic                     enable,
  input  logic                     write,
  input  logic [$clog2(DEPTH)-1:0] address,
  input  logic [WIDTH-1:0]         write_data,
  output logic [WIDTH-1:0]         read_data
);

  import gdc_pkg::*;

  localparam int ADDR_W = $clog2(DEPTH);

  localparam bit KNOWN_MACRO = (MACRO == "256x256") || (MACRO == "256x32")
                            || (MACRO == "128x64") || (MACRO == "2048x39");

  if (!KNOWN_MACRO) begin : g_unknown_macro
    $error("gdc_ram_sp: unknown MACRO \"%s\"", MACRO);
  end

`ifdef GDC_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH) > RAM_FLOP_MAX_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // ===========================================================================
  // Behavioural array and flop arrays
  // ===========================================================================

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] memory [DEPTH];
    logic [WIDTH-1:0] read_stage [RAM_READ_LATENCY];

    always_ff @(posedge clk) begin
      if (enable && write) begin
        memory[address] <= write_data;
      end
      if (enable && !write) begin
        read_stage[0] <= memory[address];
      end
      for (int stage = 1; stage < RAM_READ_LATENCY; stage++) begin
        read_stage[stage] <= read_stage[stage-1];
      end
    end

    assign read_data = read_stage[RAM_READ_LATENCY-1];

  // ===========================================================================
  // Macro tiling
  // ===========================================================================

  end else begin : g_macro
    localparam int MACRO_DEPTH = (MACRO == "256x256") ? 256 :
                                 (MACRO == "256x32")  ? 256 :
                                 (MACRO == "128x64")  ? 128 : 2048;
    localparam int MACRO_WIDTH = (MACRO == "256x256") ? 256 :
                                 (MACRO == "256x32")  ? 32 :
                                 (MACRO == "128x64")  ? 64 : 39;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS         = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS      = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W        = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W     = COLUMNS * MACRO_WIDTH;

    logic [ROW_W-1:0]        row;
    logic [MACRO_ADDR_W-1:0] macro_address;
    logic [PADDED_W-1:0]     padded_write;
    logic [PADDED_W-1:0]     tile_out [ROWS];
    logic [PADDED_W-1:0]     tile_stage [ROWS];
    logic [ROW_W-1:0]        row_stage [2];
    logic [WIDTH-1:0]        read_stage;
    logic [PADDED_W-1:0]     row_data;

    if (ROWS > 1) begin : g_rows
      assign row = address[ADDR_W-1 -: ROW_W];
    end else begin : g_one_row
      assign row = '0;
    end

    assign macro_address = MACRO_ADDR_W'(address);
    assign padded_write  = PADDED_W'(write_data);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_enable;
      logic row_read;

      assign row_enable = enable && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO == "256x256") begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk     (clk),
            .ce_in   (row_enable),
            .we_in   (write),
            .addr_in (macro_address),
            .wd_in   (padded_write[c*MACRO_WIDTH +: MACRO_WIDTH]),
            .rd_out  (tile_out[r][c*MACRO_WIDTH +: MACRO_WIDTH])
          );
        end else if (MACRO == "256x32") begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk     (clk),
            .ce_in   (row_enable),
            .we_in   (write),
            .addr_in (macro_address),
            .wd_in   (padded_write[c*MACRO_WIDTH +: MACRO_WIDTH]),
            .rd_out  (tile_out[r][c*MACRO_WIDTH +: MACRO_WIDTH])
          );
        end else if (MACRO == "128x64") begin : g_128x64
          fakeram7_128x64 u_macro (
            .clk     (clk),
            .ce_in   (row_enable),
            .we_in   (write),
            .addr_in (macro_address),
            .wd_in   (padded_write[c*MACRO_WIDTH +: MACRO_WIDTH]),
            .rd_out  (tile_out[r][c*MACRO_WIDTH +: MACRO_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk     (clk),
            .ce_in   (row_enable),
            .we_in   (write),
            .addr_in (macro_address),
            .wd_in   (padded_write[c*MACRO_WIDTH +: MACRO_WIDTH]),
            .rd_out  (tile_out[r][c*MACRO_WIDTH +: MACRO_WIDTH])
          );
        end
      end

      // Macro output goes straight into a register, loaded only after a read
      // of this row
      always_ff @(posedge clk) begin
        row_read <= row_enable && !write;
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
      row_stage[0] <= row;
      row_stage[1] <= row_stage[0];
      read_stage   <= row_data[WIDTH-1:0];
    end

    assign read_data = read_stage;
  end

endmodule
