// =============================================================================
// gdc_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module gdc_ram_sp #(
  parameter int    DEPTH       = 1024,
  parameter int    WIDTH       = 32,
  parameter string MACRO       = "2048x39",
  parameter bit    DISTRIBUTED = 1'b0
) (
  input  logic                     clk,
  input  logic                     enable,
  input  logic                     write,
  input  logic [$clog2(DEPTH)-1:0] address,
  input  logic [WIDTH-1:0]         write_data,
  output logic [WIDTH-1:0]         read_data
);

  import gdc_pkg::*;

  localparam int ADDR_W  = $clog2(DEPTH);
  localparam int LATENCY = ram_read_latency(DISTRIBUTED);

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

  // The read pipeline is as long as the macro tiling's, distribution included
  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] memory [DEPTH];
    logic [WIDTH-1:0] read_stage [LATENCY];

    always_ff @(posedge clk) begin
      if (enable && write) begin
        memory[address] <= write_data;
      end
      if (enable && !write) begin
        read_stage[0] <= memory[address];
      end
      for (int stage = 1; stage < LATENCY; stage++) begin
        read_stage[stage] <= read_stage[stage-1];
      end
    end

    assign read_data = read_stage[LATENCY-1];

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

    // Rows are grouped so that a group holds at most RAM_GROUP_MACROS macros.
    // Without distribution one group holds every row.
    localparam int GROUP_ROWS_MAX = (COLUMNS < RAM_GROUP_MACROS) ? RAM_GROUP_MACROS / COLUMNS : 1;
    localparam int LOCAL_BITS     = DISTRIBUTED ? $clog2(GROUP_ROWS_MAX + 1) - 1 : ROW_W;
    localparam int GROUP_ROWS     = 1 << LOCAL_BITS;
    localparam int GROUPS         = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;
    localparam int LOCAL_W        = (LOCAL_BITS > 0) ? LOCAL_BITS : 1;
    localparam int GROUP_W        = (GROUPS > 1) ? $clog2(GROUPS) : 1;
    localparam int GROUP_DELAY    = DISTRIBUTED ? 4 : 2;

    if (GROUPS > RAM_GROUP_MACROS) begin : g_too_many_groups
      $error("gdc_ram_sp: %0d groups exceed the %0d inputs of the last read multiplexer",
             GROUPS, RAM_GROUP_MACROS);
    end

    logic [ROW_W-1:0]        row;
    logic [GROUP_W-1:0]      group;
    logic [LOCAL_W-1:0]      local_row;
    logic [MACRO_ADDR_W-1:0] macro_address;
    logic [PADDED_W-1:0]     padded_write;
    logic [PADDED_W-1:0]     group_out [GROUPS];
    logic [PADDED_W-1:0]     group_data;
    logic [WIDTH-1:0]        read_stage;

    if (ROWS > 1) begin : g_rows
      assign row = address[ADDR_W-1 -: ROW_W];
    end else begin : g_one_row
      assign row = '0;
    end

    if (GROUPS > 1) begin : g_groups
      assign group = GROUP_W'(row >> LOCAL_BITS);
    end else begin : g_one_group
      assign group = '0;
    end

    assign local_row     = LOCAL_W'(row & ROW_W'(GROUP_ROWS - 1));
    assign macro_address = MACRO_ADDR_W'(address);
    assign padded_write  = PADDED_W'(write_data);

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      localparam int ROWS_HERE = (ROWS - g * GROUP_ROWS < GROUP_ROWS) ? ROWS - g * GROUP_ROWS : GROUP_ROWS;

      logic                    request_enable;
      logic                    request_write;
      logic [LOCAL_W-1:0]      request_row;
      logic [MACRO_ADDR_W-1:0] request_address;
      logic [PADDED_W-1:0]     request_data;
      logic [PADDED_W-1:0]     tile_out [ROWS_HERE];
      logic [PADDED_W-1:0]     tile_stage [ROWS_HERE];
      logic [LOCAL_W-1:0]      row_stage [2];
      logic [PADDED_W-1:0]     row_data;

      // Request copies. Each copy loads only for its own group, which keeps
      // the copies from being merged into one register by synthesis.
      if (DISTRIBUTED) begin : g_request
        logic group_hit;

        assign group_hit = enable && (group == GROUP_W'(g));

        always_ff @(posedge clk) begin
          request_enable <= group_hit;
          if (group_hit) begin
            request_write   <= write;
            request_row     <= local_row;
            request_address <= macro_address;
            request_data    <= padded_write;
          end
        end
      end else begin : g_direct
        assign request_enable  = enable;
        assign request_write   = write;
        assign request_row     = local_row;
        assign request_address = macro_address;
        assign request_data    = padded_write;
      end

      // Rows of the group
      for (genvar l = 0; l < ROWS_HERE; l++) begin : g_row
        logic row_enable;
        logic row_read;

        assign row_enable = request_enable && (request_row == LOCAL_W'(l));

        for (genvar c = 0; c < COLUMNS; c++) begin : g_column
          if (MACRO == "256x256") begin : g_256x256
            fakeram7_256x256 u_macro (
              .clk     (clk),
              .ce_in   (row_enable),
              .we_in   (request_write),
              .addr_in (request_address),
              .wd_in   (request_data[c*MACRO_WIDTH +: MACRO_WIDTH]),
              .rd_out  (tile_out[l][c*MACRO_WIDTH +: MACRO_WIDTH])
            );
          end else if (MACRO == "256x32") begin : g_256x32
            fakeram7_256x32 u_macro (
              .clk     (clk),
              .ce_in   (row_enable),
              .we_in   (request_write),
              .addr_in (request_address),
              .wd_in   (request_data[c*MACRO_WIDTH +: MACRO_WIDTH]),
              .rd_out  (tile_out[l][c*MACRO_WIDTH +: MACRO_WIDTH])
            );
          end else if (MACRO == "128x64") begin : g_128x64
            fakeram7_128x64 u_macro (
              .clk     (clk),
              .ce_in   (row_enable),
              .we_in   (request_write),
              .addr_in (request_address),
              .wd_in   (request_data[c*MACRO_WIDTH +: MACRO_WIDTH]),
              .rd_out  (tile_out[l][c*MACRO_WIDTH +: MACRO_WIDTH])
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
              .clk     (clk),
              .ce_in   (row_enable),
              .we_in   (request_write),
              .addr_in (request_address),
              .wd_in   (request_data[c*MACRO_WIDTH +: MACRO_WIDTH]),
              .rd_out  (tile_out[l][c*MACRO_WIDTH +: MACRO_WIDTH])
            );
          end
        end

        // Macro output goes straight into a register, loaded only after a
        // read of this row
        always_ff @(posedge clk) begin
          row_read <= row_enable && !request_write;
          if (row_read) begin
            tile_stage[l] <= tile_out[l];
          end
        end
      end

      // Row select follows the read through the macro and tile stages. The
      // select compares against each row that exists, so a row number past
      // the last row reads zero rather than an element outside the array.
      always_comb begin
        row_data = '0;
        for (int l = 0; l < ROWS_HERE; l++) begin
          if (row_stage[1] == LOCAL_W'(l)) begin
            row_data = tile_stage[l];
          end
        end
      end

      always_ff @(posedge clk) begin
        row_stage[0] <= request_row;
        row_stage[1] <= row_stage[0];
      end

      // Group read register
      if (DISTRIBUTED) begin : g_group_stage
        always_ff @(posedge clk) begin
          group_out[g] <= row_data;
        end
      end else begin : g_group_direct
        assign group_out[g] = row_data;
      end
    end

    // Group select follows the read through the request, macro, tile and
    // group stages
    if (GROUPS > 1) begin : g_group_select
      logic [GROUP_W-1:0] group_stage [GROUP_DELAY];

      always_ff @(posedge clk) begin
        group_stage[0] <= group;
        for (int stage = 1; stage < GROUP_DELAY; stage++) begin
          group_stage[stage] <= group_stage[stage-1];
        end
      end

      always_comb begin
        group_data = '0;
        for (int g = 0; g < GROUPS; g++) begin
          if (group_stage[GROUP_DELAY-1] == GROUP_W'(g)) begin
            group_data = group_out[g];
          end
        end
      end
    end else begin : g_one_group_select
      assign group_data = group_out[0];
    end

    always_ff @(posedge clk) begin
      read_stage <= group_data[WIDTH-1:0];
    end

    assign read_data = read_stage;
  end

endmodule
