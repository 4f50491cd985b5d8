// =============================================================================
// gdc_tx_pfb_history.sv : banked transform history of the synthesis bank
// =============================================================================

module gdc_tx_pfb_history
  import gdc_tx_pkg::*;
#(
  parameter  int SLOTS  = 26,
  localparam int SLOT_W = $clog2(SLOTS),
  localparam int ROWS   = TX_BANK_BRANCHES / (2 * TX_BANK_LANES),
  localparam int ROW_W  = $clog2(ROWS),
  localparam int BIN_W  = $clog2(TX_BANK_BRANCHES)
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        clear,

  input  logic                        write_valid,
  input  logic                        write_last,
  input  logic [SLOT_W-1:0]           write_slot,
  input  logic [BIN_W-1:0]            write_bin,
  input  logic signed [TX_HIST_W-1:0] write_re,
  input  logic signed [TX_HIST_W-1:0] write_im,
  output logic                        written,
  output logic                        write_busy,

  input  logic                        read_enable,
  input  logic                        read_phase,
  input  logic [SLOT_W-1:0]           read_slot,
  input  logic [ROW_W-1:0]            read_row,
  output logic signed [TX_HIST_W-1:0] sample_re [TX_BANK_LANES],
  output logic signed [TX_HIST_W-1:0] sample_im [TX_BANK_LANES]
);

  import gdc_pkg::RAM_READ_LATENCY;

  localparam int BANKS   = 2 * TX_BANK_LANES;
  localparam int BANK_W  = $clog2(BANKS);
  localparam int DEPTH   = SLOTS * ROWS;
  localparam int ADDR_W  = $clog2(DEPTH);
  localparam int ENTRY_W = 2 * TX_HIST_W;

  typedef struct packed {
    logic              phase;
    logic              valid;
  } read_ctrl_t;

  logic [SLOTS-1:0]     slot_valid;
  logic [2**SLOT_W-1:0] slot_valid_padded;
  logic [ADDR_W-1:0]    read_address;
  read_ctrl_t           read_pipe [RAM_READ_LATENCY];
  logic [ENTRY_W-1:0]   bank_data [BANKS];
  logic [BANKS-1:0]     hold_valid;
  logic [BANKS-1:0]     hold_load;
  logic [BANKS-1:0]     hold_write;
  logic [BANKS-1:0]     lane_read;
  logic [ADDR_W-1:0]    hold_address [BANKS];
  logic [ENTRY_W-1:0]   hold_data [BANKS];
  logic                 last_pipe [2];
  logic [SLOT_W-1:0]    last_slot [2];

  assign read_address = {read_slot, read_row};

  // ===========================================================================
  // Write holds and banks
  // ===========================================================================

  // Bin b goes to bank b mod 8. The lanes read banks 0 to 3 in phase 0 and
  // banks 4 to 7 in phase 1, so a held bin waits at most one clock for its
  // bank, and the next bin for the same bank comes eight clocks later.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign lane_read[bank]  = read_enable && (read_phase == (bank >= TX_BANK_LANES));
    assign hold_load[bank]  = write_valid && (write_bin[BANK_W-1:0] == BANK_W'(bank));
    assign hold_write[bank] = hold_valid[bank] && !lane_read[bank];

    always_ff @(posedge clk) begin
      if (hold_load[bank]) begin
        hold_address[bank] <= {write_slot, write_bin[BIN_W-1:BANK_W]};
        hold_data[bank]    <= {write_im, write_re};
      end
    end

    gdc_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (ENTRY_W),
      .MACRO ("128x64")
    ) u_ram (
      .clk        (clk),
      .enable     (lane_read[bank] || hold_write[bank]),
      .write      (hold_write[bank]),
      .address    (hold_write[bank] ? hold_address[bank] : read_address),
      .write_data (hold_data[bank]),
      .read_data  (bank_data[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= '0;
    end else begin
      hold_valid <= (hold_valid & ~hold_write) | hold_load;
    end
  end

  // ===========================================================================
  // Valid bits
  // ===========================================================================

  // A slot turns valid two clocks after its last bin is held, by which time
  // every hold of the transform has reached its bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_pipe <= '{default: 1'b0};
    end else begin
      last_pipe[0] <= write_valid && write_last;
      last_pipe[1] <= last_pipe[0];
    end
  end

  always_ff @(posedge clk) begin
    last_slot[0] <= write_slot;
    last_slot[1] <= last_slot[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      slot_valid <= '0;
      written    <= 1'b0;
    end else begin
      written <= last_pipe[1];
      if (last_pipe[1]) begin
        slot_valid[last_slot[1]] <= 1'b1;
      end
    end
  end

  assign write_busy = last_pipe[0] || last_pipe[1] || (hold_valid != '0);

  // ===========================================================================
  // Read
  // ===========================================================================

  // Slot numbers past the last slot read as not valid
  assign slot_valid_padded = (2**SLOT_W)'(slot_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pipe <= '{default: '0};
    end else begin
      read_pipe[0].phase <= read_phase;
      read_pipe[0].valid <= read_enable && slot_valid_padded[read_slot];
      for (int stage = 1; stage < RAM_READ_LATENCY; stage++) begin
        read_pipe[stage] <= read_pipe[stage-1];
      end
    end
  end

  // An entry that is not valid reads as zero
  for (genvar lane = 0; lane < TX_BANK_LANES; lane++) begin : g_lane
    logic [ENTRY_W-1:0] entry;

    assign entry = read_pipe[RAM_READ_LATENCY-1].phase ? bank_data[TX_BANK_LANES + lane]
                                                       : bank_data[lane];
    assign sample_re[lane] = read_pipe[RAM_READ_LATENCY-1].valid ? entry[TX_HIST_W-1:0] : '0;
    assign sample_im[lane] = read_pipe[RAM_READ_LATENCY-1].valid ? entry[ENTRY_W-1:TX_HIST_W] : '0;
  end

endmodule
