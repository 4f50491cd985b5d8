// =============================================================================
// gdc_scheduler_plans.sv : two plan buffers of entries, lists and indexes
// =============================================================================

module gdc_scheduler_plans
  import gdc_pkg::*;
#(
  parameter type ENTRY_T = chan_entry_t
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // Builder writes into the free buffer
  input  logic                  build_buffer,
  input  logic                  entry_write,
  input  logic [CHANNEL_W-1:0]  entry_channel,
  input  ENTRY_T                entry_data,
  input  logic                  list_write,
  input  logic [CHANNEL_W-1:0]  list_position,
  input  logic [CHANNEL_W-1:0]  list_channel,
  input  logic                  index_write,
  input  logic [SUBBAND_W-1:0]  index_subband,
  input  logic [CHANNEL_W-1:0]  index_start,
  input  logic [JOB_LIST_W-1:0] index_count,

  // Builder reads of the active buffer, below the job walk
  input  logic                  active_buffer,
  input  logic                  compare_read,
  input  logic [CHANNEL_W-1:0]  compare_channel,
  output logic                  compare_grant,
  output ENTRY_T                compare_entry,

  // Job walk reads
  input  logic                  walk_index_read,
  input  logic                  walk_index_buffer,
  input  logic [SUBBAND_W-1:0]  walk_index_subband,
  output logic [CHANNEL_W-1:0]  walk_range_start,
  output logic [JOB_LIST_W-1:0] walk_range_count,
  input  logic                  walk_list_read,
  input  logic                  walk_list_buffer,
  input  logic [CHANNEL_W-1:0]  walk_list_position,
  output logic [CHANNEL_W-1:0]  walk_list_channel,
  input  logic                  walk_entry_read,
  input  logic                  walk_entry_buffer,
  input  logic [CHANNEL_W-1:0]  walk_entry_channel,
  output ENTRY_T                walk_entry
);

  localparam int INDEX_W = CHANNEL_W + JOB_LIST_W;
  localparam int ENTRY_W = $bits(ENTRY_T);

  assign compare_grant = compare_read && !(walk_entry_read && (walk_entry_buffer == active_buffer));

  // ===========================================================================
  // Buffer-select delay lines
  // ===========================================================================

  logic [RAM_READ_LATENCY-1:0] index_select;
  logic [RAM_READ_LATENCY-1:0] list_select;
  logic [RAM_READ_LATENCY-1:0] entry_select;
  logic [RAM_READ_LATENCY-1:0] compare_select;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_select   <= '0;
      list_select    <= '0;
      entry_select   <= '0;
      compare_select <= '0;
    end else begin
      index_select   <= {index_select[RAM_READ_LATENCY-2:0], walk_index_buffer};
      list_select    <= {list_select[RAM_READ_LATENCY-2:0], walk_list_buffer};
      entry_select   <= {entry_select[RAM_READ_LATENCY-2:0], walk_entry_buffer};
      compare_select <= {compare_select[RAM_READ_LATENCY-2:0], active_buffer};
    end
  end

  // ===========================================================================
  // Memories
  // ===========================================================================

  logic [INDEX_W-1:0]   index_out [2];
  logic [CHANNEL_W-1:0] list_out  [2];
  ENTRY_T               entry_out [2];

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    logic                 index_read_here;
    logic                 index_write_here;
    logic                 list_read_here;
    logic                 list_write_here;
    logic                 entry_read_here;
    logic                 compare_here;
    logic                 entry_write_here;
    logic [CHANNEL_W-1:0] entry_address;

    assign index_read_here  = walk_index_read && (walk_index_buffer == 1'(buffer));
    assign index_write_here = index_write && (build_buffer == 1'(buffer));
    assign list_read_here   = walk_list_read && (walk_list_buffer == 1'(buffer));
    assign list_write_here  = list_write && (build_buffer == 1'(buffer));
    assign entry_read_here  = walk_entry_read && (walk_entry_buffer == 1'(buffer));
    assign compare_here     = compare_grant && (active_buffer == 1'(buffer));
    assign entry_write_here = entry_write && (build_buffer == 1'(buffer));

    // The walk never reads the buffer under construction
    assign entry_address = entry_read_here  ? walk_entry_channel :
                           entry_write_here ? entry_channel : compare_channel;

    gdc_ram_sp #(
      .DEPTH (SUBBANDS),
      .WIDTH (INDEX_W),
      .MACRO ("256x32")
    ) u_index (
      .clk        (clk),
      .enable     (index_read_here || index_write_here),
      .write      (index_write_here),
      .address    (index_write_here ? index_subband : walk_index_subband),
      .write_data ({index_start, index_count}),
      .read_data  (index_out[buffer])
    );

    gdc_ram_sp #(
      .DEPTH (CHANNELS),
      .WIDTH (CHANNEL_W),
      .MACRO ("2048x39")
    ) u_list (
      .clk        (clk),
      .enable     (list_read_here || list_write_here),
      .write      (list_write_here),
      .address    (list_write_here ? list_position : walk_list_position),
      .write_data (list_channel),
      .read_data  (list_out[buffer])
    );

    gdc_ram_sp #(
      .DEPTH (CHANNELS),
      .WIDTH (ENTRY_W),
      .MACRO ("2048x39")
    ) u_entry (
      .clk        (clk),
      .enable     (entry_read_here || entry_write_here || compare_here),
      .write      (!entry_read_here && entry_write_here),
      .address    (entry_address),
      .write_data (entry_data),
      .read_data  (entry_out[buffer])
    );
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================

  always_ff @(posedge clk) begin
    {walk_range_start, walk_range_count} <= index_out[index_select[RAM_READ_LATENCY-1]];
    walk_list_channel <= list_out[list_select[RAM_READ_LATENCY-1]];
    walk_entry        <= entry_out[entry_select[RAM_READ_LATENCY-1]];
    compare_entry     <= entry_out[compare_select[RAM_READ_LATENCY-1]];
  end

endmodule
