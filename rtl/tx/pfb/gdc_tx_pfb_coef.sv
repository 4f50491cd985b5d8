// =============================================================================
// gdc_tx_pfb_coef.sv : synthesis prototype banks and their access port
// =============================================================================

module gdc_tx_pfb_coef
  import gdc_tx_pkg::*;
#(
  localparam int ROWS  = TX_BANK_TAPS / TX_BANK_LANES,
  localparam int ROW_W = $clog2(ROWS)
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic                            run,
  input  logic                            stopped,
  input  logic                            read_enable,
  input  logic [ROW_W-1:0]                read_row,
  output logic signed [TX_PFB_COEF_W-1:0] coef [TX_BANK_LANES],
  gdc_access_if.completer                 access
);

  import gdc_pkg::RAM_READ_LATENCY;

  localparam int LANE_W      = $clog2(TX_BANK_LANES);
  localparam int READ_WAIT_W = $clog2(RAM_READ_LATENCY + 1);
  localparam int DATA_W      = 32;

  typedef enum logic [1:0] {
    ACCESS_IDLE,
    ACCESS_READ,
    ACCESS_GAP
  } access_state_e;

  access_state_e          state;
  logic [READ_WAIT_W-1:0] read_wait;
  logic [LANE_W-1:0]      access_lane;
  logic [LANE_W-1:0]      result_lane;
  logic                   index_valid;
  logic                   serve;
  logic                   access_write;
  logic                   access_read;
  logic                   refuse;
  logic [TX_PFB_COEF_W-1:0] bank_data [TX_BANK_LANES];

  // A request waits while the bank drains after RUN falls
  assign index_valid  = int'(access.index) < TX_BANK_TAPS;
  assign access_lane  = access.index[LANE_W-1:0];
  assign serve        = (state == ACCESS_IDLE) && access.req && !run && stopped && index_valid;
  assign access_write = serve && access.write;
  assign access_read  = serve && !access.write;
  assign refuse       = (state == ACCESS_IDLE) && access.req && (run || !index_valid);

  // ===========================================================================
  // Coefficient banks
  // ===========================================================================

  // Tap i sits in bank i mod 4 at row i / 4, so lane l reads bank l only
  for (genvar lane = 0; lane < TX_BANK_LANES; lane++) begin : g_bank
    logic             own_access;
    logic [ROW_W-1:0] address;

    assign own_access = (access_write || access_read) && (access_lane == LANE_W'(lane));
    assign address    = own_access ? access.index[LANE_W +: ROW_W] : read_row;

    gdc_ram_sp #(
      .DEPTH (ROWS),
      .WIDTH (TX_PFB_COEF_W),
      .MACRO ("256x32")
    ) u_ram (
      .clk        (clk),
      .enable     (read_enable || own_access),
      .write      (access_write),
      .address    (address),
      .write_data (access.wdata[TX_PFB_COEF_W-1:0]),
      .read_data  (bank_data[lane])
    );

    assign coef[lane] = bank_data[lane];
  end

  // ===========================================================================
  // Access sequence
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= ACCESS_IDLE;
      read_wait    <= '0;
      result_lane  <= '0;
      access.done  <= 1'b0;
      access.error <= 1'b0;
      access.rdata <= '0;
    end else begin
      access.done <= 1'b0;
      case (state)
        ACCESS_IDLE: begin
          if (refuse) begin
            state        <= ACCESS_GAP;
            access.done  <= 1'b1;
            access.error <= 1'b1;
            access.rdata <= '0;
          end else if (access_write) begin
            state        <= ACCESS_GAP;
            access.done  <= 1'b1;
            access.error <= 1'b0;
            access.rdata <= '0;
          end else if (access_read) begin
            state       <= ACCESS_READ;
            read_wait   <= READ_WAIT_W'(RAM_READ_LATENCY - 1);
            result_lane <= access_lane;
          end
        end
        ACCESS_READ: begin
          read_wait <= read_wait - 1'b1;
          if (read_wait == '0) begin
            state        <= ACCESS_GAP;
            access.done  <= 1'b1;
            access.error <= 1'b0;
            access.rdata <= DATA_W'(signed'(bank_data[result_lane]));
          end
        end
        default: begin
          state <= ACCESS_IDLE;
        end
      endcase
    end
  end

endmodule
