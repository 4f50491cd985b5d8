// =============================================================================
// tb_tx_place.sv : placement, inverse transform and overlap-add testbench
// =============================================================================

module tb_tx_place;

  import gdc_pkg::*;
  import gdc_tx_pkg::*;

  localparam int WATCHDOG_CLOCKS = 3_000_000;
  localparam int CHAN_BINS       = TX_JOB_POINTS;
  localparam int TICK_MIN        = 620;
  localparam int TICK_SPREAD     = 80;
  localparam int DRAIN_CLOCKS    = 4000;
  localparam int BRANCHES        = 256;

  logic clk = 1'b0;
  logic rst_n;
  logic run;
  logic overrun_pulse;

  always #1 clk = !clk;

  gdc_stream_if #(.W(TX_CHAN_BIN_W), .INDEX_W(7), .TAG_W(TX_CHAN_TAG_W)) chan (.clk(clk));
  gdc_access_if #(.INDEX_W(10), .DATA_W(32)) profile (.clk(clk));
  gdc_tx_inverse_if inverse (.clk(clk));
  gdc_stream_if #(.W(TX_POOL_W), .INDEX_W(TX_BIN_W), .TAG_W(TX_BLOCK_TAG_W)) spectrum (.clk(clk));
  gdc_stream_if #(.W(TX_SUB_W), .INDEX_W(TX_BIN_W), .TAG_W(TX_BLOCK_TAG_W)) block (.clk(clk));
  gdc_tx_timeline_if timeline (.clk(clk));
  gdc_stream_if #(.W(TX_SUB_W), .INDEX_W(8), .TAG_W(1)) samples (.clk(clk));
  gdc_event_if events (.clk(clk));

  gdc_tx_place u_place (
    .clk          (clk),
    .rst_n        (rst_n),
    .bins_in      (chan.sink),
    .profile      (profile.completer),
    .inverse      (inverse.place),
    .spectrum_out (spectrum.source)
  );

  gdc_fft #(
    .POINTS        (TX_SPEC_BINS),
    .INVERSE       (1'b1),
    .W_IN          (TX_POOL_W),
    .W             (TX_FFT1024_W),
    .W_OUT         (TX_SUB_W),
    .OUT_SHIFT     (TX_SUB_SHIFT),
    .SHIFTS        (32'(TX_FFT1024_SHIFTS)),
    .NATURAL_ORDER (1'b0),
    .TAG_W         (TX_BLOCK_TAG_W),
    .ROUND_EVEN    (TX_FFT_EVEN),
    .PIPELINE      (1'b1)
  ) u_fft (
    .clk   (clk),
    .rst_n (rst_n),
    .in    (spectrum.sink),
    .out   (block.source)
  );

  gdc_tx_subband u_subband (
    .clk           (clk),
    .rst_n         (rst_n),
    .run           (run),
    .block_in      (block.sink),
    .timeline      (timeline.follower),
    .samples_out   (samples.source),
    .overrun_event (events.source),
    .overrun_pulse (overrun_pulse)
  );

  // ===========================================================================
  // Vectors
  // ===========================================================================

  typedef struct {
    int offset;
    int profile;
    int channel;
    int re [CHAN_BINS];
    int im [CHAN_BINS];
  } job_t;

  typedef struct {
    int segment;
    int tick;
    int subband;
    int frame;
    int empty;
    int gap;
    int aborted;
    int first_job;
    int jobs;
  } block_t;

  typedef struct {
    int subband;
    int frame;
    int empty;
    int aborted;
    int re [TX_SPEC_BINS];
    int im [TX_SPEC_BINS];
  } spectrum_t;

  string     test_name;
  int        reset_clocks;
  string     vector_dir;
  int        seed;
  int        reads;
  int        profile_table [PROFILES][CHAN_BINS];
  int        segment_start [];
  int        segment_ticks [];
  int        segment_reset [];
  block_t    blocks [$];
  job_t      jobs [$];
  spectrum_t expected_spectra [$];
  int        expected_count [];
  int        expected_re [int];
  int        expected_im [int];
  int        expected_events [$];
  int        segment_events [];

  task automatic read_vectors();
    int file;
    int code;
    int segments;
    int count;
    block_t entry;
    job_t job;
    spectrum_t spec;
    int sample_count;
    int event_count;
    int p;
    int branch;
    int re;
    int im;

    file = $fopen({vector_dir, "/", test_name, ".stim"}, "r");
    if (file == 0) $fatal(1, "cannot open stimulus for %s", test_name);
    code = $fscanf(file, "%d", reads);
    for (int k = 0; k < PROFILES; k++) begin
      for (int b = 0; b < CHAN_BINS; b++) begin
        code = $fscanf(file, "%d", profile_table[k][b]);
      end
    end
    code = $fscanf(file, "%d", segments);
    segment_start = new[segments];
    segment_ticks = new[segments];
    segment_reset = new[segments];
    for (int s = 0; s < segments; s++) begin
      code = $fscanf(file, "%d %d %d %d", segment_start[s], segment_ticks[s], segment_reset[s], count);
      for (int b = 0; b < count; b++) begin
        entry.segment = s;
        code = $fscanf(file, "%d %d %d %d %d %d %d", entry.tick, entry.subband, entry.frame,
                       entry.empty, entry.jobs, entry.gap, entry.aborted);
        entry.first_job = jobs.size();
        for (int j = 0; j < entry.jobs; j++) begin
          code = $fscanf(file, "%d %d %d", job.offset, job.profile, job.channel);
          for (int r = 0; r < CHAN_BINS; r++) begin
            code = $fscanf(file, "%d %d", job.re[r], job.im[r]);
          end
          jobs.push_back(job);
        end
        blocks.push_back(entry);
      end
    end
    if (code <= 0) $fatal(1, "stimulus for %s is short", test_name);
    $fclose(file);

    file = $fopen({vector_dir, "/", test_name, ".exp"}, "r");
    if (file == 0) $fatal(1, "cannot open expected results for %s", test_name);
    code = $fscanf(file, "%d", count);
    if (count != blocks.size()) $fatal(1, "expected %0d spectra for %0d blocks", count, blocks.size());
    for (int b = 0; b < count; b++) begin
      code = $fscanf(file, "%d %d %d %d", spec.subband, spec.frame, spec.empty, spec.aborted);
      for (int q = 0; q < TX_SPEC_BINS; q++) begin
        code = $fscanf(file, "%d %d", spec.re[q], spec.im[q]);
      end
      expected_spectra.push_back(spec);
    end
    expected_count = new[segments];
    segment_events = new[segments];
    for (int s = 0; s < segments; s++) begin
      code = $fscanf(file, "%d %d", sample_count, event_count);
      if (code != 2) $fatal(1, "expected results for %s are short", test_name);
      expected_count[s] = sample_count;
      segment_events[s] = event_count;
      for (int k = 0; k < sample_count; k++) begin
        code = $fscanf(file, "%d %d %d %d", p, branch, re, im);
        expected_re[(s << 20) + p * BRANCHES + branch] = re;
        expected_im[(s << 20) + p * BRANCHES + branch] = im;
      end
      for (int k = 0; k < event_count; k++) begin
        code = $fscanf(file, "%d %d", branch, p);
        expected_events.push_back((s << 16) + (p << 8) + branch);
      end
    end
    $fclose(file);
  endtask

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  int errors;
  int segment;
  int pfb;
  int bank_checked;
  int bank_matched;
  int spectra_checked;
  int events_seen;
  int reads_checked;

  task automatic fail(string message);
    errors++;
    if (errors <= 20 || message.substr(0, 4) != "PFB ") $display("ERROR %0t: %s", $time, message);
  endtask

  // ===========================================================================
  // Channel jobs, spectrum claims and inverse jobs (scheduler side)
  // ===========================================================================

  int                blocks_issued;
  logic [TX_POOL-1:0] spectrum_free;
  tx_inverse_desc_t  inverse_queue [$];
  int                inverse_jobs [$];
  int                block_queue [$];

  // One entry per clock, so back-to-back jobs leave no gap
  typedef struct {
    logic         valid;
    int           re;
    int           im;
    int           index;
    tx_chan_tag_t tag;
  } chan_beat_t;

  chan_beat_t chan_beats [$];

  always @(posedge clk) begin
    if (chan_beats.size() != 0) begin
      chan_beat_t beat;
      beat = chan_beats.pop_front();
      chan.valid <= beat.valid;
      chan.re    <= TX_CHAN_BIN_W'(beat.re);
      chan.im    <= TX_CHAN_BIN_W'(beat.im);
      chan.index <= 7'(beat.index);
      chan.first <= (beat.index == 0);
      chan.last  <= (beat.index == CHAN_BINS - 1);
      chan.tag   <= beat.tag;
    end else begin
      chan.valid <= 1'b0;
    end
  end

  task automatic send_job(int index, int spectrum_number, int frame, int gap);
    chan_beat_t beat;
    beat.tag.spectrum   = TX_POOL_BUF_W'(spectrum_number);
    beat.tag.bin_offset = BIN_OFFSET_W'(jobs[index].offset);
    beat.tag.profile    = PROFILE_W'(jobs[index].profile);
    beat.tag.frame      = FRAME_NUMBER_W'(frame);
    beat.tag.channel    = CHANNEL_W'(jobs[index].channel);
    for (int r = 0; r < CHAN_BINS; r++) begin
      beat.valid = 1'b1;
      beat.re    = jobs[index].re[r];
      beat.im    = jobs[index].im[r];
      beat.index = r;
      chan_beats.push_back(beat);
      beat.tag = '0;
    end
    beat.valid = 1'b0;
    for (int k = 0; k < gap; k++) begin
      chan_beats.push_back(beat);
    end
    while (chan_beats.size() > 4) @(posedge clk);
  endtask

  task automatic channel_driver();
    forever begin
      int b;
      int claimed;
      tx_inverse_desc_t desc;
      wait (block_queue.size() != 0);
      b = block_queue.pop_front();
      desc.subband = SUBBAND_W'(blocks[b].subband);
      desc.frame   = FRAME_NUMBER_W'(blocks[b].frame);
      desc.empty   = blocks[b].empty[0];
      desc.spectrum = '0;
      claimed = 0;
      if (!blocks[b].empty) begin
        while (spectrum_free == '0) @(posedge clk);
        for (int k = TX_POOL - 1; k >= 0; k--) begin
          if (spectrum_free[k]) claimed = k;
        end
        spectrum_free[claimed] = 1'b0;
        desc.spectrum = TX_POOL_BUF_W'(claimed);
      end

      // The inverse job goes out first and waits for its count
      inverse_queue.push_back(desc);
      inverse_jobs.push_back(blocks[b].jobs);
      for (int j = 0; j < blocks[b].jobs; j++) begin
        send_job(blocks[b].first_job + j, claimed, blocks[b].frame, blocks[b].gap);
      end
    end
  endtask

  task automatic inverse_driver();
    forever begin
      wait (inverse_queue.size() != 0);
      inverse.valid <= 1'b1;
      inverse.desc  <= inverse_queue[0];
      inverse.jobs  <= JOB_LIST_W'(inverse_jobs[0]);
      @(posedge clk);
      while (!inverse.ready) @(posedge clk);
      inverse.valid <= 1'b0;
      void'(inverse_queue.pop_front());
      void'(inverse_jobs.pop_front());
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && inverse.release_valid) begin
      if (spectrum_free[inverse.release_spectrum]) fail("release of a free spectrum");
      spectrum_free[inverse.release_spectrum] = 1'b1;
    end
  end

  // ===========================================================================
  // Inverse transform input check
  // ===========================================================================

  int spectrum_next;
  int spectrum_bin;
  int spectrum_bad;

  always @(posedge clk) begin
    if (!rst_n) begin
      spectrum_bin = 0;
      spectrum_bad = 0;
    end else if (spectrum.valid) begin
      tx_block_tag_t tag;
      tag = spectrum.tag;
      if (spectrum_next >= expected_spectra.size()) begin
        fail("inverse input with no block left");
      end else begin
        if (spectrum.index != TX_BIN_W'(spectrum_bin)) fail("inverse input out of order");
        if (spectrum.first != (spectrum_bin == 0)) fail("inverse first flag");
        if (spectrum.last != (spectrum_bin == TX_SPEC_BINS - 1)) fail("inverse last flag");
        if ((32'(spectrum.re) != expected_spectra[spectrum_next].re[spectrum_bin])
            || (32'(spectrum.im) != expected_spectra[spectrum_next].im[spectrum_bin])) begin
          if (spectrum_bad == 0) begin
            fail($sformatf("block %0d (sub-band %0d frame %0d) bin %0d: %0d %0d, expected %0d %0d",
                           spectrum_next, expected_spectra[spectrum_next].subband,
                           expected_spectra[spectrum_next].frame, spectrum_bin, spectrum.re, spectrum.im,
                           expected_spectra[spectrum_next].re[spectrum_bin],
                           expected_spectra[spectrum_next].im[spectrum_bin]));
          end
          spectrum_bad++;
        end
        if (spectrum.first && ((int'(tag.subband) != expected_spectra[spectrum_next].subband)
                               || (int'(tag.frame) != expected_spectra[spectrum_next].frame)
                               || (int'(tag.empty) != expected_spectra[spectrum_next].empty))) begin
          fail($sformatf("inverse job tag %0d %0d %0d, expected block %0d", tag.subband, tag.frame,
                         tag.empty, spectrum_next));
        end
        spectrum_bin++;
        if (spectrum_bin == TX_SPEC_BINS) begin
          spectrum_bin = 0;
          spectrum_bad = 0;
          spectrum_next++;
          spectra_checked++;
        end
      end
    end
  end

  // ===========================================================================
  // Bank stream and events check
  // ===========================================================================

  int branch_next;

  always @(posedge clk) begin
    if (rst_n && samples.valid) begin
      int key;
      int want_re;
      int want_im;
      key = (segment << 20) + pfb * BRANCHES + int'(samples.index);
      want_re = expected_re.exists(key) ? expected_re[key] : 0;
      want_im = expected_im.exists(key) ? expected_im[key] : 0;
      if (int'(samples.index) != branch_next) fail($sformatf("bank sample %0d out of order", samples.index));
      if (samples.first != (branch_next == 0)) fail("bank first flag");
      if (samples.last != (branch_next == BRANCHES - 1)) fail("bank last flag");
      if ((32'(samples.re) != want_re) || (32'(samples.im) != want_im)) begin
        fail($sformatf("PFB frame %0d sub-band %0d: %0d %0d, expected %0d %0d", pfb, samples.index,
                       samples.re, samples.im, want_re, want_im));
      end
      if (expected_re.exists(key)) bank_matched++;
      bank_checked++;
      branch_next = (branch_next + 1) % BRANCHES;
    end
  end

  always @(posedge clk) begin
    if (rst_n && (events.valid != overrun_pulse)) fail("overrun pulse differs from the event");
    if (rst_n && events.valid) begin
      int want;
      want = (expected_events.size() != 0) ? expected_events.pop_front() : -1;
      if (events.entry.kind != event_type_e'(TX_EVENT_SUBBAND_OVERRUN)
          || (int'(events.entry.info[15:0]) != (want & 16'hffff)) || ((want >> 16) != segment)
          || (events.entry.info[27:16] != '0)) begin
        fail($sformatf("overrun event %0h (info %0h), expected %0h", events.entry.kind,
                       events.entry.info, want));
      end
      events_seen++;
    end
  end

  // ===========================================================================
  // Profile access
  // ===========================================================================

  task automatic access(input logic write, input int index, input int value, output int result);
    profile.req   <= 1'b1;
    profile.write <= write;
    profile.index <= 10'(index);
    profile.wdata <= value;
    @(posedge clk);
    while (!profile.done) @(posedge clk);
    result = profile.rdata;
    if (profile.error) fail($sformatf("access error at %0d", index));
    profile.req <= 1'b0;
    @(posedge clk);
  endtask

  task automatic load_profiles();
    int unused;
    for (int k = 0; k < PROFILES; k++) begin
      for (int b = 0; b < CHAN_BINS; b++) begin
        access(1'b1, k * CHAN_BINS + b, profile_table[k][b] & 32'hffff | 32'h5a5a_0000, unused);
      end
    end
  endtask

  // Reads return the stored 16 bits sign-extended. The writes between them
  // store the same values again, so they wait for free clocks without
  // changing any result.
  task automatic read_profiles(int count);
    for (int k = 0; k < count; k++) begin
      int index;
      int value;
      index = $urandom_range(PROFILES * CHAN_BINS - 1);
      access(1'b0, index, 0, value);
      if (value != profile_table[index / CHAN_BINS][index % CHAN_BINS]) begin
        fail($sformatf("profile %0d reads %0h", index, value));
      end
      reads_checked++;
      repeat ($urandom_range(150)) @(posedge clk);
      index = $urandom_range(PROFILES * CHAN_BINS - 1);
      access(1'b1, index, profile_table[index / CHAN_BINS][index % CHAN_BINS] & 32'hffff | 32'ha5a5_0000,
             value);
      repeat ($urandom_range(150)) @(posedge clk);
    end
  endtask

  // ===========================================================================
  // Timeline
  // ===========================================================================

  task automatic issue_blocks(int tick);
    while ((blocks_issued < blocks.size()) && (blocks[blocks_issued].segment == segment)
           && (blocks[blocks_issued].tick <= tick)) begin
      block_queue.push_back(blocks_issued);
      blocks_issued++;
    end
  endtask

  task automatic run_segment();
    for (int p = 0; p < segment_ticks[segment]; p++) begin
      if (branch_next != 0) fail("bank stream incomplete at a tick");
      pfb = p;
      timeline.tick      <= 1'b1;
      timeline.pfb_frame <= TX_PFB_FRAME_W'(p % TX_FRAME_PFB_FRAMES);
      timeline.frame     <= FRAME_NUMBER_W'(p / TX_FRAME_PFB_FRAMES);
      @(posedge clk);
      timeline.tick <= 1'b0;
      issue_blocks(p);
      repeat (TICK_MIN + $urandom_range(TICK_SPREAD)) @(posedge clk);
    end
  endtask

  task automatic wait_idle();
    int limit;
    limit = 0;
    while (((block_queue.size() != 0) || (inverse_queue.size() != 0)
            || (spectrum_free != '1) || (spectrum_next < first_block_of(segment + 1)))
           && (limit < 200000)) begin
      @(posedge clk);
      limit++;
    end
    if (limit == 200000) begin
      fail("jobs still in flight at the end of a segment");
      $display("inverse jobs waiting %0d, spectra free %b", inverse_queue.size(), spectrum_free);
    end
    repeat (DRAIN_CLOCKS) @(posedge clk);
  endtask

  function automatic int first_block_of(int s);
    int b;
    b = 0;
    while ((b < blocks.size()) && (blocks[b].segment < s)) b++;
    return b;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int   watchdog;
  event segment_done;

  always @(posedge clk) begin
    watchdog++;
    if (watchdog > WATCHDOG_CLOCKS) $fatal(1, "watchdog expired in %s", test_name);
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test");
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/tx_place/vectors";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = 4;
    void'($urandom(seed));
    read_vectors();

    rst_n              = 1'b0;
    run                = 1'b0;
    chan.valid         = 1'b0;
    profile.req        = 1'b0;
    inverse.valid      = 1'b0;
    timeline.tick      = 1'b0;
    timeline.running   = 1'b0;
    timeline.pfb_frame = '0;
    timeline.frame     = '0;
    spectrum_free      = '1;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_profiles();

    for (segment = 0; segment < segment_start.size(); segment++) begin
      int matched_before;
      if (segment != 0) begin
        if (segment_start[segment] == 1) begin
          rst_n <= 1'b0;
          repeat (reset_clocks) @(posedge clk);
          rst_n <= 1'b1;
        end
        run <= 1'b0;
        timeline.running <= 1'b0;
        repeat (4) @(posedge clk);
      end
      spectrum_free = '1;
      spectrum_next = first_block_of(segment);
      branch_next   = 0;
      matched_before = bank_matched;

      // Blocks before run end with the timeline stopped
      if ((blocks_issued < blocks.size()) && (blocks[blocks_issued].segment == segment)
          && (blocks[blocks_issued].tick < -1)) begin
        fork
          begin : idle_drivers
            fork
              channel_driver();
              inverse_driver();
            join
          end
          begin
            issue_blocks(-2);
            while ((block_queue.size() != 0) || (spectrum_next < blocks_issued)) @(posedge clk);
            repeat (DRAIN_CLOCKS) @(posedge clk);
            disable idle_drivers;
          end
        join
      end

      run              <= 1'b1;
      timeline.running <= 1'b1;
      repeat (4) @(posedge clk);

      fork
        begin : drivers
          fork
            channel_driver();
            inverse_driver();
            if (reads != 0) read_profiles(reads);
          join
        end
        begin
          // Blocks issued before the first tick finish before it
          issue_blocks(-1);
          while ((block_queue.size() != 0) || (spectrum_next < blocks_issued)) @(posedge clk);
          repeat (DRAIN_CLOCKS) @(posedge clk);
          run_segment();
          if ((segment + 1 < segment_start.size()) && (segment_start[segment + 1] == 1)) begin
            repeat (segment_reset[segment]) @(posedge clk);
          end else begin
            wait_idle();
          end
          disable drivers;
        end
      join

      block_queue.delete();
      chan_beats.delete();
      inverse_queue.delete();
      inverse_jobs.delete();
      chan.valid    <= 1'b0;
      inverse.valid <= 1'b0;
      profile.req   <= 1'b0;
      if (bank_matched - matched_before != expected_count[segment]) begin
        fail($sformatf("segment %0d: %0d of %0d expected non-zero bank samples seen", segment,
                       bank_matched - matched_before, expected_count[segment]));
      end
      for (int b = spectrum_next; b < first_block_of(segment + 1); b++) begin
        if (!expected_spectra[b].aborted) fail($sformatf("block %0d never reached the inverse", b));
      end
    end

    if (expected_events.size() != 0) fail($sformatf("%0d overrun events missing", expected_events.size()));
    if ((reads != 0) && (reads_checked != reads)) fail("profile reads incomplete");
    if (bank_checked == 0 || spectra_checked == 0) fail("nothing checked");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED %s (%0d blocks, %0d bank samples, %0d events, %0d reads)", test_name,
             spectra_checked, bank_checked, events_seen, reads_checked);
    $finish;
  end

endmodule
