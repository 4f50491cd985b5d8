// =============================================================================
// gdc_tx_mod_shaper.sv : pulse shaper MAC lanes, gain, NCO and job block
// =============================================================================

module gdc_tx_mod_shaper
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  parameter int SYMBOL_SLOTS = 64,
  parameter int SLOT_BIAS    = 7,
  parameter int CODE_W       = 4
) (
  input  logic                               clk,
  input  logic                               rst_n,

  input  logic                               start,
  output logic                               start_ready,
  input  logic [TX_TIMING_W-1:0]             start_timing,
  input  logic [RATE_STEP_W-1:0]             rate_step,
  input  logic [NCO_PHASE_W-1:0]             theta,
  input  logic [NCO_PHASE_W-1:0]             increment,
  input  logic [TX_GAIN_W-1:0]               gain,
  input  logic [2:0]                         octant_offset,
  input  logic [CODE_W-1:0]                  codes [SYMBOL_SLOTS],
  input  logic [TX_CHAN_TAG_W-1:0]           tag,

  output logic                               pulse_read,
  output logic [$clog2(TX_PULSE_PHASES)-1:0] pulse_phase,
  input  logic signed [TX_PULSE_W-1:0]       pulse_low  [TX_PULSE_SPAN],
  input  logic signed [TX_PULSE_W-1:0]       pulse_high [TX_PULSE_SPAN],

  gdc_stream_if.source                       out
);

  localparam int PULSE_PHASE_W = $clog2(TX_PULSE_PHASES);
  localparam int LANES         = TX_MOD_LANES;
  localparam int SPAN          = TX_PULSE_SPAN;
  localparam int SLOT_W        = $clog2(SYMBOL_SLOTS);
  localparam int SAMPLE_W      = $clog2(TX_JOB_SAMPLES);
  localparam int JOB_CLOCKS    = TX_JOB_SAMPLES * TX_PULSE_SPAN / TX_MOD_LANES;
  localparam int CLOCK_W       = $clog2(JOB_CLOCKS);
  localparam int WHOLE_W       = TX_SYMBOL_INDEX_W;
  localparam int FRACTION_W    = TX_PULSE_FRAC_W;

  // Product and sum widths
  localparam int DIFF_W        = TX_PULSE_W + 1;
  localparam int FRACTION_HALF = FRACTION_W / 2;
  localparam int INTERP_PART_W = DIFF_W + FRACTION_W - FRACTION_HALF + 1;
  localparam int TERM_SUM_W    = FRACTION_W + TX_PULSE_W;
  localparam int TERM_W        = TX_POINT_W + TX_PULSE_W;
  localparam int SPLIT_W       = TX_POINT_W / 2;
  localparam int HIGH_W        = TERM_W - SPLIT_W;
  localparam int LOW_W         = TX_PULSE_W + SPLIT_W + 1;
  localparam int PAIR_W        = TERM_W + 1;
  localparam int QUAD_W        = TERM_W + 2;
  localparam int SUM_W         = TERM_W + 3;
  localparam int GAINED_W      = TX_MOD_W + TX_GAIN_W + 1;
  localparam int GAIN_HALF     = TX_GAIN_W / 2;
  localparam int GAIN_PART_W   = TX_MOD_W + TX_GAIN_W - GAIN_HALF + 1;
  localparam int MIXED_W       = TX_MOD_W + SINCOS_W;
  localparam int MIX_SUM_W     = MIXED_W + 1;
  localparam int SINCOS_HALF   = SINCOS_W / 2;
  localparam int MIX_PART_W    = TX_MOD_W + SINCOS_W - SINCOS_HALF + 1;

  // Clock within the job at which the block read starts. Sample m is written
  // into the block buffer at clock 2m + 19 and read at clock READ_START + 33 + m,
  // after its write for every m and before the next job overwrites it.
  localparam int READ_START    = 52;
  localparam int LATENCY       = RAM_READ_LATENCY;

  // The diagonal part is round(FULL / sqrt(2)), with 46341 / 2^16 for 1 / sqrt(2)
  localparam int                           FULL_INT = (1 << (TX_POINT_W - 1)) - 1;
  localparam logic signed [TX_POINT_W-1:0] FULL     = TX_POINT_W'(FULL_INT);
  localparam logic signed [TX_POINT_W-1:0] DIAGONAL = TX_POINT_W'((FULL_INT * 46341 + 32768) >> 16);
  localparam logic signed [TX_POINT_W-1:0] ZERO     = '0;

  // Round half up and saturate. Every sum fits in MIX_SUM_W bits before the
  // shift, the widest of the three.
  localparam int RQ_W = MIX_SUM_W + 1;

  localparam logic signed [RQ_W-1:0] TOP    = RQ_W'((1 << (TX_MOD_W - 1)) - 1);
  localparam logic signed [RQ_W-1:0] BOTTOM = -TOP - 1;

  function automatic logic signed [TX_MOD_W-1:0] requantize(logic signed [RQ_W-1:0] value,
                                                            int shift);
    logic signed [RQ_W-1:0]     rounded;
    logic signed [TX_MOD_W-1:0] result;
    rounded = (value + (RQ_W'(1) <<< (shift - 1))) >>> shift;
    if (rounded > TOP) begin
      result = TOP[TX_MOD_W-1:0];
    end else if (rounded < BOTTOM) begin
      result = BOTTOM[TX_MOD_W-1:0];
    end else begin
      result = rounded[TX_MOD_W-1:0];
    end
    return result;
  endfunction

  // ===========================================================================
  // Job sequence
  // ===========================================================================

  logic                        busy;
  logic [CLOCK_W-1:0]          job_clock;
  logic [TX_TIMING_W-1:0]      timing;
  logic [NCO_PHASE_W-1:0]      phase;
  logic [RATE_STEP_W-1:0]      job_rate;
  logic [NCO_PHASE_W-1:0]      job_increment;
  logic [TX_GAIN_W-1:0]        job_gain;
  logic [2:0]                  job_offset;
  logic [CODE_W-1:0]           job_codes [SYMBOL_SLOTS];
  logic [TX_CHAN_TAG_W-1:0]    job_tag;
  logic                        last_clock;

  assign last_clock  = (job_clock == CLOCK_W'(JOB_CLOCKS - 1));
  assign start_ready = !busy || last_clock;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      job_clock <= '0;
    end else if (start) begin
      busy  <= 1'b1;
      job_clock <= '0;
    end else if (busy) begin
      busy  <= !last_clock;
      job_clock <= job_clock + 1'b1;
    end
  end

  // Timing and carrier phase step once per sample, after its second clock
  always_ff @(posedge clk) begin
    if (start) begin
      timing        <= start_timing;
      phase         <= theta;
      job_rate      <= rate_step;
      job_increment <= increment;
      job_gain      <= gain;
      job_offset    <= octant_offset;
      job_codes     <= codes;
      job_tag       <= tag;
    end else if (busy && job_clock[0]) begin
      timing <= timing + TX_TIMING_W'(job_rate);
      phase  <= phase + job_increment;
    end
  end

  // ===========================================================================
  // Term groups
  // ===========================================================================

  // A sample takes two clocks. Lane l forms term j = l in the first and
  // j = l + 4 in the second, and the pulse words are read in the first.
  logic                        half;
  logic signed [WHOLE_W-1:0]   whole;
  logic [TX_TIMING_FRAC_W-1:0] fraction;

  assign half     = job_clock[0];
  assign whole    = timing[TX_TIMING_W-1 -: WHOLE_W];
  assign fraction = timing[TX_TIMING_FRAC_W-1:0];

  // Bit 0 of the fraction is below the interpolation fraction
  logic unused_fraction;

  assign unused_fraction = fraction[0];

  assign pulse_read  = busy && !half;
  assign pulse_phase = fraction[TX_TIMING_FRAC_W-1 -: PULSE_PHASE_W];

  typedef struct packed {
    logic                   half;
    logic [SAMPLE_W-1:0]    sample;
    logic [FRACTION_W-1:0]  interp;
    logic [LANES-1:0]       live;
    logic [LANES*3-1:0]     octant;
    logic [NCO_PHASE_W-1:0] phase;
    logic [TX_GAIN_W-1:0]   gain;
  } group_t;

  localparam int GROUP_STAGES = 18;

  group_t                 group [1:GROUP_STAGES];
  group_t                 group_in;
  logic [GROUP_STAGES:1]  group_valid;

  // Symbol slot of each lane, slot 0 holding the symbol 7 before the base
  always_comb begin
    group_in        = '0;
    group_in.half   = half;
    group_in.sample = job_clock[CLOCK_W-1:1];
    group_in.interp = fraction[FRACTION_W:1];
    group_in.phase  = phase;
    group_in.gain   = job_gain;
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [WHOLE_W-1:0] slot;
      logic [CODE_W-1:0]         code;
      slot = whole + WHOLE_W'(SLOT_BIAS + 4 - lane) - (half ? WHOLE_W'(LANES) : '0);
      code = job_codes[slot[SLOT_W-1:0]];
      group_in.live[lane]           = (slot[WHOLE_W-1:SLOT_W] == '0) && code[CODE_W-1];
      group_in.octant[lane*3 +: 3]  = code[2:0] + job_offset;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid <= '0;
    end else begin
      group_valid <= {group_valid[GROUP_STAGES-1:1], busy};
    end
  end

  always_ff @(posedge clk) begin
    group[1] <= group_in;
    for (int stage = 2; stage <= GROUP_STAGES; stage++) begin
      group[stage] <= group[stage-1];
    end
  end

  // ===========================================================================
  // Pulse terms
  // ===========================================================================

  // The words of a sample arrive with its first group in stage 3 and serve
  // both of its groups in stage 4
  logic signed [TX_PULSE_W-1:0] hold_low  [SPAN];
  logic signed [TX_PULSE_W-1:0] hold_high [SPAN];

  always_ff @(posedge clk) begin
    if (group_valid[LATENCY] && !group[LATENCY].half) begin
      hold_low  <= pulse_low;
      hold_high <= pulse_high;
    end
  end

  logic signed [DIFF_W-1:0]        lane_diff        [LANES];
  logic signed [TX_PULSE_W-1:0]    lane_low_5       [LANES];
  logic signed [INTERP_PART_W-1:0] lane_interp_high [LANES];
  logic signed [INTERP_PART_W-1:0] lane_interp_low  [LANES];
  logic signed [TX_PULSE_W-1:0]    lane_low_6       [LANES];
  logic signed [TX_PULSE_W-1:0]    lane_term        [LANES];
  logic signed [TX_POINT_W-1:0]    lane_re          [LANES];
  logic signed [TX_POINT_W-1:0]    lane_im          [LANES];
  logic signed [HIGH_W-1:0]        high_re          [LANES];
  logic signed [HIGH_W-1:0]        high_im          [LANES];
  logic signed [LOW_W-1:0]         low_re           [LANES];
  logic signed [LOW_W-1:0]         low_im           [LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic signed [TX_PULSE_W-1:0] low;
    logic signed [TX_PULSE_W-1:0] high;
    logic [2:0]                   octant;
    logic signed [TX_POINT_W-1:0] point_re;
    logic signed [TX_POINT_W-1:0] point_im;

    // Each lane reads its own copy of the fraction. The copies must stay
    // apart in synthesis, since one register for all four lanes missed the
    // clock on its fan-out.
    (* keep *) logic [FRACTION_W-1:0] interp;

    assign low  = group[4].half ? hold_low[lane + LANES]  : hold_low[lane];
    assign high = group[4].half ? hold_high[lane + LANES] : hold_high[lane];

    // Interpolation, with the fraction split in two halves. The full product
    // missed the clock in synthesis, so the partial products are registered
    // and joined in the pulse term sum.
    always_ff @(posedge clk) begin
      interp                 <= group[4].interp;
      lane_diff[lane]        <= DIFF_W'(high) - DIFF_W'(low);
      lane_low_5[lane]       <= low;
      lane_interp_high[lane] <= INTERP_PART_W'(lane_diff[lane])
                                * $signed({1'b0, interp[FRACTION_W-1:FRACTION_HALF]});
      lane_interp_low[lane]  <= INTERP_PART_W'(lane_diff[lane])
                                * $signed({1'b0, interp[FRACTION_HALF-1:0]});
      lane_low_6[lane]       <= lane_low_5[lane];
    end

    // Constellation point
    assign octant = group[6].octant[lane*3 +: 3];

    always_comb begin
      case (octant)
        3'd0:    {point_re, point_im} = {FULL, ZERO};
        3'd1:    {point_re, point_im} = {DIAGONAL, DIAGONAL};
        3'd2:    {point_re, point_im} = {ZERO, FULL};
        3'd3:    {point_re, point_im} = {-DIAGONAL, DIAGONAL};
        3'd4:    {point_re, point_im} = {-FULL, ZERO};
        3'd5:    {point_re, point_im} = {-DIAGONAL, -DIAGONAL};
        3'd6:    {point_re, point_im} = {ZERO, -FULL};
        default: {point_re, point_im} = {DIAGONAL, -DIAGONAL};
      endcase
    end

    // The pulse entry enters the sum at the weight of the fraction, so the
    // rounded term is the upper TX_PULSE_W bits of a single sum
    always_ff @(posedge clk) begin
      lane_term[lane] <= TX_PULSE_W'(((TERM_SUM_W'(lane_interp_high[lane]) <<< FRACTION_HALF)
                                      + TERM_SUM_W'(lane_interp_low[lane])
                                      + TERM_SUM_W'(1 << (FRACTION_W - 1))
                                      + (TERM_SUM_W'(lane_low_6[lane]) <<< FRACTION_W)) >>> FRACTION_W);
      lane_re[lane]   <= group[6].live[lane] ? point_re : '0;
      lane_im[lane]   <= group[6].live[lane] ? point_im : '0;
    end

    // Complex-by-real product, split at bit SPLIT_W of the point. The full
    // product missed the clock in synthesis, so the two partial products are
    // registered here and joined in the pair sums.
    always_ff @(posedge clk) begin
      high_re[lane] <= HIGH_W'($signed(lane_re[lane][TX_POINT_W-1:SPLIT_W])) * HIGH_W'(lane_term[lane]);
      high_im[lane] <= HIGH_W'($signed(lane_im[lane][TX_POINT_W-1:SPLIT_W])) * HIGH_W'(lane_term[lane]);
      low_re[lane]  <= LOW_W'($signed({1'b0, lane_re[lane][SPLIT_W-1:0]})) * LOW_W'(lane_term[lane]);
      low_im[lane]  <= LOW_W'($signed({1'b0, lane_im[lane][SPLIT_W-1:0]})) * LOW_W'(lane_term[lane]);
    end
  end

  // ===========================================================================
  // Lane sums and sample accumulation
  // ===========================================================================

  logic signed [PAIR_W-1:0] pair_re [2];
  logic signed [PAIR_W-1:0] pair_im [2];
  logic signed [QUAD_W-1:0] quad_re;
  logic signed [QUAD_W-1:0] quad_im;
  logic signed [QUAD_W-1:0] first_re;
  logic signed [QUAD_W-1:0] first_im;
  logic signed [SUM_W-1:0]  sum_re;
  logic signed [SUM_W-1:0]  sum_im;

  always_ff @(posedge clk) begin
    for (int pair = 0; pair < 2; pair++) begin
      pair_re[pair] <= ((PAIR_W'(high_re[2*pair]) + PAIR_W'(high_re[2*pair+1])) <<< SPLIT_W)
                       + PAIR_W'(low_re[2*pair]) + PAIR_W'(low_re[2*pair+1]);
      pair_im[pair] <= ((PAIR_W'(high_im[2*pair]) + PAIR_W'(high_im[2*pair+1])) <<< SPLIT_W)
                       + PAIR_W'(low_im[2*pair]) + PAIR_W'(low_im[2*pair+1]);
    end
    quad_re <= QUAD_W'(pair_re[0]) + QUAD_W'(pair_re[1]);
    quad_im <= QUAD_W'(pair_im[0]) + QUAD_W'(pair_im[1]);
    if (!group[10].half) begin
      first_re <= quad_re;
      first_im <= quad_im;
    end
    sum_re <= SUM_W'(first_re) + SUM_W'(quad_re);
    sum_im <= SUM_W'(first_im) + SUM_W'(quad_im);
  end

  // ===========================================================================
  // Shaper output, gain and mix
  // ===========================================================================

  logic signed [TX_MOD_W-1:0]    shaped_re;
  logic signed [TX_MOD_W-1:0]    shaped_im;
  logic signed [GAIN_PART_W-1:0] gain_high_re;
  logic signed [GAIN_PART_W-1:0] gain_high_im;
  logic signed [GAIN_PART_W-1:0] gain_low_re;
  logic signed [GAIN_PART_W-1:0] gain_low_im;
  logic signed [GAINED_W-1:0]    gained_re;
  logic signed [GAINED_W-1:0]    gained_im;
  logic signed [SINCOS_W-1:0]    sine;
  logic signed [SINCOS_W-1:0]    cosine;
  logic signed [MIX_PART_W-1:0]  re_cos_high;
  logic signed [MIX_PART_W-1:0]  re_cos_low;
  logic signed [MIX_PART_W-1:0]  im_sin_high;
  logic signed [MIX_PART_W-1:0]  im_sin_low;
  logic signed [MIX_PART_W-1:0]  im_cos_high;
  logic signed [MIX_PART_W-1:0]  im_cos_low;
  logic signed [MIX_PART_W-1:0]  re_sin_high;
  logic signed [MIX_PART_W-1:0]  re_sin_low;
  logic signed [MIX_SUM_W-1:0]   mixed_re;
  logic signed [MIX_SUM_W-1:0]   mixed_im;
  logic signed [TX_MOD_W-1:0]    sample_re;
  logic signed [TX_MOD_W-1:0]    sample_im;

  // Product operands, one copy for each product that reads them. The gain
  // copies are indexed by the part they scale, the level copies by the carrier
  // term (0 for cosine) and the carrier copies by the level part (0 for real).
  // The copies must stay apart in synthesis, because a shared register missed
  // the clock on its fan-out.
  (* keep *) logic [TX_GAIN_W-1:0]       gain_copy   [2];
  (* keep *) logic signed [TX_MOD_W-1:0] level_re    [2];
  (* keep *) logic signed [TX_MOD_W-1:0] level_im    [2];
  (* keep *) logic signed [SINCOS_W-1:0] cosine_copy [2];
  (* keep *) logic signed [SINCOS_W-1:0] sine_copy   [2];

  // Operand halves, the lower ones unsigned
  logic signed [GAIN_HALF:0]              gain_high   [2];
  logic signed [GAIN_HALF:0]              gain_low    [2];
  logic signed [SINCOS_W-SINCOS_HALF-1:0] cosine_high [2];
  logic signed [SINCOS_HALF:0]            cosine_low  [2];
  logic signed [SINCOS_W-SINCOS_HALF-1:0] sine_high   [2];
  logic signed [SINCOS_HALF:0]            sine_low    [2];

  for (genvar part = 0; part < 2; part++) begin : g_half
    assign gain_high[part]   = $signed({1'b0, gain_copy[part][TX_GAIN_W-1:GAIN_HALF]});
    assign gain_low[part]    = $signed({1'b0, gain_copy[part][GAIN_HALF-1:0]});
    assign cosine_high[part] = cosine_copy[part][SINCOS_W-1:SINCOS_HALF];
    assign cosine_low[part]  = $signed({1'b0, cosine_copy[part][SINCOS_HALF-1:0]});
    assign sine_high[part]   = sine_copy[part][SINCOS_W-1:SINCOS_HALF];
    assign sine_low[part]    = $signed({1'b0, sine_copy[part][SINCOS_HALF-1:0]});
  end

  // The gain and mix products missed the clock in synthesis whole, so each is
  // registered as two partial products. The gain halves are joined in a stage
  // of their own and the mix halves in the mix sums.
  always_ff @(posedge clk) begin
    shaped_re    <= requantize(RQ_W'(sum_re), TX_SHAPE_SHIFT);
    shaped_im    <= requantize(RQ_W'(sum_im), TX_SHAPE_SHIFT);
    gain_copy    <= '{default: group[11].gain};

    gain_high_re <= GAIN_PART_W'(shaped_re) * GAIN_PART_W'(gain_high[0]);
    gain_high_im <= GAIN_PART_W'(shaped_im) * GAIN_PART_W'(gain_high[1]);
    gain_low_re  <= GAIN_PART_W'(shaped_re) * GAIN_PART_W'(gain_low[0]);
    gain_low_im  <= GAIN_PART_W'(shaped_im) * GAIN_PART_W'(gain_low[1]);
    gained_re    <= (GAINED_W'(gain_high_re) <<< GAIN_HALF) + GAINED_W'(gain_low_re);
    gained_im    <= (GAINED_W'(gain_high_im) <<< GAIN_HALF) + GAINED_W'(gain_low_im);
    level_re     <= '{default: requantize(RQ_W'(gained_re), TX_GAIN_SHIFT)};
    level_im     <= '{default: requantize(RQ_W'(gained_im), TX_GAIN_SHIFT)};
    cosine_copy  <= '{default: cosine};
    sine_copy    <= '{default: sine};

    re_cos_high  <= MIX_PART_W'(level_re[0]) * MIX_PART_W'(cosine_high[0]);
    re_cos_low   <= MIX_PART_W'(level_re[0]) * MIX_PART_W'(cosine_low[0]);
    im_cos_high  <= MIX_PART_W'(level_im[0]) * MIX_PART_W'(cosine_high[1]);
    im_cos_low   <= MIX_PART_W'(level_im[0]) * MIX_PART_W'(cosine_low[1]);
    im_sin_high  <= MIX_PART_W'(level_im[1]) * MIX_PART_W'(sine_high[1]);
    im_sin_low   <= MIX_PART_W'(level_im[1]) * MIX_PART_W'(sine_low[1]);
    re_sin_high  <= MIX_PART_W'(level_re[1]) * MIX_PART_W'(sine_high[0]);
    re_sin_low   <= MIX_PART_W'(level_re[1]) * MIX_PART_W'(sine_low[0]);
    mixed_re     <= ((MIX_SUM_W'(re_cos_high) - MIX_SUM_W'(im_sin_high)) <<< SINCOS_HALF)
                    + MIX_SUM_W'(re_cos_low) - MIX_SUM_W'(im_sin_low);
    mixed_im     <= ((MIX_SUM_W'(im_cos_high) + MIX_SUM_W'(re_sin_high)) <<< SINCOS_HALF)
                    + MIX_SUM_W'(im_cos_low) + MIX_SUM_W'(re_sin_low);
    sample_re    <= requantize(RQ_W'(mixed_re), TX_MIX_SHIFT);
    sample_im    <= requantize(RQ_W'(mixed_im), TX_MIX_SHIFT);
  end

  // The phase enters in stage 7, so sine and cosine are copied in stage 14 and
  // meet the level in stage 15
  gdc_tx_mod_sincos u_sincos (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (group_valid[14 - TX_SINCOS_LATENCY]),
    .phase (group[14 - TX_SINCOS_LATENCY].phase),
    .sin   (sine),
    .cos   (cosine)
  );

  // ===========================================================================
  // Block buffer and output
  // ===========================================================================

  localparam int BUFFER_W = 2 * TX_MOD_W;
  localparam int POINT_W  = $clog2(TX_JOB_POINTS);

  logic                   read_busy;
  logic [POINT_W-1:0]     read_point;
  logic                   read_sample;
  logic [BUFFER_W-1:0]    buffer_data;
  logic [TX_CHAN_TAG_W-1:0] out_tag;
  logic [LATENCY-1:0]     point_valid;
  logic [LATENCY-1:0]     point_sample;
  logic [POINT_W-1:0]     point_index [LATENCY];
  logic [TX_CHAN_TAG_W-1:0] point_tag [LATENCY];

  assign read_sample = read_busy && (read_point >= POINT_W'(TX_JOB_FIRST))
                       && (read_point < POINT_W'(TX_JOB_FIRST + TX_JOB_SAMPLES));

  gdc_ram_1r1w #(
    .DEPTH (TX_JOB_SAMPLES),
    .WIDTH (BUFFER_W),
    .MACRO ("64x64")
  ) u_buffer (
    .clk           (clk),
    .write_enable  (group_valid[GROUP_STAGES] && group[GROUP_STAGES].half),
    .write_address (group[GROUP_STAGES].sample),
    .write_data    ({sample_im, sample_re}),
    .read_enable   (read_sample),
    .read_address  (SAMPLE_W'(read_point - POINT_W'(TX_JOB_FIRST))),
    .read_data     (buffer_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_busy   <= 1'b0;
      read_point  <= '0;
      point_valid <= '0;
    end else begin
      if (busy && job_clock == CLOCK_W'(READ_START)) begin
        read_busy  <= 1'b1;
        read_point <= '0;
      end else if (read_busy) begin
        read_busy  <= (read_point != POINT_W'(TX_JOB_POINTS - 1));
        read_point <= read_point + 1'b1;
      end
      point_valid <= {point_valid[LATENCY-2:0], read_busy};
    end
  end

  always_ff @(posedge clk) begin
    if (busy && job_clock == CLOCK_W'(READ_START)) begin
      out_tag <= job_tag;
    end
    point_sample   <= {point_sample[LATENCY-2:0], read_sample};
    point_index[0] <= read_point;
    point_tag[0]   <= out_tag;
    for (int stage = 1; stage < LATENCY; stage++) begin
      point_index[stage] <= point_index[stage-1];
      point_tag[stage]   <= point_tag[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid <= 1'b0;
    end else begin
      out.valid <= point_valid[LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    out.re    <= point_sample[LATENCY-1] ? buffer_data[TX_MOD_W-1:0] : '0;
    out.im    <= point_sample[LATENCY-1] ? buffer_data[BUFFER_W-1:TX_MOD_W] : '0;
    out.index <= point_index[LATENCY-1];
    out.first <= (point_index[LATENCY-1] == '0);
    out.last  <= (point_index[LATENCY-1] == POINT_W'(TX_JOB_POINTS - 1));
    out.tag   <= point_tag[LATENCY-1];
  end

endmodule
