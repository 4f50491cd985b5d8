// =============================================================================
// gdc_pfb_coef.sv : prototype coefficient banks and their access port
// =============================================================================

module gdc_pfb_coef
  import gdc_pkg::*;
#(
  parameter  int TAPS        = PFB_TAPS,
  parameter  int LANES       = PFB_LANES,
  parameter  int COEF_W      = PFB_COEF_W,
  parameter  bit SIGNED_READ = 1'b0,
  localparam int ROWS        = TAPS / LANES,
  localparam int ROW_W       = $clog2(ROWS)
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     run,
  input  logic                     stopped,
  input  logic                     read_enable,
  input  logic [ROW_W-1:0]         read_row,
  output logic signed [COEF_W-1:0] coef [LANES],
  gdc_access_if.completer          access
);

  localparam int LANE_W      = $clog2(LANES);
  localparam int READ_WAIT_W = $clog2(RAM_READ_LATENCY + 1);

  typedef enum logic [1:0] {
    ACCESS_IDLE,
    ACCESS_READ,
    ACCESS_GAP
  } access_state_e;

  access_state_e           state;
  logic [READ_WAIT_W-1:0]  read_wait;
  logic [LANE_W-1:0]       access_lane;
  logic [LANE_W-1:0]       result_lane;
  logic                    access_write;
  logic                    access_read;
  logic                    index_valid;
  logic [COEF_W-1:0]       bank_data [LANES];
  logic [access.DATA_W-1:0] read_word;

  // A request waits while the bank drains after RUN falls
  assign index_valid  = int'(access.index) < TAPS;
  assign access_lane  = access.index[LANE_W-1:0];
  assign access_write = (state == ACCESS_IDLE) && access.req && !run && stopped
                        && index_valid && access.write;
  assign access_read  = (state == ACCESS_IDLE) && access.req && !run && stopped
                        && index_valid && !access.write;

  // Coefficient banks
  // Tap i sits in bank i mod LANES at row i / LANES, so lane l reads bank l only
  for (genvar lane = 0; lane < LANES; lane++) begin : g_bank
    logic             own_access;
    logic [ROW_W-1:0] address;

    assign own_access = (access_write || access_read) && (access_lane == LANE_W'(lane));
    assign address    = own_access ? access.index[LANE_W +: ROW_W] : read_row;

    gdc_ram_sp #(
      .DEPTH (ROWS),
      .WIDTH (COEF_W),
      .MACRO ("256x32")
    ) u_ram (
      .clk        (clk),
      .enable     (read_enable || own_access),
      .write      (access_write),
      .address    (address),
      .write_data (access.wdata[COEF_W-1:0]),
      .read_data  (bank_data[lane])
    );

    assign coef[lane] = bank_data[lane];
  end

  assign read_word = SIGNED_READ ? access.DATA_W'(signed'(bank_data[result_lane]))
                                 : access.DATA_W'(bank_data[result_lane]);

  // Access sequence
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
          if (access.req && (run || !index_valid)) begin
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
            access.rdata <= read_word;
          end
        end
        default: begin
          state <= ACCESS_IDLE;
        end
      endcase
    end
  end

endmodule
