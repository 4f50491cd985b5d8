// =============================================================================
// tb_tx_pfb.sv : unit testbench of the synthesis bank
// =============================================================================

module tb_tx_pfb;

  import gdc_pkg::event_t;
  import gdc_tx_pkg::*;

  localparam int MAX_FRAMES  = 540;
  localparam int BRANCHES    = TX_BANK_BRANCHES;
  localparam int OUTPUTS     = TX_BANK_OUTPUTS;
  localparam int SETS        = 2;
  localparam int SEGMENTS    = 8;
  localparam int SUB_WORD_W  = 2 * TX_SUB_W;
  localparam int OUT_WORD_W  = 2 * TX_OUT_W + 1;
  localparam int WATCHDOG    = 3_000_000;
  localparam int STEADY_FRAMES = 30;
  localparam int ACCESS_CLOCKS = gdc_pkg::RAM_READ_LATENCY + 1;

  // Consumer pacing: one sample per 7.5 clocks on average
  localparam int PACE_STEP   = 2;
  localparam int PACE_PERIOD = 15;

  typedef enum int {
    CONSUMER_PACED,
    CONSUMER_JITTER,
    CONSUMER_FAST
  } consumer_e;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                  run;
  logic [TX_SCALE_W-1:0] out_scale;
  logic                  stopped;
  logic                  m_axis_tvalid;
  logic                  m_axis_tready;
  logic [31:0]           m_axis_tdata;
  logic [0:0]            m_axis_tuser;
  logic                  clip_pulse;
  logic                  clip_flag;
  logic                  clip_clear;
  logic                  underflow_pulse;
  logic                  underflow_flag;
  logic                  underflow_clear;

  gdc_tx_timeline_if timeline (.clk(clk));

  gdc_stream_if #(
    .W       (TX_SUB_W),
    .INDEX_W (8),
    .TAG_W   (1)
  ) subband (
    .clk (clk)
  );

  gdc_access_if #(
    .INDEX_W (12),
    .DATA_W  (32)
  ) coef_access (
    .clk (clk)
  );

  gdc_event_if events (.clk(clk));

  gdc_tx_pfb dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (run),
    .out_scale       (out_scale),
    .timeline        (timeline),
    .subband_in      (subband),
    .coef_access     (coef_access),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tuser    (m_axis_tuser),
    .clip_pulse      (clip_pulse),
    .clip_flag       (clip_flag),
    .clip_clear      (clip_clear),
    .underflow_pulse (underflow_pulse),
    .underflow_flag  (underflow_flag),
    .underflow_clear (underflow_clear),
    .event_out       (events)
  );

  // The stop is internal to the bank, and the bench follows it for drains
  assign stopped = dut.stopped;

  // ===========================================================================
  // Vectors
  // ===========================================================================

  string                  vector_dir;
  string                  test_name;
  int                     reset_clocks;
  logic [SUB_WORD_W-1:0]  input_mem  [SETS][MAX_FRAMES * BRANCHES];
  logic [OUT_WORD_W-1:0]  expect_mem [SETS][MAX_FRAMES * OUTPUTS];
  logic [31:0]            coef_mem   [TX_BANK_TAPS];
  logic [31:0]            info_mem   [4];
  int                     set_frames [SETS];
  logic [TX_SCALE_W-1:0]  set_scale  [SETS];
  int                     errors;

  task automatic load_set(input int set, input string name);
    logic [SUB_WORD_W-1:0] inputs  [MAX_FRAMES * BRANCHES];
    logic [OUT_WORD_W-1:0] samples [MAX_FRAMES * OUTPUTS];
    $readmemh({vector_dir, "/input_", name, ".hex"}, inputs);
    $readmemh({vector_dir, "/expect_", name, ".hex"}, samples);
    info_mem = '{default: '0};
    $readmemh({vector_dir, "/info_", name, ".hex"}, info_mem);
    input_mem[set]  = inputs;
    expect_mem[set] = samples;
    set_frames[set] = int'(info_mem[0]);
    set_scale[set]  = TX_SCALE_W'(info_mem[1]);
    if (set_frames[set] <= 0 || set_frames[set] > MAX_FRAMES) begin
      $fatal(1, "vector set %s is missing or too long", name);
    end
  endtask

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %0t: %s", $time, message);
    end
  endtask

  // ===========================================================================
  // Segments
  // ===========================================================================

  // A segment is one run from RUN to the drain. Its samples follow those of
  // the segment before on m_axis.
  int segment_set   [SEGMENTS];
  int segment_ticks [SEGMENTS];
  int segment_count;
  int tick_segment;
  int run_segment;

  // ===========================================================================
  // Sub-band sender
  // ===========================================================================

  int  send_delay_min;
  int  send_delay_max;
  int  send_gap_percent;
  bit  sending;
  int  send_index;
  int  send_delay;
  int  send_frame;
  int  send_set;
  int  tick_clock;
  int  first_write_clock;
  int  last_tick_clock;
  int  restart_clock;
  bit  restart_room;
  int  min_tick_interval;
  int  max_tick_interval;
  longint clock_count;

  // A run's first tick needs no spacing, so with room in the FIFO it comes
  // two clocks after the restart. The restart is taken at the clock edge,
  // since RUN may rise in the same clock.
  always @(posedge clk) begin
    if (rst_n && stopped && run) begin
      restart_clock = int'(clock_count);
      restart_room  = int'(dut.level) <= TX_OUT_FIFO_DEPTH - TX_BANK_OUTPUTS;
    end
  end

  always @(negedge clk) begin
    clock_count++;
    if (!rst_n) begin
      sending        <= 1'b0;
      subband.valid  <= 1'b0;
      subband.first  <= 1'b0;
      subband.last   <= 1'b0;
    end else begin
      subband.valid <= 1'b0;
      subband.first <= 1'b0;
      subband.last  <= 1'b0;

      if (timeline.tick) begin
        int frame_number;
        frame_number = int'(timeline.frame) * TX_FRAME_PFB_FRAMES + int'(timeline.pfb_frame);
        if (sending) begin
          fail("tick while the previous sub-band stream is still being sent");
        end
        if (!timeline.running) begin
          fail("tick without running");
        end
        if (frame_number == 0) begin
          if (segment_count >= SEGMENTS) begin
            $fatal(1, "too many segments");
          end
          tick_segment = segment_count;
          segment_count++;
          segment_ticks[tick_segment] = 0;
          tick_clock = int'(clock_count);
          first_write_clock = -1;
          if (restart_room && tick_clock - restart_clock != 2) begin
            fail($sformatf("first tick of a run %0d clocks after the restart, expected 2",
                           tick_clock - restart_clock));
          end
        end
        if (frame_number != segment_ticks[tick_segment]) begin
          fail($sformatf("tick numbers PFB frame %0d, expected %0d", frame_number,
                         segment_ticks[tick_segment]));
        end
        if (segment_ticks[tick_segment] > 0
            && int'(clock_count) - last_tick_clock < TX_PFB_FRAME_CLOCKS) begin
          fail($sformatf("PFB frame %0d ticked %0d clocks after the one before", frame_number,
                         int'(clock_count) - last_tick_clock));
        end

        // Intervals once the FIFO and the history have settled
        if (segment_ticks[tick_segment] > STEADY_FRAMES) begin
          int interval;
          interval = int'(clock_count) - last_tick_clock;
          if (interval < min_tick_interval) begin
            min_tick_interval = interval;
          end
          if (interval > max_tick_interval) begin
            max_tick_interval = interval;
          end
        end
        last_tick_clock = int'(clock_count);
        segment_ticks[tick_segment]++;
        if (segment_ticks[tick_segment] > set_frames[segment_set[tick_segment]]) begin
          $fatal(1, "more PFB frames than the vectors hold");
        end
        sending    <= 1'b1;
        send_index <= 0;
        send_delay <= $urandom_range(send_delay_max, send_delay_min);
        send_frame <= frame_number;
        send_set   <= segment_set[tick_segment];
      end else if (sending) begin
        if (send_delay > 0) begin
          send_delay <= send_delay - 1;
        end else if ($urandom_range(99) >= send_gap_percent) begin
          logic [SUB_WORD_W-1:0] word;
          word = input_mem[send_set][send_frame * BRANCHES + send_index];
          subband.valid <= 1'b1;
          subband.re    <= word[TX_SUB_W-1:0];
          subband.im    <= word[SUB_WORD_W-1:TX_SUB_W];
          subband.index <= 8'(send_index);
          subband.first <= (send_index == 0);
          subband.last  <= (send_index == BRANCHES - 1);
          subband.tag   <= '0;
          send_index    <= send_index + 1;
          if (send_index == BRANCHES - 1) begin
            sending <= 1'b0;
          end
        end
      end
    end
  end

  // Latencies of the first PFB frame of a run, from a probe on the FIFO input
  int first_offer_clock;

  always @(negedge clk) begin
    if (rst_n && dut.sample_valid && first_write_clock < 0) begin
      first_write_clock = int'(clock_count);
      first_offer_clock = -1;
      $display("tick to first sample written: %0d clocks", first_write_clock - tick_clock);
    end
    if (rst_n && m_axis_tvalid && first_write_clock >= 0 && first_offer_clock < 0) begin
      first_offer_clock = int'(clock_count);
      $display("first sample written to first offered: %0d clocks",
               first_offer_clock - first_write_clock);
    end
  end

  // ===========================================================================
  // Consumer and scoreboard
  // ===========================================================================

  consumer_e consumer;
  int        credit;
  int        stall;
  int        check_segment;
  int        check_index;
  int        received;
  int        received_in_run;
  int        expected_clips;

  always @(negedge clk) begin
    logic ready;
    if (!rst_n) begin
      m_axis_tready <= 1'b0;
      if (m_axis_tvalid) begin
        fail("m_axis_tvalid high in reset");
      end
    end else begin
      case (consumer)
        CONSUMER_FAST: begin
          ready = 1'b1;
        end
        CONSUMER_JITTER: begin
          // Random stalls, with a short elastic catch-up after each
          credit = (credit + PACE_STEP > 8 * PACE_PERIOD) ? 8 * PACE_PERIOD : credit + PACE_STEP;
          if (stall > 0) begin
            stall--;
          end else if ($urandom_range(199) == 0) begin
            stall = $urandom_range(60, 1);
          end
          ready = (stall == 0) && (credit >= PACE_PERIOD);
        end
        default: begin
          credit = (credit + PACE_STEP > 2 * PACE_PERIOD) ? 2 * PACE_PERIOD : credit + PACE_STEP;
          ready  = credit >= PACE_PERIOD;
        end
      endcase

      m_axis_tready <= ready;

      if (m_axis_tvalid && ready) begin
        credit -= PACE_PERIOD;
        score({m_axis_tuser, m_axis_tdata});
      end
    end
  end

  task automatic score(input logic [OUT_WORD_W-1:0] sample);
    logic [OUT_WORD_W-1:0] expected;

    // A segment is complete once a later one has started
    while (check_segment < segment_count - 1
           && check_index == segment_ticks[check_segment] * OUTPUTS) begin
      check_segment++;
      check_index = 0;
    end
    if (check_segment >= segment_count
        || check_index >= segment_ticks[check_segment] * OUTPUTS) begin
      fail($sformatf("sample %0d of segment %0d beyond the PFB frames made", check_index,
                     check_segment));
      return;
    end
    expected = expect_mem[segment_set[check_segment]][check_index];
    if (sample !== expected) begin
      fail($sformatf("segment %0d sample %0d (PFB frame %0d, r %0d): got %09x, expected %09x",
                     check_segment, check_index, check_index / OUTPUTS, check_index % OUTPUTS,
                     sample, expected));
    end
    expected_clips += int'(expected[OUT_WORD_W-1]);
    check_index++;
    received++;
    received_in_run++;
  endtask

  // ===========================================================================
  // Monitors
  // ===========================================================================

  int clip_pulses;
  int underflow_pulses;
  int clip_events;
  int underflow_events;
  int clip_rises;
  int underflow_rises;
  int early_underflows;
  logic clip_flag_seen;
  logic underflow_flag_seen;

  always @(negedge clk) begin
    if (rst_n) begin
      clip_pulses      += int'(clip_pulse);
      underflow_pulses += int'(underflow_pulse);
      if (underflow_pulse && received_in_run < OUTPUTS) begin
        early_underflows++;
      end
      if (clip_flag && !clip_flag_seen) begin
        clip_rises++;
      end
      if (underflow_flag && !underflow_flag_seen) begin
        underflow_rises++;
      end
      clip_flag_seen      = clip_flag;
      underflow_flag_seen = underflow_flag;
      if (events.valid) begin
        if (events.entry.info != '0) begin
          fail("event info is not 0");
        end
        if (4'(events.entry.kind) == TX_EVENT_CLIP) begin
          clip_events++;
        end else if (4'(events.entry.kind) == TX_EVENT_UNDERFLOW) begin
          underflow_events++;
        end else begin
          fail($sformatf("event of kind %0d", 4'(events.entry.kind)));
        end
      end
    end else begin
      clip_flag_seen      = 1'b0;
      underflow_flag_seen = 1'b0;
    end
  end

  // ===========================================================================
  // Stimulus tasks
  // ===========================================================================

  task automatic clocks(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic access(input bit write, input int index, input logic [31:0] wdata,
                        output logic [31:0] rdata, output bit error);
    int waited;
    @(negedge clk);
    coef_access.req   <= 1'b1;
    coef_access.write <= write;
    coef_access.index <= 12'(index);
    coef_access.wdata <= wdata;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 100_000) begin
        $fatal(1, "coefficient access never done");
      end
    end while (!coef_access.done);
    rdata = coef_access.rdata;
    error = coef_access.error;
    coef_access.req <= 1'b0;
  endtask

  task automatic load_coef(input string name);
    logic [31:0] rdata;
    bit          error;
    $readmemh({vector_dir, "/coef_", name, ".hex"}, coef_mem);
    for (int index = 0; index < TX_BANK_TAPS; index++) begin
      access(1'b1, index, coef_mem[index] & 32'h0003_ffff, rdata, error);
      if (error) begin
        fail($sformatf("coefficient write %0d refused while stopped", index));
      end
    end
    for (int index = 0; index < TX_BANK_TAPS; index += 97) begin
      access(1'b0, index, '0, rdata, error);
      if (error || rdata !== coef_mem[index]) begin
        fail($sformatf("coefficient %0d reads %08x, expected %08x", index, rdata, coef_mem[index]));
      end
    end
  endtask

  task automatic start_run(input int set);
    run_segment = segment_count;
    segment_set[segment_count] = set;
    out_scale       <= set_scale[set];
    received_in_run = 0;
    run <= 1'b1;
  endtask

  task automatic wait_ticks(input int count);
    int waited;
    waited = 0;
    while (segment_count <= run_segment || segment_ticks[run_segment] < count) begin
      @(negedge clk);
      waited++;
      if (waited > WATCHDOG) begin
        $fatal(1, "PFB frames of run %0d stopped", run_segment);
      end
    end
  endtask

  task automatic stop_and_drain();
    int waited;
    run <= 1'b0;
    @(negedge clk);
    waited = 0;
    while (!stopped || received < total_expected()) begin
      @(negedge clk);
      waited++;
      if (waited > WATCHDOG) begin
        $fatal(1, "drain never ended, %0d of %0d samples", received, total_expected());
      end
    end
    clocks(50);
    if (m_axis_tvalid) begin
      fail("samples left after the drain");
    end
  endtask

  function automatic int total_expected();
    int total;
    total = 0;
    for (int segment = 0; segment < segment_count; segment++) begin
      total += segment_ticks[segment] * OUTPUTS;
    end
    return total;
  endfunction

  task automatic reset_counts();
    segment_count    = 0;
    tick_segment     = 0;
    run_segment      = 0;
    check_segment    = 0;
    check_index      = 0;
    received         = 0;
    received_in_run  = 0;
    expected_clips   = 0;
    clip_pulses      = 0;
    underflow_pulses = 0;
    clip_events      = 0;
    underflow_events = 0;
    clip_rises       = 0;
    underflow_rises  = 0;
    early_underflows = 0;
  endtask

  task automatic check_clips();
    if (clip_pulses != expected_clips) begin
      fail($sformatf("%0d clip pulses, the model clips %0d samples", clip_pulses, expected_clips));
    end
    if (clip_events != clip_rises) begin
      fail($sformatf("%0d clip events for %0d rises of the flag", clip_events, clip_rises));
    end
    if ((expected_clips > 0) != (clip_rises > 0)) begin
      fail("clip flag does not follow the clipped samples");
    end
  endtask

  task automatic check_no_underflow();
    if (underflow_pulses != 0 || underflow_flag || underflow_events != 0) begin
      fail($sformatf("%0d underflows with a paced consumer", underflow_pulses));
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_single(input string name, input consumer_e mode, input int frames);
    load_set(0, name);
    load_coef(name);
    consumer = mode;
    start_run(0);
    wait_ticks(frames);
    stop_and_drain();
    check_clips();
  endtask

  // The new scale is set right after the tick of the PFB frame before the one
  // that must use it, and the next tick is at least one MAC pass later
  task automatic test_scale_change();
    load_set(0, "scale");
    load_coef("scale");
    consumer = CONSUMER_PACED;
    start_run(0);
    wait_ticks(int'(info_mem[2]));
    out_scale <= TX_SCALE_W'(info_mem[3]);
    wait_ticks(40);
    stop_and_drain();
    check_clips();
  endtask

  task automatic test_clip();
    test_single("clip", CONSUMER_PACED, 20);
    if (!clip_flag || clip_events != 1) begin
      fail($sformatf("clip flag %0d with %0d events after clipping", clip_flag, clip_events));
    end

    // Clear while stopped, then clip again with a clear in mid-run
    clip_clear <= 1'b1;
    clocks(1);
    clip_clear <= 1'b0;
    clocks(1);
    if (clip_flag) begin
      fail("clip flag not cleared");
    end
    start_run(0);
    wait_ticks(6);
    clip_clear <= 1'b1;
    clocks(1);
    clip_clear <= 1'b0;
    wait_ticks(10);
    stop_and_drain();
    check_clips();
    if (clip_events < 3) begin
      fail($sformatf("%0d clip events, expected a new one after each clear", clip_events));
    end
  endtask

  task automatic test_underflow();
    load_set(0, "random");
    load_coef("random");
    consumer = CONSUMER_FAST;
    start_run(0);
    wait_ticks(12);
    if (early_underflows != 0) begin
      fail("underflow counted before the first PFB frame was written");
    end
    if (underflow_pulses == 0 || !underflow_flag || underflow_events != 1) begin
      fail($sformatf("%0d underflows, flag %0d, %0d events with a fast consumer",
                     underflow_pulses, underflow_flag, underflow_events));
    end
    // Clear while a paced consumer keeps the FIFO from running dry, which a
    // fast one does in nearly every clock
    consumer = CONSUMER_PACED;
    wait_ticks(16);
    underflow_clear <= 1'b1;
    clocks(1);
    underflow_clear <= 1'b0;
    clocks(1);
    if (underflow_flag) begin
      fail("underflow flag not cleared");
    end
    consumer = CONSUMER_FAST;
    wait_ticks(20);
    if (underflow_events != 2) begin
      fail($sformatf("%0d underflow events, expected a second after the clear", underflow_events));
    end
    stop_and_drain();
    begin
      int held_pulses;
      held_pulses = underflow_pulses;
      clocks(2000);
      if (underflow_pulses != held_pulses) begin
        fail("underflow counted while RUN is 0");
      end
    end
    check_clips();
  endtask

  task automatic test_run_restart();
    load_set(0, "random");
    load_set(1, "second");
    load_coef("random");
    consumer = CONSUMER_PACED;

    // Full stop between runs
    start_run(0);
    wait_ticks(9);
    stop_and_drain();
    clocks(500);

    // RUN low for one clock in mid-run: the bank drains, then starts again
    start_run(1);
    wait_ticks(7);
    run <= 1'b0;
    clocks(1);
    run_segment = segment_count;
    segment_set[segment_count] = 0;
    run <= 1'b1;
    wait_ticks(11);

    // And a third run straight after
    stop_and_drain();
    start_run(1);
    wait_ticks(5);
    stop_and_drain();
    if (segment_count != 4) begin
      fail($sformatf("%0d runs seen, expected 4", segment_count));
    end
    check_clips();
  endtask

  task automatic test_coef_refused();
    logic [31:0] rdata;
    bit          error;
    int          waited;

    load_set(0, "random");
    load_coef("random");
    consumer = CONSUMER_PACED;

    // Out-of-range index
    access(1'b0, TX_BANK_TAPS, '0, rdata, error);
    if (!error) begin
      fail("access past the last tap not refused");
    end

    // Negative value reads back sign-extended
    access(1'b1, 3, 32'(1 << (TX_PFB_COEF_W - 1)) | 32'h1, rdata, error);
    access(1'b0, 3, '0, rdata, error);
    if (error || rdata !== ((32'hffff_ffff << (TX_PFB_COEF_W - 1)) | 32'h1)) begin
      fail($sformatf("negative coefficient reads %08x", rdata));
    end
    access(1'b1, 3, coef_mem[3] & 32'h0003_ffff, rdata, error);

    // Refused while running, in the first clock of RUN too
    start_run(0);
    access(1'b1, 5, 32'h0001_2345, rdata, error);
    if (!error) begin
      fail("write in the first clock of RUN not refused");
    end
    wait_ticks(3);
    access(1'b1, 6, 32'h0001_2345, rdata, error);
    if (!error) begin
      fail("write while running not refused");
    end
    access(1'b0, 6, '0, rdata, error);
    if (!error) begin
      fail("read while running not refused");
    end
    wait_ticks(8);

    // After RUN falls the access waits for the drain
    run <= 1'b0;
    coef_access.req   <= 1'b1;
    coef_access.write <= 1'b0;
    coef_access.index <= 12'd6;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (coef_access.done && !stopped) begin
        fail("access served before the bank stopped");
      end
    end while (!coef_access.done && waited < WATCHDOG);
    coef_access.req <= 1'b0;
    if (coef_access.error || coef_access.rdata !== coef_mem[6]) begin
      fail($sformatf("access after the drain returns %08x error %0d", coef_access.rdata,
                     coef_access.error));
    end
    if (waited < 100) begin
      fail($sformatf("access served %0d clocks after RUN fell, before the drain", waited));
    end
    $display("access served %0d clocks after RUN fell", waited);
    stop_and_drain();
    check_clips();
  endtask

  task automatic test_reset();
    logic [31:0] rdata;
    bit          error;

    load_set(0, "random");
    load_coef("random");
    consumer = CONSUMER_PACED;
    start_run(0);
    wait_ticks(7);
    clocks($urandom_range(700, 100));

    // Reset in mid-frame, with RUN cleared as the register file does
    rst_n <= 1'b0;
    run   <= 1'b0;
    clocks(reset_clocks);
    coef_access.req   <= 1'b1;
    coef_access.write <= 1'b0;
    coef_access.index <= 12'd7;
    rst_n <= 1'b1;
    begin
      int waited;
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!coef_access.done && waited < 100);
      coef_access.req <= 1'b0;
      if (!coef_access.done || coef_access.error || coef_access.rdata !== coef_mem[7]) begin
        fail("access in the first clock after reset not served");
      end
      if (waited != ACCESS_CLOCKS) begin
        fail($sformatf("access after reset done in %0d clocks", waited));
      end
    end
    if (clip_flag || underflow_flag || !stopped || m_axis_tvalid) begin
      fail("state left after reset");
    end

    // A fresh run from PFB frame 0 with an empty history
    reset_counts();
    start_run(0);
    wait_ticks(30);
    stop_and_drain();
    check_clips();
    check_no_underflow();
    access(1'b0, 8, '0, rdata, error);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) begin
      $fatal(1, "no +test");
    end
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $fatal(1, "no +vectors");
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) begin
      reset_clocks = 3;
    end

    errors            = 0;
    min_tick_interval = 1 << 30;
    max_tick_interval = 0;
    send_delay_min    = 0;
    send_delay_max    = 24;
    send_gap_percent  = 25;
    consumer          = CONSUMER_PACED;
    credit            = 0;
    stall             = 0;
    clock_count       = 0;
    reset_counts();

    rst_n              = 1'b0;
    run                = 1'b0;
    out_scale          = TX_SCALE_RESET;
    clip_clear         = 1'b0;
    underflow_clear    = 1'b0;
    coef_access.req    = 1'b0;
    coef_access.write  = 1'b0;
    coef_access.index  = '0;
    coef_access.wdata  = '0;
    clocks(5);
    rst_n <= 1'b1;
    clocks(2);

    case (test_name)
      "bank_random": begin
        test_single("random", CONSUMER_PACED, 44);
        check_no_underflow();
      end
      "bank_tone": begin
        test_single("tone", CONSUMER_PACED, 44);
        check_no_underflow();
      end
      "clip_scale": begin
        test_clip();
        check_no_underflow();
      end
      "scale_change": begin
        test_scale_change();
        check_no_underflow();
      end
      "consumer_jitter": begin
        send_gap_percent = 50;
        test_single("random", CONSUMER_JITTER, 40);
        check_no_underflow();
      end
      "underflow_fast": begin
        test_underflow();
      end
      "run_restart": begin
        test_run_restart();
        check_no_underflow();
      end
      "coef_refused": begin
        test_coef_refused();
        check_no_underflow();
      end
      "reset_traffic", "reset_traffic_one": begin
        test_reset();
      end
      "long_run": begin
        send_delay_max   = 0;
        send_gap_percent = 0;

        // A later sender shows where the lanes stop setting the rate
        void'($value$plusargs("send_delay=%d", send_delay_min));
        send_delay_max = send_delay_min;
        test_single("long", CONSUMER_FAST, 520);
        if (min_tick_interval != TX_PFB_FRAME_CLOCKS || max_tick_interval != TX_PFB_FRAME_CLOCKS) begin
          fail($sformatf("PFB frames took %0d to %0d clocks with a fast consumer, expected %0d",
                         min_tick_interval, max_tick_interval, TX_PFB_FRAME_CLOCKS));
        end
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase

    $display("%0d samples checked in %0d runs, %0d clipped, %0d underflows, frames %0d to %0d clocks",
             received, segment_count, expected_clips, underflow_pulses, min_tick_interval,
             max_tick_interval);
    if (received == 0) begin
      fail("no sample checked");
    end
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s with %0d errors", test_name, errors);
    end
    $finish;
  end

  initial begin
    #(2 * 40_000_000);
    $fatal(1, "simulation time limit");
  end

endmodule
