// =============================================================================
// gdc_tx_pfb.sv : polyphase synthesis bank and output FIFO
// =============================================================================

module gdc_tx_pfb
  import gdc_tx_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  run,
  input  logic [TX_SCALE_W-1:0] out_scale,

  gdc_tx_timeline_if.bank       timeline,
  gdc_stream_if.sink            subband_in,
  gdc_access_if.completer       coef_access,

  output logic                  m_axis_tvalid,
  input  logic                  m_axis_tready,
  output logic [31:0]           m_axis_tdata,
  output logic [0:0]            m_axis_tuser,

  output logic                  clip_pulse,
  output logic                  clip_flag,
  input  logic                  clip_clear,
  output logic                  underflow_pulse,
  output logic                  underflow_flag,
  input  logic                  underflow_clear,
  gdc_event_if.source           event_out
);

  import gdc_pkg::FRAME_NUMBER_W;
  import gdc_pkg::RAM_READ_LATENCY;
  import gdc_pkg::event_type_e;

  // ===========================================================================
  // Structure
  // ===========================================================================

  // The history keeps two slots beyond the 24 that a MAC pass reads, for the
  // transforms of the two PFB frames ticked after the pass's own
  localparam int SLOTS        = TX_BANK_HISTORY + 2;
  localparam int SLOT_W       = $clog2(SLOTS);
  localparam int BIN_W        = $clog2(TX_BANK_BRANCHES);
  localparam int TAP_W        = $clog2(TX_BANK_PRODUCTS);
  localparam int PAIR_OUTPUTS = 2 * TX_BANK_LANES;
  localparam int PAIR_W       = $clog2(PAIR_OUTPUTS);
  localparam int GROUPS       = TX_BANK_OUTPUTS / PAIR_OUTPUTS;
  localparam int GROUP_W      = $clog2(GROUPS);
  localparam int ROUND_W      = TX_BANK_ACC_W + 1;
  localparam int SHIFTED_W    = ROUND_W - TX_BANK_SHIFT;
  localparam int SCALED_W     = TX_BANK_W + TX_SCALE_W + 1;
  localparam int SCALE_RND_W  = SCALED_W + 1;
  localparam int BANK_LOW_W   = TX_BANK_W / 2;
  localparam int SCALE_PART_W = TX_BANK_W - BANK_LOW_W + TX_SCALE_W + 1;
  localparam int OUT_RAW_W    = SCALE_RND_W - TX_SCALE_SHIFT;
  localparam int FRAMES_AHEAD = 2;
  localparam int OPEN_W       = 2;
  localparam int FRAME_IDS    = 4;
  localparam int FRAME_ID_W   = $clog2(FRAME_IDS);
  localparam int SPACING_W    = $clog2(TX_PFB_FRAME_CLOCKS);
  localparam int LEVEL_W      = $clog2(TX_OUT_FIFO_DEPTH + 1);
  localparam int MAC_DELAY    = RAM_READ_LATENCY + 4;
  localparam int SAMPLE_W     = 2 * TX_OUT_W + 1;
  localparam int OUT_BUFFER   = 8;

  localparam logic signed [ROUND_W-1:0]     BANK_HALF   = ROUND_W'(1) <<< (TX_BANK_SHIFT - 1);
  localparam logic signed [SCALE_RND_W-1:0] SCALE_HALF  = SCALE_RND_W'(1) <<< (TX_SCALE_SHIFT - 1);
  localparam logic signed [SHIFTED_W-1:0]   BANK_TOP    = SHIFTED_W'((1 << (TX_BANK_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0]   BANK_BOTTOM = -BANK_TOP - 1;
  localparam logic signed [OUT_RAW_W-1:0]   OUT_TOP     = OUT_RAW_W'((1 << (TX_OUT_W - 1)) - 1);
  localparam logic signed [OUT_RAW_W-1:0]   OUT_BOTTOM  = -OUT_TOP - 1;

  if (subband_in.W != TX_SUB_W) begin : g_bad_subband_width
    $error("gdc_tx_pfb: sub-band stream width %0d differs from TX_SUB_W", subband_in.W);
  end

  typedef struct packed {
    logic valid;
    logic first;
  } lane_ctrl_t;

  typedef struct packed {
    logic                  valid;
    logic                  capture;
    logic                  frame_end;
    logic [FRAME_ID_W-1:0] frame_id;
  } capture_ctrl_t;

  // ===========================================================================
  // Run control and timeline
  // ===========================================================================

  logic                        active;
  logic                        stopped;
  logic                        restart;
  logic                        drained;
  logic                        tick;
  logic                        room;
  logic                        lanes_free;
  logic                        stream_open;
  logic [SPACING_W-1:0]        spacing;
  logic [OPEN_W-1:0]           open_frames;
  logic [TX_PFB_FRAME_W-1:0]   next_pfb_frame;
  logic [FRAME_NUMBER_W-1:0]   next_frame;
  logic [LEVEL_W-1:0]          level;
  logic [TX_SCALE_W-1:0]       frame_scale [FRAME_IDS];
  logic                        frame_end;
  logic                        out_fire;

  assign room       = level <= LEVEL_W'(TX_OUT_FIFO_DEPTH - TX_BANK_OUTPUTS);
  assign lanes_free = open_frames <= OPEN_W'(FRAMES_AHEAD);

  // One sub-band stream is outstanding at a time, so the sender never sees
  // a tick before it has sent the previous frame's last sample. Ticks are
  // also held one MAC pass apart, so the read position of the sub-band
  // buffer never runs ahead of the MAC passes in a burst.
  assign tick = active && run && room && lanes_free && !stream_open
                && (spacing == '0);

  gdc_run_control u_run (
    .clk     (clk),
    .rst_n   (rst_n),
    .run     (run),
    .drained (drained),
    .restart (restart),
    .active  (active),
    .stopped (stopped)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      spacing <= '0;
    end else if (tick) begin
      spacing <= SPACING_W'(TX_PFB_FRAME_CLOCKS - 1);
    end else if (spacing != '0) begin
      spacing <= spacing - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      next_pfb_frame <= '0;
      next_frame     <= '0;
    end else if (tick) begin
      next_pfb_frame <= next_pfb_frame + 1'b1;
      if (next_pfb_frame == '1) begin
        next_frame <= next_frame + 1'b1;
      end
    end
  end

  // OUT_SCALE applies from the next PFB frame started, so each open PFB frame
  // keeps the value seen at its tick
  always_ff @(posedge clk) begin
    if (tick) begin
      frame_scale[next_pfb_frame[FRAME_ID_W-1:0]] <= out_scale;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeline.tick      <= 1'b0;
      timeline.pfb_frame <= '0;
      timeline.frame     <= '0;
    end else begin
      timeline.tick <= tick;
      if (tick) begin
        timeline.pfb_frame <= next_pfb_frame;
        timeline.frame     <= next_frame;
      end
    end
  end

  assign timeline.running = active;

  // Frames ticked whose MAC pass has not finished reading
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_frames <= '0;
    end else begin
      open_frames <= open_frames + OPEN_W'(tick) - OPEN_W'(frame_end);
    end
  end

  // FIFO level, counting the samples of every ticked frame as held
  assign out_fire = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level <= '0;
    end else begin
      level <= level + (tick ? LEVEL_W'(TX_BANK_OUTPUTS) : '0) - LEVEL_W'(out_fire);
    end
  end

  // ===========================================================================
  // Sub-band transform
  // ===========================================================================

  logic              fft_written;
  logic              history_busy;
  logic [SLOT_W-1:0] write_slot;

  gdc_stream_if #(
    .W       (TX_SUB_W),
    .INDEX_W (BIN_W),
    .TAG_W   (1)
  ) fft_in (
    .clk (clk)
  );

  gdc_stream_if #(
    .W       (TX_HIST_W),
    .INDEX_W (BIN_W),
    .TAG_W   (1)
  ) fft_out (
    .clk (clk)
  );

  // Samples outside an expected stream are not taken
  assign fft_in.valid = subband_in.valid && stream_open;
  assign fft_in.re    = subband_in.re;
  assign fft_in.im    = subband_in.im;
  assign fft_in.index = BIN_W'(subband_in.index);
  assign fft_in.first = subband_in.first;
  assign fft_in.last  = subband_in.last;
  assign fft_in.tag   = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_open <= 1'b0;
    end else if (tick) begin
      stream_open <= 1'b1;
    end else if (fft_in.valid && fft_in.last) begin
      stream_open <= 1'b0;
    end
  end

  gdc_fft #(
    .POINTS        (TX_BANK_BRANCHES),
    .INVERSE       (1'b1),
    .W_IN          (TX_SUB_W),
    .W             (TX_FFT256_W),
    .W_OUT         (TX_HIST_W),
    .OUT_SHIFT     (TX_HIST_SHIFT),
    .SHIFTS        (32'(TX_FFT256_SHIFTS)),
    .NATURAL_ORDER (1'b1),
    .TAG_W         (1),
    .ROUND_EVEN    (TX_FFT_EVEN),
    .PIPELINE      (1'b1)
  ) u_fft (
    .clk   (clk),
    .rst_n (rst_n),
    .in    (fft_in),
    .out   (fft_out)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      write_slot <= '0;
    end else if (fft_out.valid && fft_out.last) begin
      write_slot <= (write_slot == SLOT_W'(SLOTS - 1)) ? '0 : write_slot + 1'b1;
    end
  end

  // ===========================================================================
  // MAC sequencer
  // ===========================================================================

  logic [1:0]            ready_frames;
  logic                  frame_start;
  logic                  issuing;
  logic                  phase;
  logic [TAP_W-1:0]      tap;
  logic [GROUP_W-1:0]    group;
  logic [SLOT_W-1:0]     base_slot;
  logic [SLOT_W-1:0]     read_slot;
  logic [SLOT_W-1:0]     next_base_slot;
  logic [FRAME_ID_W-1:0] pass_id;
  logic [FRAME_ID_W-1:0] next_pass_id;
  logic                  group_end;
  lane_ctrl_t            issue_lane;
  capture_ctrl_t         issue_capture;

  assign group_end   = issuing && phase && (tap == TAP_W'(TX_BANK_PRODUCTS - 1));
  assign frame_end   = group_end && (group == GROUP_W'(GROUPS - 1));
  assign frame_start = (ready_frames != '0) && (!issuing || frame_end);

  // Transforms in the history whose MAC pass has not started
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      ready_frames <= '0;
    end else begin
      ready_frames <= ready_frames + 2'(fft_written) - 2'(frame_start);
    end
  end

  // Output r of group g is 8g + 4 phase + lane. Tap t of it reads bin
  // r + 128 (t mod 2) of the transform t frames back, which sits in bank
  // 4 phase + lane at row 16 (t mod 2) + g of that transform's slot.
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      issuing        <= 1'b0;
      phase          <= 1'b0;
      tap            <= '0;
      group          <= '0;
      base_slot      <= '0;
      read_slot      <= '0;
      next_base_slot <= '0;
      pass_id        <= '0;
      next_pass_id   <= '0;
    end else if (frame_start) begin
      issuing        <= 1'b1;
      phase          <= 1'b0;
      tap            <= '0;
      group          <= '0;
      pass_id        <= next_pass_id;
      next_pass_id   <= next_pass_id + 1'b1;
      base_slot      <= next_base_slot;
      read_slot      <= next_base_slot;
      next_base_slot <= (next_base_slot == SLOT_W'(SLOTS - 1)) ? '0 : next_base_slot + 1'b1;
    end else if (issuing) begin
      phase <= !phase;
      if (group_end) begin
        tap       <= '0;
        group     <= group + 1'b1;
        read_slot <= base_slot;
        if (frame_end) begin
          issuing <= 1'b0;
        end
      end else if (phase) begin
        tap       <= tap + 1'b1;
        read_slot <= (read_slot == '0) ? SLOT_W'(SLOTS - 1) : read_slot - 1'b1;
      end
    end
  end

  always_comb begin
    issue_lane.valid        = issuing;
    issue_lane.first        = (tap == '0);
    issue_capture.valid     = issuing;
    issue_capture.capture   = group_end;
    issue_capture.frame_end = frame_end;
    issue_capture.frame_id  = pass_id;
  end

  // ===========================================================================
  // History and prototype
  // ===========================================================================

  logic signed [TX_HIST_W-1:0]     sample_re [TX_BANK_LANES];
  logic signed [TX_HIST_W-1:0]     sample_im [TX_BANK_LANES];
  logic signed [TX_PFB_COEF_W-1:0] coef [TX_BANK_LANES];
  lane_ctrl_t                      lane_pipe [RAM_READ_LATENCY];
  capture_ctrl_t                   capture_pipe [MAC_DELAY];
  lane_ctrl_t                      data_ctrl;
  capture_ctrl_t                   capture_ctrl;

  gdc_tx_pfb_history #(
    .SLOTS (SLOTS)
  ) u_history (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (restart),
    .write_valid (fft_out.valid),
    .write_last  (fft_out.last),
    .write_slot  (write_slot),
    .write_bin   (fft_out.index),
    .write_re    (fft_out.re),
    .write_im    (fft_out.im),
    .written     (fft_written),
    .write_busy  (history_busy),
    .read_enable (issuing),
    .read_phase  (phase),
    .read_slot   (read_slot),
    .read_row    ({tap[0], group}),
    .sample_re   (sample_re),
    .sample_im   (sample_im)
  );

  gdc_pfb_coef #(
    .TAPS        (TX_BANK_TAPS),
    .LANES       (TX_BANK_LANES),
    .COEF_W      (TX_PFB_COEF_W),
    .SIGNED_READ (1'b1)
  ) u_coef (
    .clk         (clk),
    .rst_n       (rst_n),
    .run         (run),
    .stopped     (stopped),
    .read_enable (issuing),
    .read_row    ({tap, group, phase}),
    .coef        (coef),
    .access      (coef_access)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_pipe    <= '{default: '0};
      capture_pipe <= '{default: '0};
    end else begin
      lane_pipe[0]    <= issue_lane;
      capture_pipe[0] <= issue_capture;
      for (int stage = 1; stage < RAM_READ_LATENCY; stage++) begin
        lane_pipe[stage] <= lane_pipe[stage-1];
      end
      for (int stage = 1; stage < MAC_DELAY; stage++) begin
        capture_pipe[stage] <= capture_pipe[stage-1];
      end
    end
  end

  assign data_ctrl    = lane_pipe[RAM_READ_LATENCY-1];
  assign capture_ctrl = capture_pipe[MAC_DELAY-1];

  // ===========================================================================
  // MAC lanes
  // ===========================================================================

  logic signed [TX_BANK_ACC_W-1:0] recent_re [TX_BANK_LANES];
  logic signed [TX_BANK_ACC_W-1:0] recent_im [TX_BANK_LANES];
  logic signed [TX_BANK_ACC_W-1:0] previous_re [TX_BANK_LANES];
  logic signed [TX_BANK_ACC_W-1:0] previous_im [TX_BANK_LANES];

  for (genvar lane = 0; lane < TX_BANK_LANES; lane++) begin : g_lane
    gdc_tx_pfb_lane #(
      .SAMPLE_W (TX_HIST_W),
      .COEF_W   (TX_PFB_COEF_W),
      .ACC_W    (TX_BANK_ACC_W)
    ) u_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid       (data_ctrl.valid),
      .first       (data_ctrl.first),
      .sample_re   (sample_re[lane]),
      .sample_im   (sample_im[lane]),
      .coef        (coef[lane]),
      .recent_re   (recent_re[lane]),
      .recent_im   (recent_im[lane]),
      .previous_re (previous_re[lane]),
      .previous_im (previous_im[lane])
    );
  end

  // ===========================================================================
  // Requantization and scale
  // ===========================================================================

  logic signed [TX_BANK_ACC_W-1:0] hold_re [PAIR_OUTPUTS];
  logic signed [TX_BANK_ACC_W-1:0] hold_im [PAIR_OUTPUTS];

  logic                            sample_valid;
  logic                            sample_last;
  logic                            sample_clip;
  logic signed [TX_OUT_W-1:0]      sample_out_re;
  logic signed [TX_OUT_W-1:0]      sample_out_im;

  logic                            serial_active;
  logic [PAIR_W-1:0]               serial_count;
  logic                            serial_frame_end;
  logic [FRAME_ID_W-1:0]           serial_frame_id;
  logic [FRAME_ID_W-1:0]           pick_frame_id;
  logic [TX_SCALE_W-1:0]           round_scale;

  logic                            pick_valid;
  logic                            pick_last;
  logic signed [TX_BANK_ACC_W-1:0] pick_re;
  logic signed [TX_BANK_ACC_W-1:0] pick_im;

  logic                            round_valid;
  logic                            round_last;
  logic signed [ROUND_W-1:0]       round_re;
  logic signed [ROUND_W-1:0]       round_im;

  logic                            bank_valid;
  logic                            bank_last;
  logic                            bank_clip;

  logic                            scaled_valid;
  logic                            scaled_last;
  logic                            scaled_clip;
  logic signed [SCALE_PART_W-1:0]  scaled_high_re;
  logic signed [SCALE_PART_W-1:0]  scaled_high_im;
  logic signed [SCALE_PART_W-1:0]  scaled_low_re;
  logic signed [SCALE_PART_W-1:0]  scaled_low_im;

  logic                            scale_round_valid;
  logic                            scale_round_last;
  logic                            scale_round_clip;
  logic signed [SCALE_RND_W-1:0]   scale_round_re;
  logic signed [SCALE_RND_W-1:0]   scale_round_im;

  logic signed [SHIFTED_W-1:0]     shifted_re;
  logic signed [SHIFTED_W-1:0]     shifted_im;
  logic signed [OUT_RAW_W-1:0]     out_raw_re;
  logic signed [OUT_RAW_W-1:0]     out_raw_im;

  logic                            bank_high_re;
  logic                            bank_high_im;
  logic                            bank_low_re;
  logic                            bank_low_im;
  logic                            out_high_re;
  logic                            out_high_im;
  logic                            out_low_re;
  logic                            out_low_im;

  // Phase 0 outputs sit in previous, phase 1 outputs in recent
  always_ff @(posedge clk) begin
    if (capture_ctrl.capture) begin
      for (int lane = 0; lane < TX_BANK_LANES; lane++) begin
        hold_re[lane]                 <= previous_re[lane];
        hold_im[lane]                 <= previous_im[lane];
        hold_re[TX_BANK_LANES + lane] <= recent_re[lane];
        hold_im[TX_BANK_LANES + lane] <= recent_im[lane];
      end
    end
  end

  // Serial order is r = 8g .. 8g + 7, the lane outputs of phase 0 first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      serial_active <= 1'b0;
      serial_count  <= '0;
    end else if (capture_ctrl.capture) begin
      serial_active <= 1'b1;
      serial_count  <= '0;
    end else if (serial_active) begin
      serial_count <= serial_count + 1'b1;
      if (serial_count == '1) begin
        serial_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_ctrl.capture) begin
      serial_frame_end <= capture_ctrl.frame_end;
      serial_frame_id  <= capture_ctrl.frame_id;
    end
  end

  assign shifted_re   = SHIFTED_W'(round_re >>> TX_BANK_SHIFT);
  assign shifted_im   = SHIFTED_W'(round_im >>> TX_BANK_SHIFT);
  assign out_raw_re   = OUT_RAW_W'(scale_round_re >>> TX_SCALE_SHIFT);
  assign out_raw_im   = OUT_RAW_W'(scale_round_im >>> TX_SCALE_SHIFT);

  // The scale is held once for each partial product, with the upper and
  // the lower half of the real sample, then of the imaginary one. The copies
  // must stay apart in synthesis, because shared registers missed the clock
  // on their fan-out.
  (* keep *) logic [TX_SCALE_W-1:0] bank_scale [4];

  logic signed [TX_BANK_W-1:0] bank_re;
  logic signed [TX_BANK_W-1:0] bank_im;

  // Saturation compares
  assign bank_high_re = shifted_re > BANK_TOP;
  assign bank_high_im = shifted_im > BANK_TOP;
  assign bank_low_re  = shifted_re < BANK_BOTTOM;
  assign bank_low_im  = shifted_im < BANK_BOTTOM;
  assign out_high_re  = out_raw_re > OUT_TOP;
  assign out_high_im  = out_raw_im > OUT_TOP;
  assign out_low_re   = out_raw_re < OUT_BOTTOM;
  assign out_low_im   = out_raw_im < OUT_BOTTOM;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid        <= 1'b0;
      round_valid       <= 1'b0;
      bank_valid        <= 1'b0;
      scaled_valid      <= 1'b0;
      scale_round_valid <= 1'b0;
      sample_valid      <= 1'b0;
    end else begin
      pick_valid        <= serial_active;
      round_valid       <= pick_valid;
      bank_valid        <= round_valid;
      scaled_valid      <= bank_valid;
      scale_round_valid <= scaled_valid;
      sample_valid      <= scale_round_valid;
    end
  end

  always_ff @(posedge clk) begin
    // Selection
    pick_re       <= hold_re[serial_count];
    pick_im       <= hold_im[serial_count];
    pick_last     <= serial_frame_end && (serial_count == '1);
    pick_frame_id <= serial_frame_id;

    // Bank sum to TX_BANK_W
    round_re    <= ROUND_W'(pick_re) + BANK_HALF;
    round_im    <= ROUND_W'(pick_im) + BANK_HALF;
    round_last  <= pick_last;
    round_scale <= frame_scale[pick_frame_id];

    bank_re    <= bank_high_re ? TX_BANK_W'(BANK_TOP)
                : bank_low_re  ? TX_BANK_W'(BANK_BOTTOM) : TX_BANK_W'(shifted_re);
    bank_im    <= bank_high_im ? TX_BANK_W'(BANK_TOP)
                : bank_low_im  ? TX_BANK_W'(BANK_BOTTOM) : TX_BANK_W'(shifted_im);
    bank_clip  <= bank_high_re || bank_low_re || bank_high_im || bank_low_im;
    bank_last  <= round_last;
    bank_scale <= '{default: round_scale};

    // Output scale. The full product missed the clock in synthesis, so the
    // products of the scale with the upper and the lower half of the sample
    // are registered apart and joined with the rounding constant.
    scaled_high_re <= SCALE_PART_W'($signed(bank_re[TX_BANK_W-1:BANK_LOW_W]))
                    * SCALE_PART_W'($signed({1'b0, bank_scale[0]}));
    scaled_low_re  <= SCALE_PART_W'($signed({1'b0, bank_re[BANK_LOW_W-1:0]}))
                    * SCALE_PART_W'($signed({1'b0, bank_scale[1]}));
    scaled_high_im <= SCALE_PART_W'($signed(bank_im[TX_BANK_W-1:BANK_LOW_W]))
                    * SCALE_PART_W'($signed({1'b0, bank_scale[2]}));
    scaled_low_im  <= SCALE_PART_W'($signed({1'b0, bank_im[BANK_LOW_W-1:0]}))
                    * SCALE_PART_W'($signed({1'b0, bank_scale[3]}));
    scaled_clip    <= bank_clip;
    scaled_last    <= bank_last;

    scale_round_re   <= (SCALE_RND_W'(scaled_high_re) <<< BANK_LOW_W) + SCALE_RND_W'(scaled_low_re)
                        + SCALE_HALF;
    scale_round_im   <= (SCALE_RND_W'(scaled_high_im) <<< BANK_LOW_W) + SCALE_RND_W'(scaled_low_im)
                        + SCALE_HALF;
    scale_round_clip <= scaled_clip;
    scale_round_last <= scaled_last;

    sample_out_re <= out_high_re ? TX_OUT_W'(OUT_TOP)
                   : out_low_re  ? TX_OUT_W'(OUT_BOTTOM) : TX_OUT_W'(out_raw_re);
    sample_out_im <= out_high_im ? TX_OUT_W'(OUT_TOP)
                   : out_low_im  ? TX_OUT_W'(OUT_BOTTOM) : TX_OUT_W'(out_raw_im);
    sample_clip   <= scale_round_clip || out_high_re || out_low_re || out_high_im || out_low_im;
    sample_last   <= scale_round_last;
  end

  // ===========================================================================
  // Output FIFO
  // ===========================================================================

  // Samples written and not yet taken, wherever they are in the FIFO
  logic [LEVEL_W-1:0]  held;
  logic [SAMPLE_W-1:0] fifo_out;

  gdc_stream_fifo #(
    .DEPTH     (TX_OUT_FIFO_DEPTH),
    .WIDTH     (SAMPLE_W),
    .OUT_DEPTH (OUT_BUFFER)
  ) u_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (sample_valid),
    .in_data   ({sample_clip, sample_out_im, sample_out_re}),
    .held      (held),
    .out_valid (m_axis_tvalid),
    .out_ready (m_axis_tready),
    .out_data  (fifo_out)
  );

  assign m_axis_tdata = fifo_out[2*TX_OUT_W-1:0];
  assign m_axis_tuser = fifo_out[SAMPLE_W-1 -: 1];

  // ===========================================================================
  // Clip and underflow
  // ===========================================================================

  logic               first_written;
  logic               clip_hit;
  logic               underflow_hit;
  logic               clip_rise;
  logic               underflow_rise;
  logic               clip_pending;
  logic               underflow_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      first_written <= 1'b0;
    end else if (sample_valid && sample_last) begin
      first_written <= 1'b1;
    end
  end

  assign clip_hit       = sample_valid && sample_clip;
  assign underflow_hit  = m_axis_tready && (held == '0) && run && active
                          && first_written;
  assign clip_rise      = clip_hit && !clip_flag;
  assign underflow_rise = underflow_hit && !underflow_flag;

  // A hit in the clock of a clear wins, so the flag stays set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_flag       <= 1'b0;
      clip_pulse      <= 1'b0;
      underflow_flag  <= 1'b0;
      underflow_pulse <= 1'b0;
    end else begin
      clip_pulse      <= clip_hit;
      underflow_pulse <= underflow_hit;
      if (clip_hit) begin
        clip_flag <= 1'b1;
      end else if (clip_clear) begin
        clip_flag <= 1'b0;
      end
      if (underflow_hit) begin
        underflow_flag <= 1'b1;
      end else if (underflow_clear) begin
        underflow_flag <= 1'b0;
      end
    end
  end

  // Events, one per clock. A clip takes the clock and an underflow waits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_pending      <= 1'b0;
      underflow_pending <= 1'b0;
      event_out.valid   <= 1'b0;
      event_out.entry   <= '0;
    end else begin
      event_out.valid <= clip_pending || underflow_pending;
      if (clip_pending) begin
        event_out.entry.kind <= event_type_e'(TX_EVENT_CLIP);
        event_out.entry.info <= '0;
      end else if (underflow_pending) begin
        event_out.entry.kind <= event_type_e'(TX_EVENT_UNDERFLOW);
        event_out.entry.info <= '0;
      end
      clip_pending      <= clip_rise;
      underflow_pending <= underflow_rise || (underflow_pending && clip_pending);
    end
  end

  // ===========================================================================
  // Drain
  // ===========================================================================

  logic mac_busy;

  always_comb begin
    mac_busy = issuing || serial_active || pick_valid || round_valid || bank_valid
               || scaled_valid || scale_round_valid || sample_valid || history_busy
               || capture_ctrl.valid;
    for (int stage = 0; stage < MAC_DELAY - 1; stage++) begin
      mac_busy = mac_busy || capture_pipe[stage].valid;
    end
  end

  assign drained = (open_frames == '0) && !mac_busy;

endmodule
