// =============================================================================
// tb_pfb.sv : unit testbench of the polyphase front end
// =============================================================================

module tb_pfb;

  import gdc_pkg::*;

  localparam int FRAMES        = 40;
  localparam int FIRST_FOLD    = PFB_TAPS / PFB_DECIMATION - 1;
  localparam int SAMPLES       = FRAMES * PFB_DECIMATION;
  localparam int CHECKED_FOLDS = FRAMES - FIRST_FOLD;
  localparam int LONG_FRAMES   = 2 * (1 << PFB_FRAME_W) + 20;
  localparam int WATCHDOG      = 2_000_000;

  // Long enough to bring a third PFB frame in while a fold still runs
  localparam int BURST = 400;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                        run;
  overload_cfg_t               overload_cfg;
  logic                        overflow_clear;
  logic                        overload_clear;
  logic                        stopped;
  logic                        overflow_flag;
  logic [OVERFLOW_COUNT_W-1:0] overflow_count;
  logic                        overload_flag;
  logic                        s_axis_tvalid;
  logic                        s_axis_tready;
  logic [2*IN_W-1:0]           s_axis_tdata;
  logic                        s_axis_tuser;

  gdc_access_if #(
    .INDEX_W (12),
    .DATA_W  (32)
  ) coef_access (
    .clk (clk)
  );

  gdc_event_if events (.clk(clk));

  gdc_stream_if #(
    .W       (FOLD_W),
    .INDEX_W (8),
    .TAG_W   ($bits(fold_tag_t))
  ) folds (
    .clk (clk)
  );

  gdc_pfb dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .run            (run),
    .overload_cfg   (overload_cfg),
    .overflow_clear (overflow_clear),
    .overload_clear (overload_clear),
    .stopped        (stopped),
    .overflow_flag  (overflow_flag),
    .overflow_count (overflow_count),
    .overload_flag  (overload_flag),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tdata   (s_axis_tdata),
    .s_axis_tuser   (s_axis_tuser),
    .coef_access    (coef_access.completer),
    .event_out      (events.source),
    .fold_out       (folds.source)
  );

  // ===========================================================================
  // Vectors
  // ===========================================================================

  string       vectors;
  string       test_name;
  int          seed;
  logic [31:0] coef_words [PFB_TAPS];
  logic [31:0] input_words [SAMPLES];
  logic [2*FOLD_W-1:0] fold_words [CHECKED_FOLDS * PFB_BRANCHES];
  logic        user_bits [SAMPLES];
  int          errors;
  longint      cycle;
  bit          sent_wrapped;

  task automatic load_case(input string name);
    $readmemh({vectors, "/coef_", name, ".hex"}, coef_words);
    $readmemh({vectors, "/input_", name, ".hex"}, input_words);
    $readmemh({vectors, "/fold_", name, ".hex"}, fold_words);
    for (int i = 0; i < SAMPLES; i++) begin
      user_bits[i] = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired in %s", test_name);
    end
  end

  // ===========================================================================
  // Fold and event monitors
  // ===========================================================================

  typedef struct {
    fold_tag_t                tag;
    logic signed [FOLD_W-1:0] re [PFB_BRANCHES];
    logic signed [FOLD_W-1:0] im [PFB_BRANCHES];
  } fold_t;

  fold_t     received [$];
  fold_t     current;
  longint    sample_cycle [SAMPLES];
  longint    first_cycle;
  int        max_latency;
  int        max_span;
  int        first_latency;
  event_t    posted [$];
  int        issue_length;
  int        max_issue_length;
  int        issue_runs;

  always @(posedge clk) begin
    if (folds.valid) begin
      fold_tag_t tag;
      tag = folds.tag;
      if (folds.first) begin
        first_cycle = cycle;
        if (!sent_wrapped) begin
          first_latency = int'(cycle - sample_cycle[(int'(tag.pfb_frame) + 1) * PFB_DECIMATION - 1]);
        end
      end
      if (folds.last && !sent_wrapped) begin
        int latency;
        latency = int'(cycle - sample_cycle[(int'(tag.pfb_frame) + 1) * PFB_DECIMATION - 1]);
        max_latency = (latency > max_latency) ? latency : max_latency;
        max_span = (int'(cycle - first_cycle) > max_span) ? int'(cycle - first_cycle) : max_span;
      end
      current.re[folds.index] = folds.re;
      current.im[folds.index] = folds.im;
      current.tag             = folds.tag;
      if (folds.last) begin
        received.push_back(current);
      end
    end
    if (events.valid) begin
      posted.push_back(events.entry);
    end
  end

  always @(posedge clk) begin
    if (dut.issuing) begin
      issue_length <= issue_length + 1;
    end else if (issue_length != 0) begin
      issue_runs       <= issue_runs + 1;
      max_issue_length <= (issue_length > max_issue_length) ? issue_length : max_issue_length;
      issue_length     <= 0;
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic access(input bit write, input int index, input logic [31:0] data,
                        output bit error, output logic [31:0] rdata);
    coef_access.req   <= 1'b1;
    coef_access.write <= write;
    coef_access.index <= 12'(index);
    coef_access.wdata <= data;
    do begin
      @(posedge clk);
    end while (!coef_access.done);
    error = coef_access.error;
    rdata = coef_access.rdata;
    coef_access.req <= 1'b0;
    @(posedge clk);
  endtask

  task automatic load_coef();
    bit          error;
    logic [31:0] rdata;
    for (int i = 0; i < PFB_TAPS; i++) begin
      access(1'b1, i, coef_words[i], error, rdata);
      if (error) begin
        $error("coefficient write %0d refused", i);
        errors++;
      end
    end
  endtask

  // One sample every 7 or 8 clocks
  task automatic send(input int first, input int count, input bit burst = 1'b0);
    for (int i = first; i < first + count; i++) begin
      sample_cycle[i % SAMPLES] = cycle;
      sent_wrapped = i >= SAMPLES;
      s_axis_tvalid <= 1'b1;
      s_axis_tdata  <= input_words[i % SAMPLES];
      s_axis_tuser  <= user_bits[i % SAMPLES];
      @(posedge clk);
      if (!burst) begin
        s_axis_tvalid <= 1'b0;
        repeat ($urandom_range(7, 8) - 1) @(posedge clk);
      end
    end
    s_axis_tvalid <= 1'b0;
  endtask

  task automatic wait_stopped();
    @(posedge clk);
    while (!stopped) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic finish_run();
    run <= 1'b0;
    wait_stopped();
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Folds of one run, from the first received fold onwards
  task automatic check_folds(input int first_index, input int expected_count,
                             input bit check_data, input bit check_overload = 1'b0,
                             input bit overload_expected [FRAMES] = '{default: 1'b0});
    int mismatches = 0;
    if (received.size() - first_index != expected_count) begin
      $error("%0d folds received, %0d expected", received.size() - first_index, expected_count);
      errors++;
    end
    for (int m = 0; m < expected_count && first_index + m < received.size(); m++) begin
      fold_t fold = received[first_index + m];
      if (fold.tag.pfb_frame != PFB_FRAME_W'(m) || fold.tag.run_start != (m == 0)) begin
        $error("fold %0d tag frame %0d run_start %0b", m, fold.tag.pfb_frame, fold.tag.run_start);
        errors++;
      end
      if (check_overload && fold.tag.overload != overload_expected[m]) begin
        $error("fold %0d overload %0b, expected %0b", m, fold.tag.overload, overload_expected[m]);
        errors++;
      end
      if (!check_overload && fold.tag.overload) begin
        $error("fold %0d flagged overloaded", m);
        errors++;
      end
      if (check_data && m >= FIRST_FOLD && m < FRAMES) begin
        for (int b = 0; b < PFB_BRANCHES; b++) begin
          logic [2*FOLD_W-1:0] word = fold_words[(m - FIRST_FOLD) * PFB_BRANCHES + b];
          if (fold.re[b] !== word[2*FOLD_W-1:FOLD_W] || fold.im[b] !== word[FOLD_W-1:0]) begin
            if (mismatches < 8) begin
              $error("fold %0d branch %0d: (%0d, %0d), expected (%0d, %0d)", m, b,
                     fold.re[b], fold.im[b], $signed(word[2*FOLD_W-1:FOLD_W]), $signed(word[FOLD_W-1:0]));
            end
            mismatches++;
          end
        end
      end
    end
    if (mismatches != 0) begin
      $error("%0d fold values differ", mismatches);
      errors++;
    end
  endtask

  task automatic check_budget();
    if (issue_runs == 0 || max_issue_length > PFB_MAC_BUDGET) begin
      $error("MAC issue length %0d over %0d folds, budget %0d", max_issue_length, issue_runs,
             PFB_MAC_BUDGET);
      errors++;
    end
    $display("MAC issue length %0d clocks per fold, budget %0d of %0d", max_issue_length,
             PFB_MAC_BUDGET, PFB_FRAME_CLOCKS);
    $display("last sample of a PFB frame to fold point 0: %0d clocks, to point 255: %0d clocks",
             first_latency, max_latency);
    if (max_latency > PFB_FRAME_CLOCKS) begin
      $error("fold leaves %0d clocks after its last sample", max_latency);
      errors++;
    end
  endtask

  function automatic int count_events(input event_type_e kind);
    int count = 0;
    foreach (posted[i]) begin
      if (posted[i].kind == kind) begin
        count++;
      end
    end
    return count;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_fold(input string name);
    load_case(name);
    load_coef();
    run <= 1'b1;
    send(0, SAMPLES);
    finish_run();
    check_folds(0, FRAMES, 1'b1);
    check_budget();
    if (overflow_flag || posted.size() != 0) begin
      $error("overflow flag %0b, %0d events", overflow_flag, posted.size());
      errors++;
    end
  endtask

  task automatic test_overflow_burst();
    int restart_index;
    load_case("random");
    load_coef();
    run <= 1'b1;
    send(0, 30 * PFB_DECIMATION);
    while (!dut.issuing) begin
      @(posedge clk);
    end
    send(30 * PFB_DECIMATION, BURST, 1'b1);
    send(30 * PFB_DECIMATION + BURST, 200);
    if (!overflow_flag || overflow_count == 0 || overflow_count > BURST) begin
      $error("overflow flag %0b count %0d after a burst of %0d", overflow_flag, overflow_count,
             BURST);
      errors++;
    end
    if (count_events(EVENT_INPUT_OVERFLOW) != 1 || posted[0].info != 28'd1) begin
      $error("%0d overflow events, first with count %0d", count_events(EVENT_INPUT_OVERFLOW),
             posted[0].info);
      errors++;
    end
    $display("burst of %0d samples: %0d dropped", BURST, overflow_count);
    finish_run();

    overflow_clear <= 1'b1;
    @(posedge clk);
    overflow_clear <= 1'b0;
    @(posedge clk);
    if (overflow_flag || overflow_count != 0) begin
      $error("overflow not cleared");
      errors++;
    end

    // A clean run afterwards is bit exact again
    restart_index = received.size();
    run <= 1'b1;
    send(0, SAMPLES);
    finish_run();
    check_folds(restart_index, FRAMES, 1'b1);
  endtask

  task automatic test_overload();
    bit          expected [FRAMES];
    int          hits;
    int          position;
    int          windows;
    logic [15:0] sample_re;
    logic [15:0] sample_im;
    int          flagged;

    load_case("tone");
    overload_cfg.threshold = 16'd16380;
    overload_cfg.window    = 16'd200;
    overload_cfg.limit     = 16'd6;
    for (int i = 0; i < 5; i++) begin
      user_bits[30 * PFB_DECIMATION + 10 + 2 * i] = 1'b1;
    end

    // Reference detector
    hits     = 0;
    position = 0;
    windows  = 0;
    for (int m = 0; m < FRAMES; m++) begin
      expected[m] = 1'b0;
    end
    for (int i = 0; i < SAMPLES; i++) begin
      bit hit;
      sample_re = input_words[i][15:0];
      sample_im = input_words[i][31:16];
      hit = user_bits[i]
            || ($signed(sample_re) >= int'(overload_cfg.threshold))
            || ($signed(sample_re) <= -int'(overload_cfg.threshold))
            || ($signed(sample_im) >= int'(overload_cfg.threshold))
            || ($signed(sample_im) <= -int'(overload_cfg.threshold));
      hits += int'(hit);
      if (hits >= int'(overload_cfg.limit)) begin
        expected[i / PFB_DECIMATION] = 1'b1;
        windows += int'(hits == int'(overload_cfg.limit) && hit);
      end
      position++;
      if (position == int'(overload_cfg.window)) begin
        position = 0;
        hits     = 0;
      end
    end
    flagged = 0;
    foreach (expected[m]) begin
      flagged += int'(expected[m]);
    end
    $display("reference detector flags %0d of %0d frames", flagged, FRAMES);
    if (flagged == 0 || flagged == FRAMES) begin
      $error("overload stimulus does not separate frames");
      errors++;
    end

    load_coef();
    run <= 1'b1;
    fork
      send(0, SAMPLES);
      begin
        // A clear that meets an overloaded sample is lost, so no second event
        @(posedge overload_flag);
        do begin
          @(negedge clk);
        end while (!(dut.u_overload.hit_valid && dut.u_overload.over));
        overload_clear = 1'b1;
        @(negedge clk);
        overload_clear = 1'b0;
        if (!overload_flag) begin
          $error("overload flag cleared in the clock of an overloaded sample");
          errors++;
        end
      end
    join
    finish_run();
    check_folds(0, FRAMES, 1'b1, 1'b1, expected);
    if (!overload_flag || count_events(EVENT_ADC_OVERLOAD) != 1 || posted[0].info != 28'd1) begin
      $error("overload flag %0b, %0d events", overload_flag, count_events(EVENT_ADC_OVERLOAD));
      errors++;
    end
    if (dut.overload_windows != 16'(windows)) begin
      $error("%0d overloaded windows counted, %0d expected", dut.overload_windows, windows);
      errors++;
    end

    overload_clear <= 1'b1;
    @(posedge clk);
    overload_clear <= 1'b0;
    @(posedge clk);
    if (overload_flag) begin
      $error("overload flag not cleared");
      errors++;
    end
  endtask

  task automatic test_run_restart();
    int second;
    load_case("random");
    load_coef();

    // Stop in the middle of PFB frame 7, whose samples are discarded
    run <= 1'b1;
    send(0, 1000);
    repeat (3) @(posedge clk);
    run <= 1'b0;
    send(1000, 300);
    wait_stopped();
    check_folds(0, 7, 1'b0);
    if (overflow_flag) begin
      $error("samples dropped around the stop");
      errors++;
    end

    // Input while stopped is discarded
    send(1300, 200);
    repeat (2000) @(posedge clk);
    if (received.size() != 7) begin
      $error("%0d folds after a stopped period", received.size());
      errors++;
    end

    // Restart numbers PFB frames from 0 again
    second = received.size();
    run <= 1'b1;
    send(0, SAMPLES);
    finish_run();
    check_folds(second, FRAMES, 1'b1);
    check_budget();
  endtask

  task automatic test_coef_refused();
    bit          error;
    logic [31:0] rdata;
    load_case("random");
    load_coef();

    access(1'b0, 5, '0, error, rdata);
    if (error || rdata != 32'(coef_words[5][PFB_COEF_W-1:0])) begin
      $error("read back %h error %0b, expected %h", rdata, error, coef_words[5]);
      errors++;
    end
    access(1'b1, PFB_TAPS, 32'h1, error, rdata);
    if (!error) begin
      $error("write past the last tap accepted");
      errors++;
    end

    run <= 1'b1;
    repeat (5) @(posedge clk);
    access(1'b1, 5, 32'h0001_2345, error, rdata);
    if (!error) begin
      $error("coefficient write accepted while running");
      errors++;
    end
    access(1'b0, 5, '0, error, rdata);
    if (!error) begin
      $error("coefficient read accepted while running");
      errors++;
    end
    send(0, SAMPLES);
    finish_run();
    check_folds(0, FRAMES, 1'b1);

    access(1'b0, 5, '0, error, rdata);
    if (error || rdata != 32'(coef_words[5][PFB_COEF_W-1:0])) begin
      $error("coefficient changed by a refused write: %h", rdata);
      errors++;
    end
    access(1'b1, 5, 32'h0001_2345, error, rdata);
    access(1'b0, 5, '0, error, rdata);
    if (error || rdata != (32'h0001_2345 & ((32'd1 << PFB_COEF_W) - 1))) begin
      $error("coefficient write while stopped read back %h", rdata);
      errors++;
    end
  endtask

  task automatic test_reset_traffic(int reset_clocks);
    bit          error;
    logic [31:0] rdata;
    int          fold_count;
    load_case("random");
    load_coef();
    run <= 1'b1;
    send(0, 29 * PFB_DECIMATION);

    // Reset in the middle of a fold while samples keep coming
    fork
      send(29 * PFB_DECIMATION, 200);
      begin
        while (!dut.issuing) begin
          @(posedge clk);
        end
        repeat (100) @(posedge clk);
        rst_n <= 1'b0;
        run   <= 1'b0;
        @(posedge clk);
        if (s_axis_tready) begin
          $error("tready high in reset");
          errors++;
        end
        repeat (reset_clocks - 1) @(posedge clk);
        rst_n <= 1'b1;
        fold_count = received.size();

        // Access in the first clock after reset
        access(1'b1, 7, coef_words[7], error, rdata);
        if (error || !stopped || overflow_flag || overload_flag) begin
          $error("after reset: error %0b stopped %0b flags %0b %0b", error, stopped,
                 overflow_flag, overload_flag);
          errors++;
        end
      end
    join
    repeat (2000) @(posedge clk);
    if (received.size() != fold_count || !s_axis_tready) begin
      $error("%0d folds after reset without RUN, tready %0b", received.size() - fold_count,
             s_axis_tready);
      errors++;
    end

    // Nothing relies on the memory content, so the prototype is loaded again
    load_coef();
    fold_count = received.size();
    run <= 1'b1;
    send(0, SAMPLES);
    finish_run();
    check_folds(fold_count, FRAMES, 1'b1);
  endtask

  // Frame counters wrap at 512 PFB frames, and RUN start is flagged once
  task automatic test_long_run();
    load_case("random");
    load_coef();
    run <= 1'b1;
    send(0, LONG_FRAMES * PFB_DECIMATION);
    finish_run();
    check_folds(0, LONG_FRAMES, 1'b1);
    check_budget();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "fold_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/pfb/vectors";
    void'($urandom(seed));

    cycle             = 0;
    errors            = 0;
    issue_length      = 0;
    max_issue_length  = 0;
    issue_runs        = 0;
    rst_n             = 1'b0;
    run               = 1'b0;
    overload_cfg      = '{threshold: 16'hffff, window: 16'd1024, limit: 16'd1024};
    overflow_clear    = 1'b0;
    overload_clear    = 1'b0;
    s_axis_tvalid     = 1'b0;
    s_axis_tdata      = '0;
    s_axis_tuser      = 1'b0;
    coef_access.req   = 1'b0;
    coef_access.write = 1'b0;
    coef_access.index = '0;
    coef_access.wdata = '0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);

    case (test_name)
      "fold_random":    test_fold("random");
      "fold_tone":      test_fold("tone");
      "overflow_burst": test_overflow_burst();
      "overload":       test_overload();
      "run_restart":    test_run_restart();
      "coef_refused":   test_coef_refused();
      "reset_traffic":  test_reset_traffic(5);
      "reset_one":      test_reset_traffic(1);
      "long_run":       test_long_run();
      default:          $fatal(1, "unknown test %s", test_name);
    endcase

    if (errors != 0) begin
      $fatal(1, "TEST FAILED %s with %0d errors", test_name, errors);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
