// =============================================================================
// gdc_fft_twiddle.sv : twiddle multiply between stage pairs
// =============================================================================

module gdc_fft_twiddle #(
  parameter int POINTS     = 1024,
  parameter int SPAN       = 256,
  parameter int W          = 25,
  parameter bit INVERSE    = 1'b0,
  parameter bit ROUND_EVEN = 1'b0,
  parameter bit PIPELINE   = 1'b0
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic                in_valid,
  input  logic                in_first,
  input  logic signed [W-1:0] in_re,
  input  logic signed [W-1:0] in_im,
  output logic                out_valid,
  output logic                out_first,
  output logic signed [W-1:0] out_re,
  output logic signed [W-1:0] out_im
);

  import gdc_pkg::*;

  localparam int BLOCK      = 4 * SPAN;
  localparam int POSITION_W = $clog2(BLOCK);
  localparam int ADDRESS_W  = $clog2(POINTS);
  localparam int STRIDE     = POINTS / BLOCK;
  localparam int FRACTION   = TWIDDLE_W - 1;
  localparam int SPLIT      = W / 2;
  localparam int UPPER_W    = W - SPLIT;
  localparam int PART_W     = UPPER_W + TWIDDLE_W;
  localparam int PRODUCT_W  = W + TWIDDLE_W;
  localparam int HIGH_W     = PRODUCT_W - FRACTION + 1;
  localparam int LOW_W      = FRACTION + 3;
  localparam int RESULT_W   = HIGH_W + 1;
  localparam int ROUND      = ROUND_EVEN ? (1 << (FRACTION - 1)) - 1 : 1 << (FRACTION - 1);

  logic [POSITION_W-1:0]           position;
  logic                            restart;
  logic [ADDRESS_W-1:0]            exponent;
  logic [ADDRESS_W-1:0]            address;
  logic [ADDRESS_W-1:0]            step;
  logic [1:0]                      quarter;
  logic                            quarter_end;
  logic signed [TWIDDLE_W-1:0]     rom_re;
  logic signed [TWIDDLE_W-1:0]     rom_im;

  logic                            valid_1;
  logic                            first_1;

  logic signed [UPPER_W-1:0]       upper_re_1 [2];
  logic signed [UPPER_W-1:0]       upper_im_1 [2];
  logic signed [SPLIT:0]           lower_re_1 [2];
  logic signed [SPLIT:0]           lower_im_1 [2];
  logic signed [TWIDDLE_W-1:0]     w_re_2     [4];
  logic signed [TWIDDLE_W-1:0]     w_im_2     [4];

  logic                            valid_2;
  logic                            first_2;
  logic signed [PART_W-1:0]        upper_rr;
  logic signed [PART_W-1:0]        upper_ii;
  logic signed [PART_W-1:0]        upper_ri;
  logic signed [PART_W-1:0]        upper_ir;
  logic signed [PART_W-1:0]        lower_rr;
  logic signed [PART_W-1:0]        lower_ii;
  logic signed [PART_W-1:0]        lower_ri;
  logic signed [PART_W-1:0]        lower_ir;

  logic                            valid_3;
  logic                            first_3;
  logic signed [PRODUCT_W-1:0]     product_rr;
  logic signed [PRODUCT_W-1:0]     product_ii;
  logic signed [PRODUCT_W-1:0]     product_ri;
  logic signed [PRODUCT_W-1:0]     product_ir;

  logic                            valid_4;
  logic                            first_4;
  logic signed [HIGH_W-1:0]        high_re;
  logic signed [HIGH_W-1:0]        high_im;
  logic signed [LOW_W-1:0]         low_re;
  logic signed [LOW_W-1:0]         low_im;

  logic signed [2:0]               carry_re;
  logic signed [2:0]               carry_im;
  logic                            tie_re;
  logic                            tie_im;
  logic signed [RESULT_W-1:0]      sum_re;
  logic signed [RESULT_W-1:0]      sum_im;
  logic signed [W-1:0]             result_re;
  logic signed [W-1:0]             result_im;

  // ===========================================================================
  // Exponent
  // ===========================================================================

  // The exponent n * k(q) * N / 4h steps by a constant within each quarter,
  // with k = 0, 2, 1, 3, so it is accumulated instead of multiplied
  // A transform's first point restarts the count at exponent 0
  assign restart     = in_valid && in_first;
  assign quarter     = restart ? 2'd0 : position[POSITION_W-1 -: 2];
  assign quarter_end = !restart && (position[POSITION_W-3:0] == '1);
  assign address     = restart ? '0 : exponent;

  always_comb begin
    case (quarter)
      2'd0:    step = '0;
      2'd1:    step = ADDRESS_W'(2 * STRIDE);
      2'd2:    step = ADDRESS_W'(STRIDE);
      default: step = ADDRESS_W'(3 * STRIDE);
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position <= '0;
      exponent <= '0;
    end else if (restart) begin
      position <= POSITION_W'(1);
      exponent <= '0;
    end else if (in_valid) begin
      position <= position + 1'b1;
      exponent <= quarter_end ? '0 : exponent + step;
    end
  end

  gdc_fft_twiddle_rom #(
    .POINTS  (POINTS),
    .INVERSE (INVERSE)
  ) u_rom (
    .address (address),
    .w_re    (rom_re),
    .w_im    (rom_im)
  );

  // ===========================================================================
  // Pipeline
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1   <= 1'b0;
      valid_2   <= 1'b0;
      valid_3   <= 1'b0;
      valid_4   <= 1'b0;
      out_valid <= 1'b0;
      first_1   <= 1'b0;
      first_2   <= 1'b0;
      first_3   <= 1'b0;
      first_4   <= 1'b0;
      out_first <= 1'b0;
    end else begin
      valid_1   <= in_valid;
      valid_2   <= valid_1;
      valid_3   <= valid_2;
      valid_4   <= valid_3;
      out_valid <= valid_4;
      first_1   <= restart;
      first_2   <= first_1;
      first_3   <= first_2;
      first_4   <= first_3;
      out_first <= first_4;
    end
  end

  // The data are multiplied in two halves, the lower one unsigned, and the
  // partial products are added a clock later. A full product in one clock
  // was the engine's worst path after layout.
  //
  // With PIPELINE the data parts are held once for each twiddle part that
  // multiplies them (index 0 for the real one), and the twiddle parts once for
  // each partial product (upper and lower halves of the real data, then of the
  // imaginary data). The copies must stay apart in synthesis, because the
  // shared registers missed the clock on their fan-out.
  if (PIPELINE) begin : g_copies
    (* keep *) logic signed [W-1:0]         data_re_copy [2];
    (* keep *) logic signed [W-1:0]         data_im_copy [2];
    (* keep *) logic signed [TWIDDLE_W-1:0] w_re_copy    [4];
    (* keep *) logic signed [TWIDDLE_W-1:0] w_im_copy    [4];

    always_ff @(posedge clk) begin
      if (in_valid) begin
        data_re_copy <= '{default: in_re};
        data_im_copy <= '{default: in_im};
        w_re_copy    <= '{default: rom_re};
        w_im_copy    <= '{default: rom_im};
      end
    end

    for (genvar part = 0; part < 2; part++) begin : g_part
      assign upper_re_1[part] = data_re_copy[part][W-1:SPLIT];
      assign upper_im_1[part] = data_im_copy[part][W-1:SPLIT];
      assign lower_re_1[part] = $signed({1'b0, data_re_copy[part][SPLIT-1:0]});
      assign lower_im_1[part] = $signed({1'b0, data_im_copy[part][SPLIT-1:0]});
    end

    assign w_re_2 = w_re_copy;
    assign w_im_2 = w_im_copy;
  end else begin : g_shared
    logic signed [W-1:0]         data_re_1;
    logic signed [W-1:0]         data_im_1;
    logic signed [TWIDDLE_W-1:0] w_re_1;
    logic signed [TWIDDLE_W-1:0] w_im_1;

    always_ff @(posedge clk) begin
      if (in_valid) begin
        data_re_1 <= in_re;
        data_im_1 <= in_im;
        w_re_1    <= rom_re;
        w_im_1    <= rom_im;
      end
    end

    for (genvar part = 0; part < 2; part++) begin : g_part
      assign upper_re_1[part] = data_re_1[W-1:SPLIT];
      assign upper_im_1[part] = data_im_1[W-1:SPLIT];
      assign lower_re_1[part] = $signed({1'b0, data_re_1[SPLIT-1:0]});
      assign lower_im_1[part] = $signed({1'b0, data_im_1[SPLIT-1:0]});
    end

    assign w_re_2 = '{default: w_re_1};
    assign w_im_2 = '{default: w_im_1};
  end

  // Partial products
  always_ff @(posedge clk) begin
    if (valid_1) begin
      upper_rr <= upper_re_1[0] * w_re_2[0];
      upper_ii <= upper_im_1[1] * w_im_2[2];
      upper_ri <= upper_re_1[1] * w_im_2[0];
      upper_ir <= upper_im_1[0] * w_re_2[2];
      lower_rr <= lower_re_1[0] * w_re_2[1];
      lower_ii <= lower_im_1[1] * w_im_2[3];
      lower_ri <= lower_re_1[1] * w_im_2[1];
      lower_ir <= lower_im_1[0] * w_re_2[3];
    end
  end

  // Products
  always_ff @(posedge clk) begin
    if (valid_2) begin
      product_rr <= (PRODUCT_W'(upper_rr) <<< SPLIT) + PRODUCT_W'(lower_rr);
      product_ii <= (PRODUCT_W'(upper_ii) <<< SPLIT) + PRODUCT_W'(lower_ii);
      product_ri <= (PRODUCT_W'(upper_ri) <<< SPLIT) + PRODUCT_W'(lower_ri);
      product_ir <= (PRODUCT_W'(upper_ir) <<< SPLIT) + PRODUCT_W'(lower_ir);
    end
  end

  // The wide sums are split at the rounding point. The low parts carry the
  // rounding constant and give a carry of -1 to 2 into the high parts.
  //
  // With PIPELINE the real high part is formed one short, as a + ~b, and its
  // low part one unit of the rounding point over, so that its carry of 0 to 3
  // has no sign bit. The sign of the carry drove every bit of the high part's
  // adder and missed the clock on that fan-out. The imaginary carry is never
  // negative, so it is taken without its sign.
  if (PIPELINE) begin : g_carry_unsigned
    always_ff @(posedge clk) begin
      if (valid_3) begin
        high_re <= HIGH_W'(product_rr >>> FRACTION) + ~HIGH_W'(product_ii >>> FRACTION);
        high_im <= HIGH_W'(product_ri >>> FRACTION) + HIGH_W'(product_ir >>> FRACTION);
        low_re  <= LOW_W'({1'b0, product_rr[FRACTION-1:0]})
                 - LOW_W'({1'b0, product_ii[FRACTION-1:0]})
                 + LOW_W'(ROUND + (1 << FRACTION));
        low_im  <= LOW_W'({1'b0, product_ri[FRACTION-1:0]})
                 + LOW_W'({1'b0, product_ir[FRACTION-1:0]})
                 + LOW_W'(ROUND);
      end
    end

    assign carry_re = {1'b0, low_re[FRACTION+1:FRACTION]};
    assign carry_im = {1'b0, low_im[FRACTION+1:FRACTION]};

    // Sign bits of the low parts, always clear here
    logic unused_low_signs;

    assign unused_low_signs = low_re[LOW_W-1] ^ low_im[LOW_W-1];
  end else begin : g_carry_signed
    always_ff @(posedge clk) begin
      if (valid_3) begin
        high_re <= HIGH_W'(product_rr >>> FRACTION) - HIGH_W'(product_ii >>> FRACTION);
        high_im <= HIGH_W'(product_ri >>> FRACTION) + HIGH_W'(product_ir >>> FRACTION);
        low_re  <= LOW_W'({1'b0, product_rr[FRACTION-1:0]})
                 - LOW_W'({1'b0, product_ii[FRACTION-1:0]})
                 + LOW_W'(ROUND);
        low_im  <= LOW_W'({1'b0, product_ri[FRACTION-1:0]})
                 + LOW_W'({1'b0, product_ir[FRACTION-1:0]})
                 + LOW_W'(ROUND);
      end
    end

    assign carry_re = 3'(low_re >>> FRACTION);
    assign carry_im = 3'(low_im >>> FRACTION);
  end

  // Carry in and saturate

  // With ties to even the constant is one short of half, so a tie leaves the
  // low bits all ones and needs one more when the kept LSB would be odd
  if (ROUND_EVEN) begin : g_tie
    assign tie_re = &low_re[FRACTION-1:0];
    assign tie_im = &low_im[FRACTION-1:0];
  end else begin : g_no_tie
    assign tie_re = 1'b0;
    assign tie_im = 1'b0;
  end

  assign sum_re = RESULT_W'(high_re) + RESULT_W'(carry_re)
                + RESULT_W'(tie_re && (high_re[0] ^ carry_re[0]));
  assign sum_im = RESULT_W'(high_im) + RESULT_W'(carry_im)
                + RESULT_W'(tie_im && (high_im[0] ^ carry_im[0]));

  gdc_fft_saturate #(
    .IN_W  (RESULT_W),
    .SHIFT (0),
    .OUT_W (W)
  ) u_saturate_re (
    .value  (sum_re),
    .result (result_re)
  );

  gdc_fft_saturate #(
    .IN_W  (RESULT_W),
    .SHIFT (0),
    .OUT_W (W)
  ) u_saturate_im (
    .value  (sum_im),
    .result (result_im)
  );

  always_ff @(posedge clk) begin
    if (valid_4) begin
      out_re <= result_re;
      out_im <= result_im;
    end
  end

endmodule
