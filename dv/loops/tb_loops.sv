// =============================================================================
// tb_loops.sv : long-run lock time and bit error rate
// =============================================================================

module tb_loops;

  import gdc_pkg::*;

  localparam int    LOCK_TARGET  = 300;
  localparam real   BER_TARGET   = 1.0e-3;
  localparam int    LOAD_LATENCY = 3;
  localparam real   PI           = 3.14159265358979323846;
  localparam real   LOSS_TARGET  = 0.5;

  // Eb/N0 in dB at which Q(sqrt(2 Eb/N0)) is 1e-3
  localparam real   QPSK_EBN0_1E3 = 6.7895;

  logic      clk = 1'b0;
  logic      rst_n;
  loop_cfg_t loop_cfg;

  always #1 clk = ~clk;

  gdc_stream_if #(
    .W       (COND_W),
    .INDEX_W (6),
    .TAG_W   (JOB_DESC_W)
  ) samples (
    .clk (clk)
  );

  gdc_ctx_if    symbol_context (.clk(clk));
  gdc_ctx_if    status         (.clk(clk));
  gdc_credit_if credit         (.clk(clk));
  gdc_record_if records        (.clk(clk));
  gdc_event_if  lock_events    (.clk(clk));

  gdc_symbol_engine u_dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .loop_cfg       (loop_cfg),
    .samples        (samples),
    .symbol_context (symbol_context),
    .status         (status),
    .credit         (credit),
    .records        (records),
    .events         (lock_events)
  );

  // ===========================================================================
  // Vectors
  // ===========================================================================

  typedef struct {
    int channel;
    bit restart;
    int modulation;
    int rate_step;
    int halfbands;
    int count;
    int first_sample;
  } job_t;

  typedef struct {
    logic [63:0] word;
    bit          job_end;
    int          label;
  } expected_t;

  typedef struct {
    string name;
    int    modulation;
    real   esn0;
    real   theory;
    int    records;
    int    first_lock;
    int    drops;
    int    bits;
    int    bit_errors;
    bit    locked;
  } channel_t;

  string       test_name;
  string       folder;
  int          seed;
  job_t        jobs [$];
  int          sample_re [$];
  int          sample_im [$];
  expected_t   expected [int][$];
  logic [63:0] expected_status [int];
  channel_t    channels [int];
  int          channel_order [$];
  int          record_count;
  int          errors;
  int          matched;

  task automatic read_vectors();
    int        handle;
    int        code;
    string     line;
    string     name;
    int        a, b, c, d, e, f, g, h, i;
    real       esn0;
    real       theory;
    longint unsigned value;
    job_t      job;
    channel_t  entry;

    handle = $fopen({folder, "/jobs.txt"}, "r");
    if (handle == 0) $fatal(1, "cannot open %s/jobs.txt", folder);
    code = $fgets(line, handle);
    code = $sscanf(line, "cfg %d %d %d %d %d %d %d %d %d", a, b, c, d, e, f, g, h, i);
    if (code != 9) $fatal(1, "%s: malformed cfg line", test_name);
    loop_cfg                        = '0;
    loop_cfg.agc_reference          = 16'(a);
    loop_cfg.agc_shift              = 8'(b);
    loop_cfg.timing_kp_shift        = 8'(c);
    loop_cfg.timing_ki_shift        = 8'(d);
    loop_cfg.pll_kp_shift           = 8'(e);
    loop_cfg.pll_ki_shift           = 8'(f);
    loop_cfg.fll_shift              = 8'(g);
    loop_cfg.timing_lock_threshold  = 16'(h);
    loop_cfg.carrier_lock_threshold = 16'(i);
    code = $fscanf(handle, "count %d %d %d\n", a, record_count, b);

    while ($fscanf(handle, "channel %d %d %f %f %s\n", a, b, esn0, theory, name) == 5) begin
      entry = '{name: name, modulation: b, esn0: esn0, theory: theory, records: 0,
                first_lock: -1, drops: 0, bits: 0, bit_errors: 0, locked: 1'b0};
      channels[a]      = entry;
      channel_order.push_back(a);
    end

    while ($fscanf(handle, "job %d %d %d %d %d %d\n", job.channel, a, job.modulation,
                   job.rate_step, job.halfbands, job.count) == 6) begin
      job.restart      = bit'(a);
      job.first_sample = sample_re.size();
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
    while ($fscanf(handle, "%d %h %d %d\n", a, value, b, c) == 4) begin
      if (b == 2) expected_status[a] = value;
      else expected[a].push_back('{word: value, job_end: bit'(b), label: c});
    end
    $fclose(handle);
    $display("%s: %0d jobs, %0d samples, %0d records, %0d channels", test_name, jobs.size(),
             sample_re.size(), record_count, channels.num());
  endtask

  // ===========================================================================
  // Scheduler and conditioning unit
  // ===========================================================================

  int credits;
  bit in_flight [int];
  bit issue_done;

  always @(posedge clk) begin
    if (rst_n && credit.valid) begin
      credits++;
      if (!in_flight.exists(int'(credit.channel)) || !in_flight[int'(credit.channel)]) begin
        errors++;
        $display("ERROR credit for channel %0d with no job in flight", credit.channel);
      end
      in_flight[int'(credit.channel)] = 1'b0;
    end
  end

  // Samples leave at the conditioning unit's own pace, one per 2^halfbands clocks
  task automatic drive_jobs();
    job_desc_t desc;
    foreach (jobs[j]) begin
      while (credits == 0 || (in_flight.exists(jobs[j].channel) && in_flight[jobs[j].channel]))
      begin
        samples.valid <= 1'b0;
        @(posedge clk);
      end
      credits--;
      in_flight[jobs[j].channel] = 1'b1;
      desc           = '0;
      desc.channel   = CHANNEL_W'(jobs[j].channel);
      desc.restart   = jobs[j].restart;
      desc.rate_step = RATE_STEP_W'(jobs[j].rate_step);
      desc.halfbands = HALFBANDS_W'(jobs[j].halfbands);
      desc.mod       = mod_e'(jobs[j].modulation);
      for (int k = 0; k < jobs[j].count; k++) begin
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
    end
    samples.valid <= 1'b0;
    issue_done = 1'b1;
  endtask

  // ===========================================================================
  // Context and status memories
  // ===========================================================================

  logic [CTX_BEAT_W-1:0] context_memory [int][SYM_CTX_BEATS];
  logic [STATUS_W-1:0]   status_memory [int];
  int                    load_requests [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      symbol_context.store_ready <= 1'b0;
      status.store_ready         <= 1'b0;
    end else begin
      if (symbol_context.store_valid && symbol_context.store_ready) begin
        context_memory[int'(symbol_context.store_channel)][3'(symbol_context.store_index)] =
            symbol_context.store_data;
      end
      if (status.store_valid && status.store_ready) begin
        status_memory[int'(status.store_channel)] = status.store_data;
      end
      if (symbol_context.load_req) load_requests.push_back(int'(symbol_context.load_channel));
      symbol_context.store_ready <= 1'b1;
      status.store_ready         <= 1'b1;
    end
  end

  task automatic serve_loads();
    int channel;
    forever begin
      while (load_requests.size() == 0) @(posedge clk);
      channel = load_requests.pop_front();
      repeat (LOAD_LATENCY) @(posedge clk);
      for (int beat = 0; beat < SYM_CTX_BEATS; beat++) begin
        symbol_context.load_valid <= 1'b1;
        symbol_context.load_index <= CTX_BEAT_INDEX_W'(beat);
        symbol_context.load_data  <= context_memory[channel][beat];
        @(posedge clk);
      end
      symbol_context.load_valid <= 1'b0;
    end
  endtask

  // ===========================================================================
  // Record check and figures
  // ===========================================================================

  function automatic int decision_bits(int modulation, logic signed [SOFT_W-1:0] soft_i,
                                       logic signed [SOFT_W-1:0] soft_q);
    int sector;
    if (modulation != int'(MOD_8PSK)) return {30'd0, soft_q < 0, soft_i < 0};
    sector = int'($floor($atan2(real'(soft_q), real'(soft_i)) / (PI / 4.0) + 0.5));
    sector = (sector % 8 + 8) % 8;
    return sector ^ (sector >> 1);
  endfunction

  function automatic int ones(int value);
    int count = 0;
    for (int k = 0; k < 3; k++) count += (value >> k) & 1;
    return count;
  endfunction

  always @(posedge clk) begin
    int        channel;
    expected_t want;
    record_t   record;
    bit        both;
    if (rst_n && records.valid) begin
      record  = records.record;
      channel = int'(record.channel);
      if (!expected.exists(channel) || expected[channel].size() == 0) begin
        errors++;
        if (errors < 20) $display("ERROR unexpected record %016h of channel %0d", record, channel);
      end else begin
        want = expected[channel].pop_front();
        if (record !== want.word || records.job_end !== want.job_end) begin
          errors++;
          if (errors < 20) begin
            $display("ERROR channel %0d record %0d: expected %016h end %0d, observed %016h end %0d",
                   channel, channels[channel].records, want.word, want.job_end, record,
                   records.job_end);
          end
        end
        matched++;

        // Lock time, lock drops and errors after lock, from the observed record
        both = record.flags.timing_lock && record.flags.carrier_lock;
        if (both && channels[channel].first_lock < 0) begin
          channels[channel].first_lock = channels[channel].records;
        end
        if (channels[channel].locked && !both) channels[channel].drops++;
        channels[channel].locked = both;
        if (channels[channel].first_lock >= 0 && want.label >= 0) begin
          channels[channel].bits += channels[channel].modulation == int'(MOD_8PSK) ? 3 : 2;
          channels[channel].bit_errors += ones(want.label ^ decision_bits(
              channels[channel].modulation, record.soft_i, record.soft_q));
        end
        channels[channel].records++;
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  longint cycles;
  longint cycle_limit;

  always @(posedge clk) begin
    cycles++;
    if (cycle_limit > 0 && cycles > cycle_limit) begin
      $fatal(1, "watchdog: %0d cycles, %0d of %0d records matched", cycles, matched, record_count);
    end
  end

  task automatic report();
    int  late       = 0;
    int  dropped    = 0;
    int  wrong      = 0;
    int  bits       = 0;
    int  bit_errors = 0;
    real ber;

    $display("%-40s %6s %5s %5s %8s %6s %9s %9s", "channel", "esn0", "lock", "drops", "bits",
             "errors", "BER", "theory");
    foreach (channel_order[k]) begin
      channel_t entry = channels[channel_order[k]];
      ber = entry.bits > 0 ? real'(entry.bit_errors) / real'(entry.bits) : 0.0;
      $display("%-40s %6.2f %5d %5d %8d %6d %9.2e %9.2e", entry.name, entry.esn0,
               entry.first_lock, entry.drops, entry.bits, entry.bit_errors, ber, entry.theory);
      if (entry.first_lock < 0 || entry.first_lock > LOCK_TARGET) late++;
      if (entry.drops > 0) dropped++;
      if (entry.bit_errors > 4.0 * entry.theory * entry.bits + 10) wrong++;
      bits       += entry.bits;
      bit_errors += entry.bit_errors;
    end
    ber = bits > 0 ? real'(bit_errors) / real'(bits) : 1.0;
    $display("pooled: %0d bits, %0d errors, BER %.2e", bits, bit_errors, ber);

    if (test_name == "lock_time") begin
      if (late > 0) begin
        errors++;
        $display("ERROR %0d channels not locked within %0d symbols", late, LOCK_TARGET);
      end
      if (dropped > 0) begin
        errors++;
        $display("ERROR %0d channels dropped a lock flag after lock", dropped);
      end
      if (wrong > 0) begin
        errors++;
        $display("ERROR %0d channels locked with more than four times the theoretical BER", wrong);
      end
    end else if (test_name == "ber") begin
      if (ber > BER_TARGET) begin
        errors++;
        $display("ERROR BER %.2e after lock exceeds %.0e", ber, BER_TARGET);
      end
    end else begin
      check_curve();
    end
  endtask

  // Eb/N0 at BER 1e-3 from the pooled curve, linear in log10(BER)
  task automatic check_curve();
    int  group_bits [int];
    int  group_errors [int];
    int  key;
    real previous_ebn0;
    real previous_ber;
    real ebn0;
    real ber;
    real needed = 99.0;
    bit  first  = 1'b1;

    foreach (channel_order[k]) begin
      channel_t entry = channels[channel_order[k]];
      key = int'(entry.esn0 * 100.0);
      if (!group_bits.exists(key)) begin
        group_bits[key]   = 0;
        group_errors[key] = 0;
      end
      group_bits[key]   += entry.bits;
      group_errors[key] += entry.bit_errors;
    end
    foreach (group_bits[esn0]) begin
      ebn0 = real'(esn0) / 100.0 - 10.0 * $log10(2.0);
      ber  = real'(group_errors[esn0]) / real'(group_bits[esn0]);
      $display("Es/N0 %5.2f dB, Eb/N0 %5.2f dB: %0d bits, %0d errors, BER %.2e",
               real'(esn0) / 100.0, ebn0, group_bits[esn0], group_errors[esn0], ber);
      if (!first && previous_ber >= BER_TARGET && ber <= BER_TARGET && ber > 0.0) begin
        needed = previous_ebn0 + (ebn0 - previous_ebn0) * $log10(previous_ber / BER_TARGET) /
                 $log10(previous_ber / ber);
      end
      previous_ebn0 = ebn0;
      previous_ber  = ber;
      first         = 1'b0;
    end
    if (needed > 90.0) $display("BER 1e-3 not reached in the measured range");
    else $display("Eb/N0 at BER 1e-3: %.2f dB, theory %.2f dB, loss %.2f dB", needed,
                  QPSK_EBN0_1E3, needed - QPSK_EBN0_1E3);
    if (needed - QPSK_EBN0_1E3 > LOSS_TARGET) begin
      errors++;
      $display("ERROR loss of %.2f dB at BER 1e-3 exceeds %.1f dB", needed - QPSK_EBN0_1E3,
               LOSS_TARGET);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test");
    if (!$value$plusargs("vectors=%s", folder)) $fatal(1, "no +vectors");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    folder = {folder, "/", test_name};

    samples.valid             = 1'b0;
    samples.first             = 1'b0;
    samples.last              = 1'b0;
    samples.index             = '0;
    samples.re                = '0;
    samples.im                = '0;
    samples.tag               = '0;
    symbol_context.load_valid = 1'b0;
    symbol_context.load_index = '0;
    symbol_context.load_data  = '0;
    status.load_valid         = 1'b0;
    status.load_index         = '0;
    status.load_data          = '0;
    records.dropped           = 1'b0;
    credits                   = ENGINE_SLOTS;
    issue_done                = 1'b0;
    errors                    = 0;
    matched                   = 0;

    read_vectors();
    cycle_limit = 64 * longint'(sample_re.size()) + 100_000;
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

    if (matched != record_count) begin
      errors++;
      $display("ERROR %0d of %0d records matched", matched, record_count);
    end
    foreach (expected_status[channel]) begin
      if (!status_memory.exists(channel) || status_memory[channel] !== expected_status[channel])
      begin
        errors++;
        $display("ERROR status of channel %0d: expected %016h, observed %016h", channel,
               expected_status[channel],
               status_memory.exists(channel) ? status_memory[channel] : 'x);
      end
    end
    $display("%0d cycles", cycles);
    report();

    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $fatal(1, "TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
