// =============================================================================
// gdc_condition.sv : channel NCO mix and half-band decimation
// =============================================================================

module gdc_condition
  import gdc_pkg::*;
  import gdc_halfband_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,
  gdc_stream_if.sink   mf,
  gdc_ctx_if.client    ctx,
  gdc_stream_if.source out
);

  localparam int MF_INDEX_W      = $clog2(FFT128_POINTS);
  localparam int OUT_INDEX_W     = $clog2(MF_SAMPLES);
  localparam int MIX_PRODUCT_W   = MF_W + SINCOS_W;
  localparam int MIX_SUM_W       = MIX_PRODUCT_W + 1;
  localparam int LOWER_W         = MF_W / 2;
  localparam int UPPER_W         = MF_W - LOWER_W;
  localparam int LOWER_PRODUCT_W = LOWER_W + 1 + SINCOS_W;
  localparam int UPPER_PRODUCT_W = UPPER_W + SINCOS_W;
  localparam int PHASE_BEAT      = 0;
  localparam int STAGE1_BEAT     = 1;
  localparam int STAGE2_BEAT     = STAGE1_BEAT + HISTORY_BEATS;
  localparam int STORE_BEAT_W    = $clog2(COND_CTX_BEATS);
  localparam int HISTORY_BEAT_W  = $clog2(HISTORY_BEATS);

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic                        in_valid;
  logic signed [MF_W-1:0]      in_re;
  logic signed [MF_W-1:0]      in_im;
  logic [MF_INDEX_W-1:0]       in_index;
  logic                        in_first;
  logic                        in_last;
  job_desc_t                   in_desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= mf.valid;
    end
  end

  always_ff @(posedge clk) begin
    in_re    <= mf.re;
    in_im    <= mf.im;
    in_index <= mf.index;
    in_first <= mf.first;
    in_last  <= mf.last;
    in_desc  <= mf.tag;
  end

  // ===========================================================================
  // Job start
  // ===========================================================================

  logic                   job_start;
  logic                   job_end;
  logic                   keep;
  job_desc_t              job;
  logic [NCO_PHASE_W-1:0] increment;
  logic [HALFBANDS_W-1:0] stages;

  assign job_start = in_valid && in_first;
  assign job_end   = in_valid && in_last;
  assign keep      = in_valid
                  && (in_index >= MF_INDEX_W'(MF_FIRST))
                  && (in_index < MF_INDEX_W'(MF_FIRST + MF_SAMPLES));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job <= '0;
    end else if (job_start) begin
      job <= in_desc;
    end
  end

  always_ff @(posedge clk) begin
    if (job_start) begin
      increment <= NCO_PHASE_W'($signed(in_desc.fine_freq)) << FINE_FREQ_SHIFT;
    end
  end

  assign stages = (job.halfbands > HALFBANDS_W'(HALFBAND_STAGES)) ? HALFBANDS_W'(HALFBAND_STAGES)
                                                                 : job.halfbands;

  // ===========================================================================
  // Context load
  // ===========================================================================

  logic                      restart_clear;
  logic                      load_phase;
  logic                      load_stage1;
  logic                      load_stage2;
  logic [HISTORY_BEAT_W-1:0] stage1_beat;
  logic [HISTORY_BEAT_W-1:0] stage2_beat;

  assign restart_clear = job_start && in_desc.restart;

  assign ctx.load_req     = job_start && !in_desc.restart;
  assign ctx.load_channel = in_desc.channel;

  assign load_phase  = rst_n && ctx.load_valid && (ctx.load_index == CTX_BEAT_INDEX_W'(PHASE_BEAT));
  assign load_stage1 = rst_n && ctx.load_valid
                    && (ctx.load_index >= CTX_BEAT_INDEX_W'(STAGE1_BEAT))
                    && (ctx.load_index < CTX_BEAT_INDEX_W'(STAGE2_BEAT));
  assign load_stage2 = rst_n && ctx.load_valid
                    && (ctx.load_index >= CTX_BEAT_INDEX_W'(STAGE2_BEAT))
                    && (ctx.load_index < CTX_BEAT_INDEX_W'(STAGE2_BEAT + HISTORY_BEATS));
  assign stage1_beat = HISTORY_BEAT_W'(ctx.load_index - CTX_BEAT_INDEX_W'(STAGE1_BEAT));
  assign stage2_beat = HISTORY_BEAT_W'(ctx.load_index - CTX_BEAT_INDEX_W'(STAGE2_BEAT));

  // ===========================================================================
  // Phase accumulator
  // ===========================================================================

  logic [NCO_PHASE_W-1:0] phase;

  // Reset, since the sine table decodes the phase in every clock, idle or not
  always_ff @(posedge clk) begin
    if (!rst_n || restart_clear) begin
      phase <= '0;
    end else if (load_phase) begin
      phase <= ctx.load_data[NCO_PHASE_W-1:0];
    end else if (keep) begin
      phase <= phase + increment;
    end
  end

  // ===========================================================================
  // Sine and cosine
  // ===========================================================================

  logic signed [SINCOS_W-1:0] sine;
  logic signed [SINCOS_W-1:0] cosine;
  logic                       delay_valid [SINCOS_LATENCY];
  logic signed [MF_W-1:0]     delay_re [SINCOS_LATENCY];
  logic signed [MF_W-1:0]     delay_im [SINCOS_LATENCY];

  gdc_sincos u_sincos (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (keep),
    .phase (phase),
    .sin   (sine),
    .cos   (cosine)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < SINCOS_LATENCY; stage++) begin
        delay_valid[stage] <= 1'b0;
      end
    end else begin
      delay_valid[0] <= keep;
      for (int stage = 1; stage < SINCOS_LATENCY; stage++) begin
        delay_valid[stage] <= delay_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    delay_re[0] <= in_re;
    delay_im[0] <= in_im;
    for (int stage = 1; stage < SINCOS_LATENCY; stage++) begin
      delay_re[stage] <= delay_re[stage-1];
      delay_im[stage] <= delay_im[stage-1];
    end
  end

  // ===========================================================================
  // Mix by exp(-j phase)
  // ===========================================================================

  logic                              product_valid;
  logic signed [UPPER_W-1:0]         upper_re;
  logic signed [UPPER_W-1:0]         upper_im;
  logic signed [LOWER_W:0]           lower_re;
  logic signed [LOWER_W:0]           lower_im;
  logic signed [UPPER_PRODUCT_W-1:0] upper_re_cos;
  logic signed [UPPER_PRODUCT_W-1:0] upper_im_sin;
  logic signed [UPPER_PRODUCT_W-1:0] upper_im_cos;
  logic signed [UPPER_PRODUCT_W-1:0] upper_re_sin;
  logic signed [LOWER_PRODUCT_W-1:0] lower_re_cos;
  logic signed [LOWER_PRODUCT_W-1:0] lower_im_sin;
  logic signed [LOWER_PRODUCT_W-1:0] lower_im_cos;
  logic signed [LOWER_PRODUCT_W-1:0] lower_re_sin;
  logic                              partial_valid;
  logic signed [UPPER_PRODUCT_W:0]   upper_sum_re;
  logic signed [UPPER_PRODUCT_W:0]   upper_sum_im;
  logic signed [LOWER_PRODUCT_W:0]   lower_sum_re;
  logic signed [LOWER_PRODUCT_W:0]   lower_sum_im;
  logic                              sum_valid;
  logic signed [MIX_SUM_W-1:0]       sum_re;
  logic signed [MIX_SUM_W-1:0]       sum_im;
  logic                              mix_valid;
  logic signed [COND_W-1:0]          mix_re;
  logic signed [COND_W-1:0]          mix_im;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      partial_valid <= 1'b0;
      sum_valid     <= 1'b0;
    end else begin
      product_valid <= delay_valid[SINCOS_LATENCY-1];
      partial_valid <= product_valid;
      sum_valid     <= partial_valid;
    end
  end

  // Each sample is split into a signed upper and an unsigned lower half, so
  // that no multiplier is wider than UPPER_W + 1 by SINCOS_W
  assign upper_re = delay_re[SINCOS_LATENCY-1][MF_W-1:LOWER_W];
  assign upper_im = delay_im[SINCOS_LATENCY-1][MF_W-1:LOWER_W];
  assign lower_re = $signed({1'b0, delay_re[SINCOS_LATENCY-1][LOWER_W-1:0]});
  assign lower_im = $signed({1'b0, delay_im[SINCOS_LATENCY-1][LOWER_W-1:0]});

  // Partial products
  always_ff @(posedge clk) begin
    upper_re_cos <= upper_re * cosine;
    upper_im_sin <= upper_im * sine;
    upper_im_cos <= upper_im * cosine;
    upper_re_sin <= upper_re * sine;
    lower_re_cos <= lower_re * cosine;
    lower_im_sin <= lower_im * sine;
    lower_im_cos <= lower_im * cosine;
    lower_re_sin <= lower_re * sine;
  end

  // Partial sums
  always_ff @(posedge clk) begin
    upper_sum_re <= (UPPER_PRODUCT_W + 1)'(upper_re_cos) + (UPPER_PRODUCT_W + 1)'(upper_im_sin);
    upper_sum_im <= (UPPER_PRODUCT_W + 1)'(upper_im_cos) - (UPPER_PRODUCT_W + 1)'(upper_re_sin);
    lower_sum_re <= (LOWER_PRODUCT_W + 1)'(lower_re_cos) + (LOWER_PRODUCT_W + 1)'(lower_im_sin);
    lower_sum_im <= (LOWER_PRODUCT_W + 1)'(lower_im_cos) - (LOWER_PRODUCT_W + 1)'(lower_re_sin);
  end

  // Recombined sums
  always_ff @(posedge clk) begin
    sum_re <= (MIX_SUM_W'(upper_sum_re) <<< LOWER_W) + MIX_SUM_W'(lower_sum_re);
    sum_im <= (MIX_SUM_W'(upper_sum_im) <<< LOWER_W) + MIX_SUM_W'(lower_sum_im);
  end

  gdc_requantize #(
    .IN_W  (MIX_SUM_W),
    .SHIFT (MIX_SHIFT),
    .OUT_W (COND_W)
  ) u_mix_round (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (sum_valid),
    .in_re     (sum_re),
    .in_im     (sum_im),
    .out_valid (mix_valid),
    .out_re    (mix_re),
    .out_im    (mix_im)
  );

  // ===========================================================================
  // Half-band stages
  // ===========================================================================

  logic                     stage1_valid;
  logic signed [COND_W-1:0] stage1_re;
  logic signed [COND_W-1:0] stage1_im;
  logic [HISTORY_W-1:0]     stage1_history;
  logic                     stage2_valid;
  logic signed [COND_W-1:0] stage2_re;
  logic signed [COND_W-1:0] stage2_im;
  logic [HISTORY_W-1:0]     stage2_history;

  gdc_halfband #(
    .PHASES (2)
  ) u_stage1 (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (restart_clear),
    .load_valid (load_stage1),
    .load_beat  (stage1_beat),
    .load_data  (ctx.load_data),
    .history    (stage1_history),
    .in_valid   (mix_valid && (stages != '0)),
    .in_re      (mix_re),
    .in_im      (mix_im),
    .out_valid  (stage1_valid),
    .out_re     (stage1_re),
    .out_im     (stage1_im)
  );

  gdc_halfband #(
    .PHASES (3)
  ) u_stage2 (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (restart_clear),
    .load_valid (load_stage2),
    .load_beat  (stage2_beat),
    .load_data  (ctx.load_data),
    .history    (stage2_history),
    .in_valid   (stage1_valid && (stages == HALFBANDS_W'(HALFBAND_STAGES))),
    .in_re      (stage1_re),
    .in_im      (stage1_im),
    .out_valid  (stage2_valid),
    .out_re     (stage2_re),
    .out_im     (stage2_im)
  );

  // ===========================================================================
  // Output
  // ===========================================================================

  logic                     result_valid;
  logic signed [COND_W-1:0] result_re;
  logic signed [COND_W-1:0] result_im;
  logic [OUT_INDEX_W-1:0]   result_count;
  logic [OUT_INDEX_W-1:0]   result_final;

  always_comb begin
    unique case (stages)
      HALFBANDS_W'(0): begin
        result_valid = mix_valid;
        result_re    = mix_re;
        result_im    = mix_im;
        result_final = OUT_INDEX_W'(MF_SAMPLES - 1);
      end
      HALFBANDS_W'(1): begin
        result_valid = stage1_valid;
        result_re    = stage1_re;
        result_im    = stage1_im;
        result_final = OUT_INDEX_W'(MF_SAMPLES / 2 - 1);
      end
      default: begin
        result_valid = stage2_valid;
        result_re    = stage2_re;
        result_im    = stage2_im;
        result_final = OUT_INDEX_W'(MF_SAMPLES / 4 - 1);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_count <= '0;
    end else if (job_start) begin
      result_count <= '0;
    end else if (result_valid) begin
      result_count <= result_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid <= 1'b0;
    end else begin
      out.valid <= result_valid;
    end
  end

  always_ff @(posedge clk) begin
    out.re    <= result_re;
    out.im    <= result_im;
    out.index <= result_count;
    out.first <= (result_count == '0);
    out.last  <= (result_count == result_final);
    out.tag   <= job;
  end

  // ===========================================================================
  // Context store
  // ===========================================================================

  logic [NCO_PHASE_W-1:0]  store_phase;
  logic [HISTORY_W-1:0]    store_stage1;
  logic [HISTORY_W-1:0]    store_stage2;
  logic                    store_pending;
  logic [STORE_BEAT_W-1:0] store_beat;
  logic [CHANNEL_W-1:0]    store_channel;

  always_ff @(posedge clk) begin
    if (job_end) begin
      store_phase   <= phase;
      store_stage1  <= stage1_history;
      store_stage2  <= stage2_history;
      store_channel <= job.channel;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_pending <= 1'b0;
      store_beat    <= '0;
    end else if (job_end) begin
      store_pending <= 1'b1;
      store_beat    <= '0;
    end else if (store_pending && ctx.store_ready) begin
      store_pending <= (store_beat != STORE_BEAT_W'(COND_CTX_BEATS - 1));
      store_beat    <= store_beat + 1'b1;
    end
  end

  // Each beat is compared with a constant, so every slice stays inside the
  // history for any value of store_beat
  always_comb begin
    ctx.store_data = '0;
    if (store_beat == STORE_BEAT_W'(PHASE_BEAT)) begin
      ctx.store_data[NCO_PHASE_W-1:0] = store_phase;
    end
    for (int beat = 0; beat < HISTORY_BEATS; beat++) begin
      if (store_beat == STORE_BEAT_W'(STAGE1_BEAT + beat)) begin
        ctx.store_data = store_stage1[beat*CTX_BEAT_W +: CTX_BEAT_W];
      end
      if (store_beat == STORE_BEAT_W'(STAGE2_BEAT + beat)) begin
        ctx.store_data = store_stage2[beat*CTX_BEAT_W +: CTX_BEAT_W];
      end
    end
  end

  assign ctx.store_valid   = store_pending;
  assign ctx.store_channel = store_channel;
  assign ctx.store_index   = CTX_BEAT_INDEX_W'(store_beat);

endmodule
