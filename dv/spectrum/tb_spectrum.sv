// =============================================================================
// tb_spectrum.sv : spectrum select testbench
// =============================================================================

module tb_spectrum;

  import gdc_pkg::*;

  localparam int WATCHDOG_CLOCKS = 400000;
  localparam int MAX_STEPS       = 64;

  // A read waits out the current window, takes one free clock and returns
  // after the RAM latency
  localparam int ACCESS_CLOCKS_MAX = PROFILE_BINS + RAM_READ_LATENCY + 2;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  gdc_stream_if #(.W(SPEC_W), .INDEX_W(BIN_W), .TAG_W($bits(fwd_tag_t))) spectrum (.clk(clk));
  gdc_stream_if #(.W(WINDOW_W), .INDEX_W(7), .TAG_W(JOB_DESC_W)) window (.clk(clk));
  gdc_spectrum_if pool (.clk(clk));
  gdc_job_if jobs (.clk(clk));
  gdc_access_if #(.INDEX_W(12), .DATA_W(32)) profile (.clk(clk));

  gdc_spectrum_select dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .spectrum_in (spectrum.sink),
    .pool        (pool.pool),
    .job_in      (jobs.sink),
    .profile     (profile.completer),
    .window      (window.source)
  );

  // ===========================================================================
  // Vectors
  // ===========================================================================

  typedef struct {
    string kind;
    int    number;
    int    a;
    int    b;
    int    c;
    int    d;
    int    e;
    int    aborted;
  } step_t;

  string test_name;
  string vector_dir;
  int    seed;
  int    contiguous;
  int    accesses;
  int    job_gap;
  int    profile_table [PROFILES][PROFILE_BINS];
  int    spectrum_re [][SPEC_BINS];
  int    spectrum_im [][SPEC_BINS];
  step_t steps [$];
  int    expected_re [$];
  int    expected_im [$];

  task automatic read_vectors();
    int file;
    int count;
    step_t step;
    file = $fopen({vector_dir, "/", test_name, ".stim"}, "r");
    if (file == 0) $fatal(1, "cannot open stimulus for %s", test_name);
    void'($fscanf(file, "%d %d %d", contiguous, accesses, job_gap));
    for (int p = 0; p < PROFILES; p++) begin
      for (int b = 0; b < PROFILE_BINS; b++) begin
        void'($fscanf(file, "%d", profile_table[p][b]));
      end
    end
    void'($fscanf(file, "%d", count));
    spectrum_re = new[count];
    spectrum_im = new[count];
    for (int s = 0; s < count; s++) begin
      for (int b = 0; b < SPEC_BINS; b++) begin
        void'($fscanf(file, "%d %d", spectrum_re[s][b], spectrum_im[s][b]));
      end
    end
    void'($fscanf(file, "%d", count));
    repeat (count) begin
      void'($fscanf(file, "%s %d %d %d %d %d %d %d", step.kind, step.number, step.a, step.b,
                    step.c, step.d, step.e, step.aborted));
      steps.push_back(step);
    end
    $fclose(file);

    file = $fopen({vector_dir, "/", test_name, ".exp"}, "r");
    if (file == 0) $fatal(1, "cannot open expected windows for %s", test_name);
    void'($fscanf(file, "%d", count));
    repeat (count) begin
      int re;
      int im;
      void'($fscanf(file, "%d %d", re, im));
      expected_re.push_back(re);
      expected_im.push_back(im);
    end
    $fclose(file);
  endtask

  int errors = 0;
  int checked = 0;
  int last_first_clock = -1;
  int clock_count = 0;
  int resets_done = 0;
  bit in_reset = 1'b0;
  int reset_threshold = -1;

  // ===========================================================================
  // Pool status
  // ===========================================================================

  int              completed_buffer [MAX_STEPS];
  bit              completed [MAX_STEPS];
  bit              forward_done [MAX_STEPS];
  int              forward_number;
  fwd_tag_t        forward_tag;
  bit              expect_drop;
  bit              seen_overrun;
  int              release_count [SPEC_POOL];
  int              windows_done = 0;

  always @(posedge clk) begin
    if (rst_n && pool.complete) begin
      if (expect_drop) begin
        $error("spectrum %0d completed, expected a drop", forward_number);
        errors++;
      end
      if (pool.subband != forward_tag.subband || pool.frame != forward_tag.frame
          || pool.overload != forward_tag.overload) begin
        $error("spectrum %0d completed with wrong sub-band, frame or overload", forward_number);
        errors++;
      end
      completed_buffer[forward_number] = int'(pool.buffer);
      completed[forward_number]        = 1'b1;
    end
    if (rst_n && pool.overrun) begin
      if (!expect_drop || pool.overrun_subband != forward_tag.subband) begin
        $error("unexpected overrun for spectrum %0d", forward_number);
        errors++;
      end
      seen_overrun = 1'b1;
    end
    if (rst_n && pool.release_valid) begin
      release_count[pool.release_buffer]++;
    end
  end

  // ===========================================================================
  // Forward jobs
  // ===========================================================================

  task automatic send_spectrum(step_t step);
    int number;
    number             = step.number;
    forward_number     = number;
    expect_drop        = (step.e != 0);
    seen_overrun       = 1'b0;
    forward_tag        = '0;
    forward_tag.subband  = SUBBAND_W'(step.a);
    forward_tag.frame    = FRAME_NUMBER_W'(step.b);
    forward_tag.overload = step.c[0];
    for (int position = 0; position < SPEC_BINS; position++) begin
      logic [BIN_W-1:0] bin;
      bin = {<<{BIN_W'(position)}};
      spectrum.valid <= 1'b1;
      spectrum.index <= bin;
      spectrum.re    <= SPEC_W'(spectrum_re[number][bin]);
      spectrum.im    <= SPEC_W'(spectrum_im[number][bin]);
      spectrum.first <= (position == 0);
      spectrum.last  <= (position == SPEC_BINS - 1);
      spectrum.tag   <= forward_tag;
      @(posedge clk);
      if ($urandom_range(7) == 0) begin
        spectrum.valid <= 1'b0;
        @(posedge clk);
      end
    end
    spectrum.valid <= 1'b0;
    repeat (3) @(posedge clk);
    if (expect_drop && !seen_overrun) begin
      $error("spectrum %0d: expected a drop with an overrun", number);
      errors++;
    end
    forward_done[number] = 1'b1;
  endtask

  task automatic forward_thread();
    foreach (steps[index]) begin
      if (steps[index].kind == "F") begin
        while (resets_done < resets_before(index)) @(posedge clk);
        while (windows_done < steps[index].d) @(posedge clk);
        send_spectrum(steps[index]);
      end
    end
  endtask

  // ===========================================================================
  // Channel jobs
  // ===========================================================================

  job_desc_t issued [$];

  function automatic int resets_before(int index);
    int count;
    count = 0;
    for (int earlier = 0; earlier < index; earlier++) begin
      if (steps[earlier].kind == "R") count++;
    end
    return count;
  endfunction

  // Bins before the reset are checked, the aborted ones after it are not
  function automatic int checked_before_reset(int index);
    int count;
    count = 0;
    for (int earlier = 0; earlier < index; earlier++) begin
      if (steps[earlier].kind == "C" && steps[earlier].aborted == 0) count += PROFILE_BINS;
    end
    return count;
  endfunction

  task automatic reset_thread();
    int rdata;
    bit error;
    foreach (steps[index]) begin
      if (steps[index].kind == "R") begin
        reset_threshold = checked_before_reset(index);
        while (checked < reset_threshold) @(posedge clk);
        for (int seen = 0; seen < steps[index].a; ) begin
          @(posedge clk);
          if (window.valid) seen++;
        end
        in_reset = 1'b1;
        rst_n <= 1'b0;
        repeat (steps[index].b) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        in_reset = 1'b0;
        reset_threshold = -1;
        resets_done++;
        access(1'b0, 5 * PROFILE_BINS + 7, 0, rdata, error);
        if (error || rdata != profile_table[5][7]) begin
          $error("profile read in the first cycle after reset returned %08h", rdata);
          errors++;
        end
      end
    end
  endtask

  task automatic channel_thread();
    foreach (steps[index]) begin
      if (steps[index].kind == "C") begin
        job_desc_t desc;
        bit        ready_now;
        int        wait_clocks;
        ready_now = completed[steps[index].number] && resets_done >= resets_before(index);
        for (int earlier = 0; earlier < index; earlier++) begin
          if (steps[earlier].kind == "F" && !forward_done[steps[earlier].number]) ready_now = 0;
        end
        wait_clocks = (job_gap > 0) ? $urandom_range(job_gap) : 0;
        // Valid drops only when the next descriptor is not at hand
        if (!ready_now || wait_clocks > 0) begin
          jobs.valid <= 1'b0;
          jobs.desc  <= job_desc_t'({$urandom, $urandom, $urandom});
          for (int earlier = 0; earlier < index; earlier++) begin
            if (steps[earlier].kind == "F") begin
              while (!forward_done[steps[earlier].number]) @(posedge clk);
            end
          end
          while (resets_done < resets_before(index)) @(posedge clk);
          while (!completed[steps[index].number]) @(posedge clk);
          repeat (wait_clocks) @(posedge clk);
        end
        desc                  = job_desc_t'({$urandom, $urandom, $urandom});
        desc.channel          = CHANNEL_W'(steps[index].a);
        desc.bin_offset       = BIN_OFFSET_W'(steps[index].b);
        desc.profile          = PROFILE_W'(steps[index].c);
        desc.frame            = FRAME_NUMBER_W'(steps[index].d);
        desc.last_of_spectrum = steps[index].e[0];
        desc.spectrum         = SPEC_BUF_W'(completed_buffer[steps[index].number]);
        jobs.valid <= 1'b1;
        jobs.desc  <= desc;
        @(posedge clk);
        while (!jobs.ready && !(steps[index].aborted != 0 && in_reset)) @(posedge clk);
        if (steps[index].aborted == 0) issued.push_back(desc);
      end
    end
    jobs.valid <= 1'b0;
  endtask

  // ===========================================================================
  // Window check
  // ===========================================================================


  always @(posedge clk) clock_count++;

  // Each profile access during the job stream may cost it one clock
  int spare_clocks = 0;

  always @(posedge clk) begin
    if (rst_n && profile.done && checked > 0) spare_clocks++;
  end

  always @(posedge clk) begin
    if (rst_n && window.valid && !(reset_threshold >= 0 && checked >= reset_threshold)) begin
      int position;
      position = checked % PROFILE_BINS;
      if (expected_re.size() == 0) begin
        $error("unexpected windowed bin");
        errors++;
      end else begin
        int want_re;
        int want_im;
        job_desc_t want_tag;
        want_re = expected_re.pop_front();
        want_im = expected_im.pop_front();
        want_tag = issued[checked / PROFILE_BINS];
        if (int'(window.re) != want_re || int'(window.im) != want_im
            || int'(window.index) != position) begin
          $error("job %0d bin %0d: expected (%0d, %0d), got index %0d (%0d, %0d)",
                 checked / PROFILE_BINS, position, want_re, want_im, window.index, window.re,
                 window.im);
          errors++;
        end
        if (window.first != (position == 0) || window.last != (position == PROFILE_BINS - 1)
            || job_desc_t'(window.tag) != want_tag) begin
          $error("job %0d bin %0d: wrong first, last or tag", checked / PROFILE_BINS, position);
          errors++;
        end
        if (position == 0 && contiguous != 0 && last_first_clock >= 0
            && issued[checked / PROFILE_BINS - 1].spectrum == want_tag.spectrum) begin
          int spacing;
          spacing = clock_count - last_first_clock;
          if (spacing == PROFILE_BINS + 1 && spare_clocks > 0) begin
            spare_clocks--;
          end else if (spacing != PROFILE_BINS) begin
            $error("job %0d started %0d clocks after the previous one", checked / PROFILE_BINS,
                   spacing);
            errors++;
          end
        end
        if (position == 0) last_first_clock = clock_count;
        if (position == PROFILE_BINS - 1) windows_done++;
        checked++;
      end
    end
  end

  // ===========================================================================
  // Profile access
  // ===========================================================================

  int access_clocks;
  int access_clocks_max = 0;
  int accesses_in_stream = 0;

  task automatic access(bit write, int index, int data, output int rdata, output bit error);
    int start;
    start = clock_count;
    profile.req   <= 1'b1;
    profile.write <= write;
    profile.index <= 12'(index);
    profile.wdata <= data;
    @(posedge clk);
    while (!profile.done) @(posedge clk);
    rdata = int'(profile.rdata);
    error = profile.error;
    access_clocks = clock_count - start;
    if (access_clocks > access_clocks_max) access_clocks_max = access_clocks;
    profile.req <= 1'b0;
    @(posedge clk);
  endtask

  task automatic load_profiles();
    int rdata;
    bit error;
    for (int p = 0; p < PROFILES; p++) begin
      for (int b = 0; b < PROFILE_BINS; b++) begin
        access(1'b1, p * PROFILE_BINS + b, profile_table[p][b] | 32'hFFFF_0000, rdata, error);
        if (error) begin
          $error("profile write %0d refused", p * PROFILE_BINS + b);
          errors++;
        end
      end
    end
  endtask

  function automatic int total_jobs();
    int count;
    count = 0;
    foreach (steps[index]) begin
      if (steps[index].kind == "C" && steps[index].aborted == 0) count++;
    end
    return count;
  endfunction

  // Reads while the job stream runs, each within the access bound
  task automatic stream_access_thread();
    int rdata;
    bit error;
    int jobs;
    jobs = total_jobs();
    while (checked == 0) @(posedge clk);
    while (windows_done < jobs - 2) begin
      int index;
      repeat ($urandom_range(3)) @(posedge clk);
      index = $urandom_range(PROFILES * PROFILE_BINS - 1);
      access(1'b0, index, 0, rdata, error);
      accesses_in_stream++;
      if (error || rdata != profile_table[index / PROFILE_BINS][index % PROFILE_BINS]) begin
        $error("read of index %0d during jobs: expected %04h, got %08h", index,
               profile_table[index / PROFILE_BINS][index % PROFILE_BINS], rdata);
        errors++;
      end
      if (access_clocks > ACCESS_CLOCKS_MAX) begin
        $error("read of index %0d took %0d clocks, bound %0d", index, access_clocks,
               ACCESS_CLOCKS_MAX);
        errors++;
      end
    end
    if (accesses_in_stream < jobs / 2) begin
      $error("only %0d reads during %0d jobs", accesses_in_stream, jobs);
      errors++;
    end
    $display("%0d reads during %0d jobs, longest %0d clocks", accesses_in_stream, jobs,
             access_clocks_max);
  endtask

  task automatic access_thread();
    int rdata;
    bit error;
    repeat (200) begin
      int index;
      repeat ($urandom_range(40)) @(posedge clk);
      index = $urandom_range(PROFILES * PROFILE_BINS + 20);
      access(1'b0, index, 0, rdata, error);
      if (index >= PROFILES * PROFILE_BINS) begin
        if (!error) begin
          $error("read of index %0d not refused", index);
          errors++;
        end
      end else if (error || rdata != profile_table[index / PROFILE_BINS][index % PROFILE_BINS]) begin
        $error("read of index %0d: expected %04h, got %08h", index,
               profile_table[index / PROFILE_BINS][index % PROFILE_BINS], rdata);
        errors++;
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test");
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/spectrum/vectors";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_vectors();

    rst_n          = 1'b0;
    spectrum.valid = 1'b0;
    jobs.valid     = 1'b0;
    profile.req    = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    load_profiles();
    fork
      forward_thread();
      channel_thread();
      if (accesses == 1) access_thread();
      if (accesses == 2) stream_access_thread();
      reset_thread();
    join
    for (int clock = 0; clock < 1000 && expected_re.size() != 0; clock++) @(posedge clk);
    repeat (20) @(posedge clk);

    if (expected_re.size() != 0) begin
      $error("%0d windowed bins never came out", expected_re.size());
      errors++;
    end
    check_releases();
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED %s (%0d bins)", test_name, checked);
    $finish;
  end

  task automatic check_releases();
    int total;
    int lists;
    total = 0;
    lists = 0;
    foreach (release_count[buffer]) total += release_count[buffer];
    foreach (steps[index]) begin
      if (steps[index].kind == "C" && steps[index].e != 0 && steps[index].aborted == 0) lists++;
    end
    if (total != lists) begin
      $error("%0d releases for %0d job lists", total, lists);
      errors++;
    end
  endtask

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
