// =============================================================================
// gdc_halfband.sv : 23-tap half-band decimator by two
// =============================================================================

module gdc_halfband
  import gdc_pkg::*;
  import gdc_halfband_pkg::*;
#(
  parameter int PHASES = 2
) (
  input  logic                            clk,
  input  logic                            rst_n,

  // Context history, one beat per write
  input  logic                            clear,
  input  logic                            load_valid,
  input  logic [$clog2(HISTORY_BEATS)-1:0] load_beat,
  input  logic [CTX_BEAT_W-1:0]           load_data,
  output logic [HISTORY_W-1:0]            history,

  input  logic                            in_valid,
  input  logic signed [COND_W-1:0]        in_re,
  input  logic signed [COND_W-1:0]        in_im,

  output logic                            out_valid,
  output logic signed [COND_W-1:0]        out_re,
  output logic signed [COND_W-1:0]        out_im
);

  localparam int PREADD_W  = COND_W + 1;
  localparam int PRODUCT_W = PREADD_W + HALFBAND_COEF_W;

  // Every partial sum of the tree is bounded by the input range times the sum
  // of the tap magnitudes
  function automatic int tap_magnitudes();
    int sum;
    sum = 1 << HALFBAND_CENTRE_SHIFT;
    for (int pair = 0; pair < HALFBAND_PAIRS; pair++) begin
      sum += 2 * ((HALFBAND_COEF[pair] < 0) ? -int'(HALFBAND_COEF[pair]) : int'(HALFBAND_COEF[pair]));
    end
    return sum;
  endfunction

  localparam int ACC_W     = COND_W + $clog2(tap_magnitudes());
  localparam int TERMS     = HALFBAND_PAIRS + 1;
  localparam int LOW_W     = ACC_W / 2;
  localparam int HIGH_W    = ACC_W - LOW_W;

  // ===========================================================================
  // Delay line
  // ===========================================================================

  // line[d] holds the input d + 1 samples back, and the context keeps 16 of them
  logic signed [COND_W-1:0] line_re [LINE_DEPTH];
  logic signed [COND_W-1:0] line_im [LINE_DEPTH];
  logic                     odd;
  logic [HISTORY_W-1:0]     history_loaded;

  always_comb begin
    for (int slot = 0; slot < HISTORY_SLOTS; slot++) begin
      history[slot*SAMPLE_W +: SAMPLE_W] = {line_im[slot_position(slot)], line_re[slot_position(slot)]};
    end
    history_loaded = history;
    for (int beat = 0; beat < HISTORY_BEATS; beat++) begin
      if (load_beat == $clog2(HISTORY_BEATS)'(beat)) begin
        history_loaded[beat*CTX_BEAT_W +: CTX_BEAT_W] = load_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      for (int d = 0; d < LINE_DEPTH; d++) begin
        line_re[d] <= '0;
        line_im[d] <= '0;
      end
    end else if (load_valid) begin
      for (int slot = 0; slot < HISTORY_SLOTS; slot++) begin
        line_re[slot_position(slot)] <= history_loaded[slot*SAMPLE_W +: COND_W];
        line_im[slot_position(slot)] <= history_loaded[slot*SAMPLE_W + COND_W +: COND_W];
      end
    end else if (in_valid) begin
      line_re[0] <= in_re;
      line_im[0] <= in_im;
      for (int d = 1; d < LINE_DEPTH; d++) begin
        line_re[d] <= line_re[d-1];
        line_im[d] <= line_im[d-1];
      end
    end
  end

  // Output phase restarts with every context, because each job brings an even count
  always_ff @(posedge clk) begin
    if (!rst_n || clear || load_valid) begin
      odd <= 1'b0;
    end else if (in_valid) begin
      odd <= !odd;
    end
  end

  // ===========================================================================
  // Symmetric pre-add
  // ===========================================================================

  logic signed [PREADD_W-1:0] pair_re [HALFBAND_PAIRS];
  logic signed [PREADD_W-1:0] pair_im [HALFBAND_PAIRS];
  logic signed [COND_W-1:0]   centre_re;
  logic signed [COND_W-1:0]   centre_im;

  // Pairs hold until the next odd input, which is at least two inputs away
  always_ff @(posedge clk) begin
    if (in_valid && odd) begin
      pair_re[0] <= PREADD_W'(in_re) + PREADD_W'(line_re[LINE_DEPTH-1]);
      pair_im[0] <= PREADD_W'(in_im) + PREADD_W'(line_im[LINE_DEPTH-1]);
      for (int pair = 1; pair < HALFBAND_PAIRS; pair++) begin
        pair_re[pair] <= PREADD_W'(line_re[2*pair-1]) + PREADD_W'(line_re[LINE_DEPTH-1-2*pair]);
        pair_im[pair] <= PREADD_W'(line_im[2*pair-1]) + PREADD_W'(line_im[LINE_DEPTH-1-2*pair]);
      end
      centre_re <= line_re[HALFBAND_TAPS/2 - 1];
      centre_im <= line_im[HALFBAND_TAPS/2 - 1];
    end
  end

  // ===========================================================================
  // Products
  // ===========================================================================

  // A stage fed every clock gives an output every second clock and one fed
  // every second clock every fourth, so the pairs share LANES multipliers per
  // part over PHASES clocks
  localparam int LANES = HALFBAND_PAIRS / PHASES;

  if (PHASES < 2 || PHASES > 3 || HALFBAND_PAIRS % PHASES != 0) begin : g_phases_check
    $error("gdc_halfband: PHASES must be 2 or 3");
  end

  logic [PHASES-1:0]                 phase;
  logic                              products_valid;
  logic signed [PREADD_W-1:0]        operand_re [LANES];
  logic signed [PREADD_W-1:0]        operand_im [LANES];
  logic signed [HALFBAND_COEF_W-1:0] coefficient [LANES];
  logic signed [PRODUCT_W-1:0]       multiplied_re [LANES];
  logic signed [PRODUCT_W-1:0]       multiplied_im [LANES];
  logic signed [PRODUCT_W-1:0]       product_re [HALFBAND_PAIRS + 1];
  logic signed [PRODUCT_W-1:0]       product_im [HALFBAND_PAIRS + 1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase          <= '0;
      products_valid <= 1'b0;
    end else begin
      phase          <= {phase[PHASES-2:0], in_valid && odd};
      products_valid <= phase[PHASES-1];
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      operand_re[lane]  = pair_re[lane];
      operand_im[lane]  = pair_im[lane];
      coefficient[lane] = HALFBAND_COEF[lane];
      for (int step = 1; step < PHASES; step++) begin
        if (phase[step]) begin
          operand_re[lane]  = pair_re[step*LANES+lane];
          operand_im[lane]  = pair_im[step*LANES+lane];
          coefficient[lane] = HALFBAND_COEF[step*LANES+lane];
        end
      end
      multiplied_re[lane] = operand_re[lane] * coefficient[lane];
      multiplied_im[lane] = operand_im[lane] * coefficient[lane];
    end
  end

  always_ff @(posedge clk) begin
    for (int step = 0; step < PHASES; step++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (phase[step]) begin
          product_re[step*LANES+lane] <= multiplied_re[lane];
          product_im[step*LANES+lane] <= multiplied_im[lane];
        end
      end
    end
    if (phase[PHASES-1]) begin
      product_re[HALFBAND_PAIRS] <= PRODUCT_W'(centre_re) <<< HALFBAND_CENTRE_SHIFT;
      product_im[HALFBAND_PAIRS] <= PRODUCT_W'(centre_im) <<< HALFBAND_CENTRE_SHIFT;
    end
  end

  // ===========================================================================
  // Adder tree
  // ===========================================================================

  // Each add is split at LOW_W with a registered carry. The high halves run
  // one clock behind the low halves, so the split costs one clock in all.
  logic                     tree_valid [4];
  logic signed [ACC_W-1:0]  term [2][TERMS];
  logic signed [ACC_W-1:0]  total [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int level = 0; level < 4; level++) begin
        tree_valid[level] <= 1'b0;
      end
    end else begin
      tree_valid[0] <= products_valid;
      for (int level = 1; level < 4; level++) begin
        tree_valid[level] <= tree_valid[level-1];
      end
    end
  end

  always_comb begin
    for (int index = 0; index < TERMS; index++) begin
      term[0][index] = ACC_W'(product_re[index]);
      term[1][index] = ACC_W'(product_im[index]);
    end
  end

  for (genvar part = 0; part < 2; part++) begin : g_part
    logic [LOW_W:0]    low_1 [4];
    logic [HIGH_W-1:0] high_0 [TERMS];
    logic [LOW_W:0]    low_2 [2];
    logic [HIGH_W-1:0] high_1 [4];
    logic [LOW_W:0]    low_3;
    logic [HIGH_W-1:0] high_2 [2];
    logic [LOW_W-1:0]  low_4;
    logic [HIGH_W-1:0] high_3;

    // Low halves
    always_ff @(posedge clk) begin
      for (int group = 0; group < 3; group++) begin
        low_1[group] <= {1'b0, term[part][2*group][LOW_W-1:0]}
                      + {1'b0, term[part][2*group+1][LOW_W-1:0]};
      end
      low_1[3] <= {1'b0, term[part][TERMS-1][LOW_W-1:0]};

      for (int group = 0; group < 2; group++) begin
        low_2[group] <= {1'b0, low_1[2*group][LOW_W-1:0]} + {1'b0, low_1[2*group+1][LOW_W-1:0]};
      end

      low_3 <= {1'b0, low_2[0][LOW_W-1:0]} + {1'b0, low_2[1][LOW_W-1:0]};

      low_4 <= low_3[LOW_W-1:0];
    end

    // High halves, one clock behind
    always_ff @(posedge clk) begin
      for (int index = 0; index < TERMS; index++) begin
        high_0[index] <= term[part][index][ACC_W-1:LOW_W];
      end

      for (int group = 0; group < 3; group++) begin
        high_1[group] <= high_0[2*group] + high_0[2*group+1] + HIGH_W'(low_1[group][LOW_W]);
      end
      high_1[3] <= high_0[TERMS-1];

      for (int group = 0; group < 2; group++) begin
        high_2[group] <= high_1[2*group] + high_1[2*group+1] + HIGH_W'(low_2[group][LOW_W]);
      end

      high_3 <= high_2[0] + high_2[1] + HIGH_W'(low_3[LOW_W]);
    end

    assign total[part] = {high_3, low_4};
  end

  // ===========================================================================
  // Requantize
  // ===========================================================================

  gdc_requantize #(
    .IN_W  (ACC_W),
    .SHIFT (HALFBAND_SHIFT),
    .OUT_W (COND_W)
  ) u_round (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (tree_valid[3]),
    .in_re     (total[0]),
    .in_im     (total[1]),
    .out_valid (out_valid),
    .out_re    (out_re),
    .out_im    (out_im)
  );

endmodule
