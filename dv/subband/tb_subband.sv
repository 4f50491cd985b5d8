// =============================================================================
// tb_subband.sv : unit testbench of the sub-band frame buffer
// =============================================================================

module tb_subband;

  import gdc_pkg::*;

  localparam int F0        = FIRST_PRIMED_PFB_FRAME;
  localparam int FRAMES    = F0 + FRAME_PFB_FRAMES + 4 * SLOT_PFB_FRAMES + 1;
  localparam int MAX_JOBS  = 64;
  localparam int ISSUED    = 9;
  localparam int WATCHDOG  = 4_000_000;

  // Shortest frame spacing at which a job ends before the next slot
  localparam int MIN_PERIOD = (SUB_DEPTH + 64) / SLOT_PFB_FRAMES > PFB_BRANCHES
                              ? (SUB_DEPTH + 64) / SLOT_PFB_FRAMES : PFB_BRANCHES;
  localparam int PERIOD     = MIN_PERIOD > 300 ? MIN_PERIOD : 300;
  localparam int SAMPLE_W  = 2 * SUB_W;

  `include "tb_subband_harness.svh"

  // ===========================================================================
  // Vectors
  // ===========================================================================

  string               vectors;
  string               test_name;
  int                  seed;
  logic [SAMPLE_W-1:0] input_words [FRAMES * SUBBANDS];
  logic                overload_bits [FRAMES];
  logic [31:0]         job_lines [MAX_JOBS][4];
  logic [SAMPLE_W-1:0] expected_words [MAX_JOBS * SUB_DEPTH];
  logic [7:0]          issued [ISSUED];
  int                  job_total;
  int                  errors;
  longint              cycle;

  task automatic load_vectors();
    int    handle;
    int    end_frame;
    int    subband;
    int    frame;
    int    flagged;
    $readmemh({vectors, "/subband_input.hex"}, input_words);
    $readmemh({vectors, "/subband_overload.hex"}, overload_bits);
    $readmemh({vectors, "/subband_expected.hex"}, expected_words);
    $readmemh({vectors, "/subband_issued.hex"}, issued);
    handle = $fopen({vectors, "/subband_jobs.hex"}, "r");
    if (handle == 0) begin
      $fatal(1, "no job list in %s", vectors);
    end
    job_total = 0;
    while ($fscanf(handle, "%h %h %h %h", end_frame, subband, frame, flagged) == 4) begin
      job_lines[job_total] = '{end_frame, subband, frame, flagged};
      job_total++;
    end
    $fclose(handle);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired in %s", test_name);
    end
  end

  // ===========================================================================
  // FFT output model
  // ===========================================================================

  int     frame_period_min;
  int     frame_period_max;
  int     valid_percent;
  longint frame_end_cycle [$];
  int     run_frames;

  function automatic logic [SUBBAND_W-1:0] reverse(input int value);
    for (int i = 0; i < SUBBAND_W; i++) begin
      reverse[i] = value[SUBBAND_W-1-i];
    end
  endfunction

  // Valid is only lowered where the stream pauses
  task automatic idle(input int clocks);
    subbands.valid <= 1'b0;
    repeat (clocks) @(posedge clk);
  endtask

  // One PFB frame of 256 sub-band samples, natural order
  task automatic send_frame(input int m);
    longint    begin_cycle = cycle;
    int        period = $urandom_range(frame_period_min, frame_period_max);
    fold_tag_t tag;
    tag.pfb_frame = PFB_FRAME_W'(m);
    tag.overload  = overload_bits[m];
    tag.run_start = (m == 0);
    for (int k = 0; k < PFB_BRANCHES; k++) begin
      while ($urandom_range(99, 0) >= valid_percent) begin
        subbands.valid <= 1'b0;
        @(posedge clk);
      end
      subbands.valid <= 1'b1;
      subbands.index <= 8'(k);
      subbands.first <= (k == 0);
      subbands.last  <= (k == PFB_BRANCHES - 1);
      subbands.tag   <= tag;
      if (k < SUBBANDS) begin
        subbands.re <= input_words[m * SUBBANDS + k][SUB_W-1:0];
        subbands.im <= input_words[m * SUBBANDS + k][SAMPLE_W-1:SUB_W];
      end else begin
        subbands.re <= SUB_W'($urandom);
        subbands.im <= SUB_W'($urandom);
      end
      @(posedge clk);
    end
    frame_end_cycle.push_back(cycle);
    if (cycle - begin_cycle < period) begin
      idle(int'(period - (cycle - begin_cycle)));
    end
  endtask

  // ===========================================================================
  // Stub scheduler and slot check
  // ===========================================================================

  typedef struct {
    int     pfb_frame;
    int     subband;
    longint cycle;
  } issue_t;

  issue_t issues [$];
  int     starts;
  int     primed_starts;
  int     next_start_frame;

  function automatic bit chosen(input int subband);
    foreach (issued[i]) begin
      if (int'(issued[i]) == subband) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // PFB frame P that begins after the frame end seen at this start
  always @(posedge clk) begin
    slots.issue <= 1'b0;
    if (slots.start) begin
      int p;
      int position;
      int number;
      int slot_number;
      p           = run_frames;
      position    = ((p - F0) % FRAME_PFB_FRAMES + FRAME_PFB_FRAMES) % FRAME_PFB_FRAMES;
      number      = (p - F0 >= 0) ? (p - F0) / FRAME_PFB_FRAMES
                                  : -((F0 - p + FRAME_PFB_FRAMES - 1) / FRAME_PFB_FRAMES);
      slot_number = position / SLOT_PFB_FRAMES;
      starts++;
      if (position % SLOT_PFB_FRAMES != 0 || p < next_start_frame
          || slots.slot != SUBBAND_W'(slot_number)
          || slots.subband != reverse(slot_number)
          || slots.frame != FRAME_NUMBER_W'(number)
          || slots.primed != (p >= F0)) begin
        $error("start at PFB frame %0d: slot %0d sub-band %0d frame %0d primed %0b", p,
               slots.slot, slots.subband, slots.frame, slots.primed);
        errors++;
      end
      next_start_frame = p + SLOT_PFB_FRAMES;
      if (slots.primed) begin
        primed_starts++;
        if (chosen(int'(slots.subband))) begin
          slots.issue <= 1'b1;
          issues.push_back('{pfb_frame: p, subband: int'(slots.subband), cycle: cycle});
        end
      end
    end
  end

  // Frames seen by the buffer, counted on the stream
  always @(posedge clk) begin
    fold_tag_t tag;
    tag = fold_tag_t'(subbands.tag);
    if (subbands.valid && subbands.last) begin
      run_frames <= tag.run_start ? 1 : run_frames + 1;
    end
  end

  // ===========================================================================
  // Job monitor
  // ===========================================================================

  int     jobs_checked;
  int     job_index;
  int     mismatches;
  longint max_start_delay;

  always @(posedge clk) begin
    if (jobs.valid) begin
      fwd_tag_t tag;
      tag = fwd_tag_t'(jobs.tag);
      if (jobs.first) begin
        issue_t issue;
        longint delay;
        mismatches = 0;
        if (issues.size() == 0) begin
          $error("job output without an issue");
          errors++;
        end else begin
          issue = issues.pop_front();
          delay = cycle - frame_end_cycle[issue.pfb_frame - 1];
          max_start_delay = (delay > max_start_delay) ? delay : max_start_delay;
          if (delay > PFB_FRAME_CLOCKS) begin
            $error("job of sub-band %0d starts %0d clocks after its slot", issue.subband, delay);
            errors++;
          end
        end
        if (job_index >= job_total || job_lines[job_index][0] != issue.pfb_frame
            || job_lines[job_index][1] != issue.subband) begin
          $error("job %0d at PFB frame %0d sub-band %0d not in the expected list", job_index,
                 issue.pfb_frame, issue.subband);
          errors++;
        end
      end
      if (job_index < job_total) begin
        logic [SAMPLE_W-1:0] word;
        word = expected_words[job_index * SUB_DEPTH + int'(jobs.index)];
        if (jobs.re !== word[SUB_W-1:0] || jobs.im !== word[SAMPLE_W-1:SUB_W]) begin
          if (mismatches < 4) begin
            $error("job %0d sample %0d: (%0d, %0d), expected (%0d, %0d)", job_index, jobs.index,
                   jobs.re, jobs.im, $signed(word[SUB_W-1:0]), $signed(word[SAMPLE_W-1:SUB_W]));
          end
          mismatches++;
          errors++;
        end
        if (jobs.first && (tag.subband != SUBBAND_W'(job_lines[job_index][1])
                           || tag.frame != FRAME_NUMBER_W'(job_lines[job_index][2])
                           || tag.overload != job_lines[job_index][3][0])) begin
          $error("job %0d tag sub-band %0d frame %0d overload %0b", job_index, tag.subband,
                 tag.frame, tag.overload);
          errors++;
        end
      end
      if (jobs.last) begin
        if (!slots.done) begin
          $error("no done with the last job sample");
          errors++;
        end
        jobs_checked++;
        job_index++;
      end
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic run_frames_from(input int first, input int count);
    for (int m = first; m < first + count; m++) begin
      send_frame(m);
    end
  endtask

  task automatic drain();
    idle(2 * SUB_DEPTH);
  endtask

  task automatic check_all_jobs();
    if (jobs_checked != job_total || issues.size() != 0) begin
      $error("%0d of %0d jobs seen, %0d issues open", jobs_checked, job_total, issues.size());
      errors++;
    end
    $display("%0d starts, %0d primed, %0d jobs, latest start %0d clocks after the slot", starts,
             primed_starts, jobs_checked, max_start_delay);
  endtask

  task automatic test_forward_jobs();
    run <= 1'b1;
    run_frames_from(0, FRAMES);
    drain();
    check_all_jobs();
  endtask

  task automatic test_run_stop();
    int stop_frame = int'(job_lines[3][0]);

    // Stop in the middle of the fourth job, which completes
    run <= 1'b1;
    run_frames_from(0, stop_frame);
    idle(300);
    run <= 1'b0;
    run_frames_from(stop_frame, 2 * SLOT_PFB_FRAMES);
    drain();
    if (jobs_checked != 4 || issues.size() != 0) begin
      $error("%0d jobs after the stop, 4 expected", jobs_checked);
      errors++;
    end
    begin
      int stopped_starts = starts;
      run_frames_from(stop_frame + 2 * SLOT_PFB_FRAMES, SLOT_PFB_FRAMES);
      if (starts != stopped_starts) begin
        $error("slot starts while RUN is 0");
        errors++;
      end
    end

    // A restart primes again from PFB frame 0
    check_primed_run("restart");
  endtask

  // Run from PFB frame 0, two jobs after priming
  task automatic check_primed_run(input string after);
    frame_end_cycle.delete();
    job_index        = 0;
    jobs_checked     = 0;
    primed_starts    = 0;
    next_start_frame = 0;
    run <= 1'b1;
    run_frames_from(0, F0 + 3 * SLOT_PFB_FRAMES);
    drain();
    if (jobs_checked != 2 || primed_starts != 4) begin
      $error("after %s %0d jobs and %0d primed starts", after, jobs_checked, primed_starts);
      errors++;
    end
  endtask

  task automatic test_reset_traffic(input int reset_clocks);
    int stop_frame = int'(job_lines[1][0]);
    int stopped_starts;

    // Reset during the second job, between two PFB frames
    run <= 1'b1;
    run_frames_from(0, stop_frame);
    if (!dut.job_active) begin
      $error("no job running at the reset");
      errors++;
    end
    rst_n <= 1'b0;
    run   <= 1'b0;
    idle(reset_clocks);
    rst_n <= 1'b1;
    issues.delete();
    stopped_starts = starts;
    jobs_checked   = 0;
    run_frames_from(stop_frame, 2 * SLOT_PFB_FRAMES);
    drain();
    if (jobs_checked != 0 || starts != stopped_starts) begin
      $error("%0d jobs and %0d starts after reset without RUN", jobs_checked,
             starts - stopped_starts);
      errors++;
    end

    // The next run primes from PFB frame 0 and is exact again
    check_primed_run("reset");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "forward_jobs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/subband/vectors";
    void'($urandom(seed));
    load_vectors();

    cycle            = 0;
    errors           = 0;
    starts           = 0;
    primed_starts    = 0;
    next_start_frame = 0;
    jobs_checked     = 0;
    job_index        = 0;
    max_start_delay  = 0;
    run_frames       = 0;
    frame_period_min = PERIOD;
    frame_period_max = PERIOD;
    valid_percent    = 100;
    reset_links();

    case (test_name)
      "forward_jobs": test_forward_jobs();
      "stream_gaps": begin
        frame_period_min = MIN_PERIOD;
        frame_period_max = MIN_PERIOD + 160;
        valid_percent    = 80;
        test_forward_jobs();
      end
      "min_spacing": begin
        frame_period_min = MIN_PERIOD;
        frame_period_max = MIN_PERIOD;
        test_forward_jobs();
      end
      "run_stop":     test_run_stop();
      "reset_traffic": test_reset_traffic(4);
      "reset_one":     test_reset_traffic(1);
      default:        $fatal(1, "unknown test %s", test_name);
    endcase

    if (errors != 0) begin
      $fatal(1, "TEST FAILED %s with %0d errors", test_name, errors);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
