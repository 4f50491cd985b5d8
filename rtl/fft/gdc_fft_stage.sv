// =============================================================================
// gdc_fft_stage.sv : radix-2 butterfly stage with delay feedback
// =============================================================================

module gdc_fft_stage #(
  parameter int    SPAN       = 512,
  parameter int    W          = 25,
  parameter bit    SHIFT      = 1'b0,
  parameter bit    ROTATE     = 1'b0,
  parameter bit    INVERSE    = 1'b0,
  parameter bit    ROUND_EVEN = 1'b0,
  parameter bit    PIPELINE   = 1'b0,
  parameter string MACRO      = "2048x39"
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

  localparam int SPAN_BIT   = $clog2(SPAN);
  localparam int POSITION_W = SPAN_BIT + 2;
  localparam int RAW_W      = W + 1;
  localparam int SUM_W      = W + 2;
  localparam int ENTRY_W    = 2 * RAW_W;
  localparam int DRAIN_W    = $clog2(SPAN + 1);
  localparam bit USE_RAM    = (SPAN * ENTRY_W) > RAM_FLOP_MAX_BITS;

  localparam bit EVEN = ROUND_EVEN && SHIFT;

  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(SHIFT && !ROUND_EVEN);

  logic [POSITION_W-1:0]   position;
  logic                    restart;
  logic                    block_first;
  logic [DRAIN_W-1:0]      drain_count;
  logic [DRAIN_W-1:0]      held;
  logic [DRAIN_W-1:0]      drain_due;
  logic                    fifo_odd;
  logic                    butterfly;
  logic                    rotate;
  logic                    block_end;
  logic                    do_butterfly;
  logic                    do_drain;
  logic                    pop;
  logic [ENTRY_W-1:0]      push_data;
  logic                    head_valid;
  logic [ENTRY_W-1:0]      head_data;
  logic signed [RAW_W-1:0] head_re;
  logic signed [RAW_W-1:0] head_im;
  logic signed [W-1:0]     operand_re;
  logic signed [W-1:0]     operand_im;
  logic                    subtract_re;
  logic                    subtract_im;
  logic signed [RAW_W-1:0] difference_re;
  logic signed [RAW_W-1:0] difference_im;
  logic                    late_pop;
  logic                    late_first;
  logic signed [RAW_W-1:0] late_head_re;
  logic signed [RAW_W-1:0] late_head_im;
  logic signed [SUM_W-1:0] addend_re;
  logic signed [SUM_W-1:0] addend_im;
  logic                    kept_lsb_re;
  logic                    kept_lsb_im;
  logic signed [SUM_W-1:0] round_re;
  logic signed [SUM_W-1:0] round_im;
  logic signed [SUM_W-1:0] total_re;
  logic signed [SUM_W-1:0] total_im;
  logic signed [W-1:0]     result_re;
  logic signed [W-1:0]     result_im;

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  // The first SPAN points of a block wait in the FIFO, the next SPAN meet them
  // in the butterfly. Differences leave the FIFO on any clock without a sum, so
  // a stage drains by itself once its last block is in.
  assign restart      = in_valid && in_first;
  assign butterfly    = position[SPAN_BIT] && !restart;
  assign rotate       = ROTATE && position[SPAN_BIT+1];
  assign block_end    = (position & POSITION_W'(SPAN - 1)) == POSITION_W'(SPAN - 1);
  assign do_butterfly = in_valid && butterfly;
  assign do_drain     = !do_butterfly && (drain_due != '0) && head_valid;
  assign pop          = do_butterfly || do_drain;

  // A transform's first point restarts the block count, and every entry still
  // in the FIFO drains ahead of it. Outside a framing error that is just the
  // drain count, and after one the stale entries leave the same way, so a
  // stray point spoils only its own transform.
  assign held      = drain_count - DRAIN_W'(fifo_odd)
                   + (position[SPAN_BIT] ? DRAIN_W'(SPAN) : DRAIN_W'(position & POSITION_W'(SPAN - 1)));
  assign drain_due = restart ? held : drain_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position    <= '0;
      drain_count <= '0;
    end else begin
      if (restart) begin
        position <= POSITION_W'(1);
      end else if (in_valid) begin
        position <= position + 1'b1;
      end
      if (do_butterfly && block_end) begin
        drain_count <= DRAIN_W'(SPAN);
      end else begin
        drain_count <= drain_due - DRAIN_W'(do_drain);
      end
    end
  end

  // The first sum of a transform's first block is its first output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_first <= 1'b0;
    end else if (restart) begin
      block_first <= 1'b1;
    end else if (do_butterfly) begin
      block_first <= 1'b0;
    end
  end

  // ===========================================================================
  // Butterfly
  // ===========================================================================

  assign head_re = $signed(head_data[ENTRY_W-1:RAW_W]);
  assign head_im = $signed(head_data[RAW_W-1:0]);

  // Multiplying by -j (forward) or +j (inverse) only swaps the parts and flips
  // which of them is subtracted, so it costs no adder
  assign subtract_re = rotate && INVERSE;
  assign subtract_im = rotate && !INVERSE;

  // With PIPELINE a rotating stage holds its rotation flag eight times, for
  // each quarter of each part, in kept registers that follow the top bit of
  // the position. The flag alone, and later one copy for each half of a part,
  // drove the swap and the sign of the operand bits and missed the clock on
  // that fan-out in synthesis.
  if (PIPELINE && ROTATE) begin : g_rotate_copies
    localparam int QUARTER = (RAW_W + 3) / 4;

    (* keep *) logic rotate_copy [8];

    logic [RAW_W-1:0] flip_re;
    logic [RAW_W-1:0] flip_im;

    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        rotate_copy <= '{default: 1'b0};
      end else if (in_valid) begin
        rotate_copy <= '{default: position[SPAN_BIT+1] ^ (&position[SPAN_BIT:0])};
      end
    end

    // Copies 0 to 3 serve the quarters of the real part, 4 to 7 those of the
    // imaginary part. The difference is formed as head + ~operand + 1 unless
    // the part adds.
    always_comb begin
      for (int bit_index = 0; bit_index < RAW_W; bit_index++) begin
        logic swap_re;
        logic swap_im;

        swap_re = rotate_copy[bit_index / QUARTER];
        swap_im = rotate_copy[4 + bit_index / QUARTER];
        if (bit_index < W) begin
          operand_re[bit_index] = swap_re ? in_im[bit_index] : in_re[bit_index];
          operand_im[bit_index] = swap_im ? in_re[bit_index] : in_im[bit_index];
        end
        flip_re[bit_index] = !(INVERSE && swap_re);
        flip_im[bit_index] = !(!INVERSE && swap_im);
      end
    end

    assign difference_re = head_re + $signed(RAW_W'(operand_re) ^ flip_re) + RAW_W'(flip_re[0]);
    assign difference_im = head_im + $signed(RAW_W'(operand_im) ^ flip_im) + RAW_W'(flip_im[0]);
  end else begin : g_rotate_direct
    assign operand_re = rotate ? in_im : in_re;
    assign operand_im = rotate ? in_re : in_im;

    assign difference_re = subtract_re ? head_re + operand_re : head_re - operand_re;
    assign difference_im = subtract_im ? head_im + operand_im : head_im - operand_im;
  end

  assign push_data = do_butterfly ? {difference_re, difference_im}
                                  : {RAW_W'(in_re), RAW_W'(in_im)};

  if (USE_RAM) begin : g_ram
    gdc_fft_ram_fifo #(
      .DEPTH         (SPAN),
      .WIDTH         (ENTRY_W),
      .MACRO         (MACRO),
      .SELECT_COPIES (PIPELINE ? 4 : 1)
    ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (in_valid),
      .push_data  (push_data),
      .drop       (restart),
      .odd        (fifo_odd),
      .pop        (pop),
      .head_valid (head_valid),
      .head_data  (head_data)
    );
  end else begin : g_flops
    assign fifo_odd = 1'b0;

    gdc_fft_fifo #(
      .DEPTH (SPAN),
      .WIDTH (ENTRY_W)
    ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (in_valid),
      .push_data  (push_data),
      .pop        (pop),
      .head_valid (head_valid),
      .head_data  (head_data)
    );
  end

  // ===========================================================================
  // Sum or drained difference, rounded
  // ===========================================================================

  // With PIPELINE the FIFO head and the operand, masked by the butterfly, are
  // registered before the sum, so the selects of the butterfly and the
  // rotation stay off the adder. The stage then puts out each point one clock
  // later. The negation of each part is held four times, once for each
  // quarter of the word, in kept registers that synthesis must not merge,
  // because one select for the whole word, and later one for each half,
  // missed the clock on its fan-out. The +1 of the negation enters the sum
  // as a carry, so the sum takes one carry chain.
  if (PIPELINE) begin : g_late
    localparam int QUARTER = (SUM_W + 3) / 4;

    (* keep *) logic late_negate_re [4];
    (* keep *) logic late_negate_im [4];

    logic signed [W-1:0]     late_operand_re;
    logic signed [W-1:0]     late_operand_im;
    logic        [SUM_W-1:0] flip_re;
    logic        [SUM_W-1:0] flip_im;
    logic        [1:0]       addend_low_re;
    logic        [1:0]       addend_low_im;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        late_pop   <= 1'b0;
        late_first <= 1'b0;
      end else begin
        late_pop   <= pop;
        late_first <= do_butterfly && block_first;
      end
    end

    always_ff @(posedge clk) begin
      if (pop) begin
        late_negate_re  <= '{default: do_butterfly && subtract_re};
        late_negate_im  <= '{default: do_butterfly && subtract_im};
        late_head_re    <= head_re;
        late_head_im    <= head_im;
        late_operand_re <= do_butterfly ? operand_re : '0;
        late_operand_im <= do_butterfly ? operand_im : '0;
      end
    end

    always_comb begin
      for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
        flip_re[bit_index] = late_negate_re[bit_index / QUARTER];
        flip_im[bit_index] = late_negate_im[bit_index / QUARTER];
      end
    end

    assign addend_re = SUM_W'(late_operand_re) ^ flip_re;
    assign addend_im = SUM_W'(late_operand_im) ^ flip_im;

    // Low bits of the negated operand, for the tie
    assign addend_low_re = addend_re[1:0] + 2'(late_negate_re[0]);
    assign addend_low_im = addend_im[1:0] + 2'(late_negate_im[0]);

    assign kept_lsb_re = late_head_re[1] ^ addend_low_re[1] ^ (late_head_re[0] & addend_low_re[0]);
    assign kept_lsb_im = late_head_im[1] ^ addend_low_im[1] ^ (late_head_im[0] & addend_low_im[0]);

    assign round_re = EVEN ? SUM_W'(kept_lsb_re) : ROUND;
    assign round_im = EVEN ? SUM_W'(kept_lsb_im) : ROUND;

    assign total_re = SUM_W'(late_head_re) + addend_re + SUM_W'(late_negate_re[0]) + round_re;
    assign total_im = SUM_W'(late_head_im) + addend_im + SUM_W'(late_negate_im[0]) + round_im;
  end else begin : g_direct
    assign late_pop     = pop;
    assign late_first   = do_butterfly && block_first;
    assign late_head_re = head_re;
    assign late_head_im = head_im;

    always_comb begin
      addend_re = '0;
      addend_im = '0;
      if (do_butterfly) begin
        addend_re = subtract_re ? -SUM_W'(operand_re) : SUM_W'(operand_re);
        addend_im = subtract_im ? -SUM_W'(operand_im) : SUM_W'(operand_im);
      end
    end

    // A tie rounds to even by adding bit 1 of the sum, which the two low bits
    // of the operands give ahead of the carry chain
    assign kept_lsb_re = late_head_re[1] ^ addend_re[1] ^ (late_head_re[0] & addend_re[0]);
    assign kept_lsb_im = late_head_im[1] ^ addend_im[1] ^ (late_head_im[0] & addend_im[0]);

    assign round_re = EVEN ? SUM_W'(kept_lsb_re) : ROUND;
    assign round_im = EVEN ? SUM_W'(kept_lsb_im) : ROUND;

    assign total_re = SUM_W'(late_head_re) + addend_re + round_re;
    assign total_im = SUM_W'(late_head_im) + addend_im + round_im;
  end

  gdc_fft_saturate #(
    .IN_W  (SUM_W),
    .SHIFT (int'(SHIFT)),
    .OUT_W (W)
  ) u_saturate_re (
    .value  (total_re),
    .result (result_re)
  );

  gdc_fft_saturate #(
    .IN_W  (SUM_W),
    .SHIFT (int'(SHIFT)),
    .OUT_W (W)
  ) u_saturate_im (
    .value  (total_im),
    .result (result_im)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
    end else begin
      out_valid <= late_pop;
      out_first <= late_first;
    end
  end

  always_ff @(posedge clk) begin
    if (late_pop) begin
      out_re <= result_re;
      out_im <= result_im;
    end
  end

endmodule
