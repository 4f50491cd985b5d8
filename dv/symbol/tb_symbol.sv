// =============================================================================
// tb_symbol.sv : symbol engine testbench against the transaction model
// =============================================================================

module tb_symbol;

  import gdc_pkg::*;

  localparam int MAX_CYCLES = 2_000_000;

  `include "tb_symbol_harness.svh"

  // ===========================================================================
  // Test data
  // ===========================================================================

  typedef struct {
    int          channel;
    bit          restart;
    bit          overload;
    int          rate_step;
    int          halfbands;
    int          count;
    int          reset_at;
    int          modulation;
    int          first_sample;
  } job_t;

  typedef struct {
    logic [63:0] word;
    bit          job_end;
  } expected_t;

  string       test_name;
  string       folder;
  int          seed;
  job_t        jobs [$];
  int          sample_re [$];
  int          sample_im [$];
  expected_t   expected [int][$];
  logic [63:0] expected_status [int];
  int          record_count;
  int          load_latency;
  int          stall_percent;
  int          drop_percent;
  int          gap;
  int          errors;
  int          matched;
  int          load_requests [$];
  int          resets;
  bit          checking;
  int          busy_peak;
  int          busy_at_reset;

  task automatic read_vectors();
    int    handle;
    int    code;
    string word;
    int    a, b, c, d, e, f, g, h, i;
    longint unsigned value;
    job_t  job;
    int    settings = 0;

    handle = $fopen({folder, "/jobs.txt"}, "r");
    if (handle == 0) $fatal(1, "cannot open %s/jobs.txt", folder);
    loop_cfg = '0;
    while ($fscanf(handle, "set %s %d\n", word, a) == 2) begin
      set_loop_field(word, a);
      settings++;
    end
    if (settings == 0) $fatal(1, "%s: no loop settings", test_name);
    code = $fscanf(handle, "opt %d %d %d %d\n", load_latency, stall_percent, drop_percent, gap);
    code = $fscanf(handle, "count %d %d %d\n", a, record_count, b);
    while ($fscanf(handle, "job %d %d %d %d %d %d %d %d\n", job.channel, a, b, job.rate_step,
                   job.halfbands, job.count, job.reset_at, job.modulation) == 8) begin
      job.restart      = bit'(a);
      job.overload     = bit'(b);
      job.first_sample = sample_re.size();
      if (job.reset_at >= 0) checking = 1'b0;
      for (int k = 0; k < job.count; k++) begin
        code = $fscanf(handle, "%d %d\n", a, b);
        sample_re.push_back(a);
        sample_im.push_back(b);
      end
      jobs.push_back(job);
    end
    $fclose(handle);

    handle = $fopen({folder, "/expect.txt"}, "r");
    if (handle == 0) $fatal(1, "cannot open %s/expect.txt", folder);
    while ($fscanf(handle, "%d %h %d\n", a, value, b) == 3) begin
      if (b == 2) begin
        expected_status[a] = value;
      end else begin
        expected[a].push_back('{word: value, job_end: bit'(b)});
      end
    end
    $fclose(handle);
    $display("%s: %0d jobs, %0d records, %0d channels", test_name, jobs.size(), record_count,
             expected_status.num());
  endtask

  // ===========================================================================
  // Scheduler and conditioning unit
  // ===========================================================================

  int credits;
  bit in_flight [int];
  bit issue_done;
  bit aborting;

  // A reset in mid-traffic abandons everything in flight, and the next job's
  // first sample arrives in the first clock after the reset
  task automatic reset_engine();
    busy_at_reset = ENGINE_SLOTS - credits;
    aborting      = 1'b1;
    samples.valid <= 1'b0;
    rst_n         <= 1'b0;
    repeat (test_name == "reset_one" ? 1 : 10) @(posedge clk);
    credits = ENGINE_SLOTS;
    in_flight.delete();
    load_requests.delete();
    resets++;
    aborting = 1'b0;
    checking = 1'b1;
    rst_n <= 1'b1;
  endtask

  always @(posedge clk) begin
    if (ENGINE_SLOTS - credits > busy_peak) busy_peak = ENGINE_SLOTS - credits;
    if (rst_n && credit.valid) begin
      credits++;
      if (!in_flight.exists(int'(credit.channel)) || !in_flight[int'(credit.channel)]) begin
        errors++;
        $error("credit for channel %0d with no job in flight", credit.channel);
      end
      in_flight[int'(credit.channel)] = 1'b0;
    end
  end

  // Every clock gets exactly one assignment of valid, so that a new job
  // straight after a cleared valid is never lost
  task automatic drive_jobs();
    job_desc_t desc;
    foreach (jobs[j]) begin
      while (credits == 0 ||
             (in_flight.exists(jobs[j].channel) && in_flight[jobs[j].channel])) begin
        samples.valid <= 1'b0;
        @(posedge clk);
      end
      credits--;
      in_flight[jobs[j].channel] = 1'b1;
      job_overload[jobs[j].channel] = jobs[j].overload;
      desc            = '0;
      desc.channel    = CHANNEL_W'(jobs[j].channel);
      desc.restart    = jobs[j].restart;
      desc.overload   = jobs[j].overload;
      desc.rate_step  = RATE_STEP_W'(jobs[j].rate_step);
      desc.halfbands  = HALFBANDS_W'(jobs[j].halfbands);
      desc.mod        = mod_e'(jobs[j].modulation);
      for (int k = 0; k < jobs[j].count; k++) begin
        if (k == jobs[j].reset_at) begin
          reset_engine();
          break;
        end
        for (int phase = 0; phase < (1 << jobs[j].halfbands); phase++) begin
          samples.valid <= (phase == 0);
          if (phase == 0) begin
            samples.re    <= COND_W'(sample_re[jobs[j].first_sample + k]);
            samples.im    <= COND_W'(sample_im[jobs[j].first_sample + k]);
            samples.index <= 6'(k);
            samples.first <= (k == 0);
            samples.last  <= (k == jobs[j].count - 1);
            samples.tag   <= desc;
          end
          @(posedge clk);
        end
      end
      repeat ($urandom_range(gap, 0)) begin
        samples.valid <= 1'b0;
        @(posedge clk);
      end
    end
    samples.valid <= 1'b0;
    issue_done = 1'b1;
  endtask

  // ===========================================================================
  // Context and status memories
  // ===========================================================================

  // ===========================================================================
  // AGC recovery after an overload burst
  // ===========================================================================

  // The status gain is in 2^-8 log2 amplitude. A burst must pull it down by
  // 1.0, and a later job must bring it back within 0.25 of its level before
  // the burst
  localparam int BURST_DEPTH   = 256;
  localparam int RECOVERED_GAP = 64;

  bit job_overload [int];
  int quiet_gain [int];
  int burst_depth [int];
  int recoveries;
  int recoveries_seen;
  bit agc_recovered;

  function automatic void track_recovery(int channel, int gain);
    if (!job_overload.exists(channel)) return;
    if (job_overload[channel]) begin
      if (quiet_gain.exists(channel) && quiet_gain[channel] - gain > burst_depth[channel]) begin
        burst_depth[channel] = quiet_gain[channel] - gain;
      end
    end else if (burst_depth.exists(channel) && burst_depth[channel] >= BURST_DEPTH) begin
      if (gain - quiet_gain[channel] <= RECOVERED_GAP &&
          quiet_gain[channel] - gain <= RECOVERED_GAP) begin
        recoveries++;
        burst_depth[channel] = 0;
        quiet_gain[channel]  = gain;
      end
    end else begin
      quiet_gain[channel]  = gain;
      burst_depth[channel] = 0;
    end
  endfunction

  always @(posedge clk) begin
    agc_recovered   <= recoveries != recoveries_seen;
    recoveries_seen <= recoveries;
  end

  c_agc_recovery: cover property (@(posedge clk) agc_recovered);

  logic [CTX_BEAT_W-1:0] context_memory [int][SYM_CTX_BEATS];
  logic [STATUS_W-1:0]   status_memory [int];

  always @(posedge clk) begin
    if (!rst_n) begin
      symbol_context.store_ready <= 1'b0;
      status.store_ready         <= 1'b0;
    end else begin
      if (symbol_context.store_valid && symbol_context.store_ready) begin
        if (symbol_context.store_index >= CTX_BEAT_INDEX_W'(SYM_CTX_BEATS)) begin
          errors++;
          $error("context store beat %0d out of range", symbol_context.store_index);
        end
        context_memory[int'(symbol_context.store_channel)][3'(symbol_context.store_index)] =
            symbol_context.store_data;
      end
      if (status.store_valid && status.store_ready) begin
        status_memory[int'(status.store_channel)] = status.store_data;
        track_recovery(int'(status.store_channel), $signed(status.store_data[31:16]));
      end
      if (symbol_context.load_req && symbol_context.store_ready) begin
        load_requests.push_back(int'(symbol_context.load_channel));
      end
      symbol_context.store_ready <= ($urandom_range(99, 0) >= stall_percent);
      status.store_ready         <= ($urandom_range(99, 0) >= stall_percent);
    end
  end

  task automatic serve_loads();
    int channel;
    int generation;
    forever begin
      while (load_requests.size() == 0) @(posedge clk);
      channel    = load_requests.pop_front();
      generation = resets;
      repeat ($urandom_range(load_latency, 1)) @(posedge clk);
      if (generation != resets) continue;
      // One assignment per clock, so that a beat never follows a cleared valid
      for (int beat = 0; beat < SYM_CTX_BEATS; beat++) begin
        while ($urandom_range(99, 0) < stall_percent) begin
          symbol_context.load_valid <= 1'b0;
          @(posedge clk);
        end
        if (aborting || generation != resets) break;
        symbol_context.load_valid <= 1'b1;
        symbol_context.load_index <= CTX_BEAT_INDEX_W'(beat);
        symbol_context.load_data  <= context_memory[channel][beat];
        @(posedge clk);
      end
      symbol_context.load_valid <= 1'b0;
    end
  endtask

  // ===========================================================================
  // Record check
  // ===========================================================================

  int drops [int];

  always @(posedge clk) begin
    records.dropped <= ($urandom_range(99, 0) < drop_percent);
  end

  always @(posedge clk) begin
    int        channel;
    expected_t want;
    if (rst_n && records.valid && checking) begin
      channel = int'(records.record.channel);
      if (records.dropped) begin
        drops[channel] = drops.exists(channel) ? drops[channel] + 1 : 1;
      end
      if (!expected.exists(channel) || expected[channel].size() == 0) begin
        errors++;
        $error("unexpected record %016h of channel %0d", records.record, channel);
      end else begin
        want = expected[channel].pop_front();
        if (records.record !== want.word || records.job_end !== want.job_end) begin
          errors++;
          if (errors < 20) begin
            $error("channel %0d record %0d: expected %016h end %0d, observed %016h end %0d",
                   channel, matched, want.word, want.job_end, records.record, records.job_end);
          end
        end
        matched++;
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int cycles;

  always @(posedge clk) begin
    cycles++;
    if (cycles > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles, %0d of %0d records matched", cycles, matched, record_count);
    end
  end

  function automatic bit records_left();
    foreach (expected[channel]) begin
      if (expected[channel].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    logic [STATUS_W-1:0] want;
    int                  drop_count;

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test");
    if (!$value$plusargs("vectors=%s", folder)) $fatal(1, "no +vectors");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    folder = {folder, "/", test_name};

    idle_links();
    credits                    = ENGINE_SLOTS;
    issue_done                 = 1'b0;
    checking                   = 1'b1;
    aborting                   = 1'b0;
    errors                     = 0;
    matched                    = 0;
    resets                     = 0;
    busy_peak                  = 0;
    busy_at_reset              = 0;

    read_vectors();
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    fork
      drive_jobs();
      serve_loads();
    join_none

    wait (issue_done);
    while (credits != ENGINE_SLOTS) @(posedge clk);
    repeat (20) @(posedge clk);

    if (matched != record_count || records_left()) begin
      errors++;
      $error("%0d of %0d records matched", matched, record_count);
    end
    foreach (expected_status[channel]) begin
      drop_count = drops.exists(channel) ? drops[channel] : 0;
      want = expected_status[channel];
      want[63:48] = 16'(drop_count > 65535 ? 65535 : drop_count);
      if (!status_memory.exists(channel) || status_memory[channel] !== want) begin
        errors++;
        $error("status of channel %0d: expected %016h, observed %016h", channel, want,
               status_memory.exists(channel) ? status_memory[channel] : 'x);
      end
    end

    // Goals that keep a test from passing without exercising its case
    $display("busy slots: peak %0d, at reset %0d", busy_peak, busy_at_reset);
    if (test_name == "overload_recovery") begin
      $display("AGC recoveries after an overload burst: %0d", recoveries);
      if (recoveries == 0) begin
        errors++;
        $error("no channel's AGC gain came back within 0.25 of its level before the burst");
      end
    end
    if (test_name == "all_slots" && busy_peak != ENGINE_SLOTS) begin
      errors++;
      $error("all_slots never had every slot busy");
    end
    if (test_name inside {"reset_traffic", "reset_one"} && busy_at_reset < 8) begin
      errors++;
      $error("%s reset with only %0d slots busy", test_name, busy_at_reset);
    end

    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
