// =============================================================================
// gdc_fft.sv : streaming radix-2^2 FFT engine
// =============================================================================

module gdc_fft #(
  parameter int          POINTS        = 256,
  parameter bit          INVERSE       = 1'b1,
  parameter int          W_IN          = 20,
  parameter int          W             = 21,
  parameter int          W_OUT         = 19,
  parameter int          OUT_SHIFT     = 0,
  parameter logic [31:0] SHIFTS        = 32'h0000_00ff,
  parameter bit          NATURAL_ORDER = 1'b1,
  parameter int          TAG_W         = 1,
  parameter bit          ROUND_EVEN    = 1'b0,
  parameter bit          PIPELINE      = 1'b0
) (
  input logic          clk,
  input logic          rst_n,
  gdc_stream_if.sink   in,
  gdc_stream_if.source out
);

  import gdc_pkg::*;

  localparam int LEVELS    = $clog2(POINTS);
  localparam int TWIDDLES  = (LEVELS - 1) / 2;

  // Clocks from the last input point to the last output point, whatever the
  // gaps in the input. PIPELINE adds one clock in every butterfly stage.
  localparam int LATENCY = POINTS + LEVELS + 5 * TWIDDLES + 1
                         + (PIPELINE ? LEVELS : 0)
                         + (NATURAL_ORDER ? POINTS + RAM_READ_LATENCY + 1 : 0);

  // One transform is being taken in while the others wait out the latency
  localparam int TAG_DEPTH = 2 ** $clog2(LATENCY / POINTS + 2);
  localparam int TAG_PTR_W = $clog2(TAG_DEPTH);

  if (in.W != W_IN) begin : g_bad_input_width
    $error("gdc_fft: input stream width %0d differs from W_IN %0d", in.W, W_IN);
  end
  if (out.W != W_OUT) begin : g_bad_output_width
    $error("gdc_fft: output stream width %0d differs from W_OUT %0d", out.W, W_OUT);
  end
  if (out.INDEX_W < LEVELS) begin : g_bad_index_width
    $error("gdc_fft: output index is narrower than %0d bits", LEVELS);
  end

  logic                    input_valid;
  logic                    input_first;
  logic signed [W-1:0]     input_re;
  logic signed [W-1:0]     input_im;
  logic [LEVELS-1:0]       in_position;

  logic                    node_valid [LEVELS+1];
  logic                    node_first [LEVELS+1];
  logic signed [W-1:0]     node_re    [LEVELS+1];
  logic signed [W-1:0]     node_im    [LEVELS+1];

  logic [LEVELS-1:0]       final_count;
  logic [LEVELS-1:0]       final_place;
  logic                    final_open;
  logic                    abandoned;
  logic signed [W:0]       round_re;
  logic signed [W:0]       round_im;
  logic signed [W_OUT-1:0] saturated_re;
  logic signed [W_OUT-1:0] saturated_im;
  logic                    final_valid;
  logic [LEVELS-1:0]       final_position;
  logic signed [W_OUT-1:0] final_re;
  logic signed [W_OUT-1:0] final_im;

  logic [TAG_W-1:0]        tag_queue [TAG_DEPTH];
  logic [TAG_DEPTH-1:0]    tag_dropped;
  logic [TAG_PTR_W-1:0]    tag_write;
  logic [TAG_PTR_W-1:0]    tag_read;
  logic [TAG_PTR_W-1:0]    tag_arrive;
  logic                    tag_skip;
  logic [TAG_PTR_W:0]      tag_count;
  logic                    tag_push;
  logic                    tag_pop;

  // ===========================================================================
  // Input register
  // ===========================================================================

  // Framing restarts on every first point, so a stray or missing point
  // spoils only the transform it falls in
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_valid <= 1'b0;
      input_first <= 1'b0;
      in_position <= '0;
    end else begin
      input_valid <= in.valid;
      input_first <= in.valid && in.first;
      if (in.valid && in.first) begin
        in_position <= LEVELS'(1);
      end else if (in.valid) begin
        in_position <= in_position + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in.valid) begin
      input_re <= W'(in.re);
      input_im <= W'(in.im);
    end
  end

  assign node_valid[0] = input_valid;
  assign node_first[0] = input_first;
  assign node_re[0]    = input_re;
  assign node_im[0]    = input_im;

  // ===========================================================================
  // Butterfly stages and twiddles
  // ===========================================================================

  for (genvar stage = 0; stage < LEVELS; stage++) begin : g_stage
    localparam int SPAN = POINTS >> (stage + 1);

    logic                butterfly_valid;
    logic                butterfly_first;
    logic signed [W-1:0] butterfly_re;
    logic signed [W-1:0] butterfly_im;

    gdc_fft_stage #(
      .SPAN       (SPAN),
      .W          (W),
      .SHIFT      (SHIFTS[stage]),
      .ROTATE     (stage % 2 == 1),
      .INVERSE    (INVERSE),
      .ROUND_EVEN (ROUND_EVEN),
      .PIPELINE   (PIPELINE),
      .MACRO      ((SPAN / 2 <= 128) ? "128x64" : "256x32")
    ) u_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (node_valid[stage]),
      .in_first  (node_first[stage]),
      .in_re     (node_re[stage]),
      .in_im     (node_im[stage]),
      .out_valid (butterfly_valid),
      .out_first (butterfly_first),
      .out_re    (butterfly_re),
      .out_im    (butterfly_im)
    );

    if (stage % 2 == 1 && stage < LEVELS - 1) begin : g_twiddle
      gdc_fft_twiddle #(
        .POINTS     (POINTS),
        .SPAN       (SPAN),
        .W          (W),
        .INVERSE    (INVERSE),
        .ROUND_EVEN (ROUND_EVEN),
        .PIPELINE   (PIPELINE)
      ) u_twiddle (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (butterfly_valid),
        .in_first  (butterfly_first),
        .in_re     (butterfly_re),
        .in_im     (butterfly_im),
        .out_valid (node_valid[stage+1]),
        .out_first (node_first[stage+1]),
        .out_re    (node_re[stage+1]),
        .out_im    (node_im[stage+1])
      );
    end else begin : g_direct
      assign node_valid[stage+1] = butterfly_valid;
      assign node_first[stage+1] = butterfly_first;
      assign node_re[stage+1]    = butterfly_re;
      assign node_im[stage+1]    = butterfly_im;
    end
  end

  // ===========================================================================
  // Output requantization
  // ===========================================================================

  // Ties to even add one less than half, plus the LSB that is kept
  if (OUT_SHIFT > 0 && ROUND_EVEN) begin : g_round_even
    assign round_re = (W + 1)'(node_re[LEVELS]) + (W + 1)'((1 << (OUT_SHIFT - 1)) - 1)
                    + (W + 1)'(node_re[LEVELS][OUT_SHIFT]);
    assign round_im = (W + 1)'(node_im[LEVELS]) + (W + 1)'((1 << (OUT_SHIFT - 1)) - 1)
                    + (W + 1)'(node_im[LEVELS][OUT_SHIFT]);
  end else if (OUT_SHIFT > 0) begin : g_round
    assign round_re = (W + 1)'(node_re[LEVELS]) + (W + 1)'(1 << (OUT_SHIFT - 1));
    assign round_im = (W + 1)'(node_im[LEVELS]) + (W + 1)'(1 << (OUT_SHIFT - 1));
  end else begin : g_no_round
    assign round_re = (W + 1)'(node_re[LEVELS]);
    assign round_im = (W + 1)'(node_im[LEVELS]);
  end

  gdc_fft_saturate #(
    .IN_W  (W + 1),
    .SHIFT (OUT_SHIFT),
    .OUT_W (W_OUT)
  ) u_saturate_re (
    .value  (round_re),
    .result (saturated_re)
  );

  gdc_fft_saturate #(
    .IN_W  (W + 1),
    .SHIFT (OUT_SHIFT),
    .OUT_W (W_OUT)
  ) u_saturate_im (
    .value  (round_im),
    .result (saturated_im)
  );

  assign final_place = node_first[LEVELS] ? '0 : final_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_valid <= 1'b0;
      final_count <= '0;
    end else begin
      final_valid <= node_valid[LEVELS] && (node_first[LEVELS] || final_open);
      if (node_valid[LEVELS]) begin
        final_count <= final_place + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (node_valid[LEVELS]) begin
      final_re       <= saturated_re;
      final_im       <= saturated_im;
      final_position <= final_place;
    end
  end

  // A transform still open when the next one arrives was cut short and will
  // never put out its last point. Points outside any transform are stale
  // entries drained after a framing error, and they are not put out.
  assign abandoned = node_valid[LEVELS] && node_first[LEVELS] && final_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_open <= 1'b0;
    end else if (node_valid[LEVELS] && (node_first[LEVELS] || final_open)) begin
      final_open <= (final_place != LEVELS'(POINTS - 1));
    end
  end

  // ===========================================================================
  // Output order
  // ===========================================================================

  if (NATURAL_ORDER) begin : g_natural
    logic                    reorder_valid;
    logic [LEVELS-1:0]       reorder_index;
    logic                    reorder_first;
    logic                    reorder_last;
    logic signed [W_OUT-1:0] reorder_re;
    logic signed [W_OUT-1:0] reorder_im;

    gdc_fft_reorder #(
      .POINTS (POINTS),
      .W      (W_OUT),
      .MACRO  ((POINTS <= 128) ? "128x64" : "256x32")
    ) u_reorder (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (final_valid),
      .in_position (final_position),
      .in_re       (final_re),
      .in_im       (final_im),
      .out_valid   (reorder_valid),
      .out_index   (reorder_index),
      .out_first   (reorder_first),
      .out_last    (reorder_last),
      .out_re      (reorder_re),
      .out_im      (reorder_im)
    );

    assign out.valid = reorder_valid;
    assign out.re    = reorder_re;
    assign out.im    = reorder_im;
    assign out.index = out.INDEX_W'(reorder_index);
    assign out.first = reorder_first;
    assign out.last  = reorder_last;

  end else begin : g_position
    logic [LEVELS-1:0] bin;
    logic              final_last;

    always_ff @(posedge clk) begin
      if (node_valid[LEVELS]) begin
        final_last <= final_place == LEVELS'(POINTS - 1);
      end
    end

    always_comb begin
      for (int bit_index = 0; bit_index < LEVELS; bit_index++) begin
        bin[bit_index] = final_position[LEVELS-1-bit_index];
      end
    end

    assign out.valid = final_valid;
    assign out.re    = final_re;
    assign out.im    = final_im;
    assign out.index = out.INDEX_W'(bin);
    assign out.first = final_position == '0;
    assign out.last  = final_last;
  end

  // ===========================================================================
  // Tag queue
  // ===========================================================================

  // The tag of an abandoned transform is marked as it is found, and skipped
  // at the head of the queue
  assign tag_push = in.valid && rst_n && in.first;
  assign tag_skip = (tag_count != '0) && tag_dropped[tag_read];
  assign tag_pop  = tag_skip || (out.valid && out.last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_write   <= '0;
      tag_read    <= '0;
      tag_arrive  <= '0;
      tag_count   <= '0;
      tag_dropped <= '0;
    end else begin
      if (tag_push) begin
        tag_write              <= tag_write + 1'b1;
        tag_dropped[tag_write] <= 1'b0;
      end
      if (node_valid[LEVELS] && node_first[LEVELS]) begin
        tag_arrive <= tag_arrive + 1'b1;
      end
      if (abandoned) begin
        tag_dropped[tag_arrive - 1'b1] <= 1'b1;
      end
      if (tag_pop) begin
        tag_read <= tag_read + 1'b1;
      end
      tag_count <= tag_count + (TAG_PTR_W + 1)'(tag_push) - (TAG_PTR_W + 1)'(tag_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (tag_push) begin
      tag_queue[tag_write] <= in.tag;
    end
  end

  assign out.tag = tag_dropped[tag_read] ? tag_queue[tag_read + 1'b1] : tag_queue[tag_read];

endmodule
