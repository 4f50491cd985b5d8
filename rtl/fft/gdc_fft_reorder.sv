// =============================================================================
// gdc_fft_reorder.sv : ping-pong reorder to natural bin order
// =============================================================================

module gdc_fft_reorder #(
  parameter int    POINTS = 256,
  parameter int    W      = 19,
  parameter string MACRO  = "256x32"
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             in_valid,
  input  logic        [$clog2(POINTS)-1:0] in_position,
  input  logic signed [W-1:0]              in_re,
  input  logic signed [W-1:0]              in_im,
  output logic                             out_valid,
  output logic        [$clog2(POINTS)-1:0] out_index,
  output logic                             out_first,
  output logic                             out_last,
  output logic signed [W-1:0]              out_re,
  output logic signed [W-1:0]              out_im
);

  import gdc_pkg::*;

  localparam int LEVELS = $clog2(POINTS);

  logic [LEVELS-1:0]           write_address;
  logic                        write_last;
  logic                        write_bank;
  logic                        read_active;
  logic                        read_bank;
  logic [LEVELS-1:0]           read_count;
  logic [1:0]                  bank_write;
  logic [1:0]                  bank_read;
  logic [2*W-1:0]              bank_data [2];
  logic [RAM_READ_LATENCY-1:0] issued;
  logic [RAM_READ_LATENCY-1:0] issued_bank;
  logic [LEVELS-1:0]           issued_index [RAM_READ_LATENCY];

  // ===========================================================================
  // Bank control
  // ===========================================================================

  // A transform is written in position order at its bin address, and read out
  // in bin order from the clock after its last write. The next transform goes
  // to the other bank, so each bank only ever reads or writes in one clock.
  always_comb begin
    for (int bit_index = 0; bit_index < LEVELS; bit_index++) begin
      write_address[bit_index] = in_position[LEVELS-1-bit_index];
    end
  end

  assign write_last = in_valid && (in_position == LEVELS'(POINTS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_bank  <= 1'b0;
      read_active <= 1'b0;
      read_bank   <= 1'b0;
      read_count  <= '0;
    end else begin
      if (write_last) begin
        write_bank  <= !write_bank;
        read_active <= 1'b1;
        read_bank   <= write_bank;
        read_count  <= '0;
      end else if (read_active) begin
        read_count <= read_count + 1'b1;
        if (read_count == LEVELS'(POINTS - 1)) begin
          read_active <= 1'b0;
        end
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_write[bank] = in_valid && (write_bank == 1'(bank));
    assign bank_read[bank]  = read_active && (read_bank == 1'(bank));

    gdc_ram_sp #(
      .DEPTH (POINTS),
      .WIDTH (2 * W),
      .MACRO (MACRO)
    ) u_ram (
      .clk        (clk),
      .enable     (bank_write[bank] || bank_read[bank]),
      .write      (bank_write[bank]),
      .address    (bank_write[bank] ? write_address : read_count),
      .write_data ({in_re, in_im}),
      .read_data  (bank_data[bank])
    );
  end

  // ===========================================================================
  // Read pipeline and output
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued    <= '0;
      out_valid <= 1'b0;
    end else begin
      issued    <= {issued[RAM_READ_LATENCY-2:0], read_active};
      out_valid <= issued[RAM_READ_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    issued_bank     <= {issued_bank[RAM_READ_LATENCY-2:0], read_bank};
    issued_index[0] <= read_count;
    for (int stage = 1; stage < RAM_READ_LATENCY; stage++) begin
      issued_index[stage] <= issued_index[stage-1];
    end
    if (issued[RAM_READ_LATENCY-1]) begin
      {out_re, out_im} <= bank_data[issued_bank[RAM_READ_LATENCY-1]];
      out_index        <= issued_index[RAM_READ_LATENCY-1];
      out_first        <= issued_index[RAM_READ_LATENCY-1] == '0;
      out_last         <= issued_index[RAM_READ_LATENCY-1] == LEVELS'(POINTS - 1);
    end
  end

endmodule
