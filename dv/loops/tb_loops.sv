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

  // Records of a channel against elapsed input time times symbol rate
  localparam real   CHANNEL_RATE = 50.0e3;
  localparam real   COUNT_SLACK  = 1.0;

  // Symbol alignment per block of records after lock
  localparam int    BLOCK        = 128;
  localparam int    MAX_DELAY    = 24;
  localparam real   FALSE_SER    = 0.25;

  `include "tb_symbol_harness.svh"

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
    bit    negative;
    real   esn0;
    real   theory;
    real   theory_ser;
    int    records;
    int    first_lock;
    int    held_from;
    int    drops;
    bit    timing;
    int    timing_drops;
    int    bits;
    int    bit_errors;
    bit    locked;
    int    carrier_records;
    int    blocks;
    int    slips;
    int    false_blocks;
    int    block_errors;
    int    block_bit_errors;
    int    delay;
    int    rotation;
    bit    signal;
    real   symbol_rate;
    int    samples;
    int    halfbands;
    int    seen;
  } channel_t;

  string       test_name;
  string       folder;
  int          seed;
  int          lock_target;
  int          event_at;
  int          event_end;
  int          reset_clocks;
  job_t        jobs [$];
  int          sample_re [$];
  int          sample_im [$];
  expected_t   expected [int][$];
  logic [63:0] expected_status [int];
  channel_t    channels [int];
  int          channel_order [$];
  int          sent [int][$];
  int          pending [int][$];
  int          record_count;
  real         qpsk_ebn0_target;
  int          errors;
  int          matched;

  task automatic read_vectors();
    int        handle;
    int        code;
    string     name;
    int        a, b, c, d, e, f, g, h, i;
    real       esn0;
    real       theory;
    real       theory_ser;
    longint unsigned value;
    job_t      job;
    channel_t  entry;
    int        settings = 0;
    int        rated    = 0;
    real       rate;

    handle = $fopen({folder, "/jobs.txt"}, "r");
    if (handle == 0) $fatal(1, "cannot open %s/jobs.txt", folder);
    loop_cfg = '0;
    while ($fscanf(handle, "set %s %d\n", name, a) == 2) begin
      set_loop_field(name, a);
      settings++;
    end
    if (settings == 0) $fatal(1, "%s: no loop settings", test_name);
    code = $fscanf(handle, "count %d %d %d\n", a, record_count, b);

    while ($fscanf(handle, "channel %d %d %d %f %f %f %s\n", a, b, c, esn0, theory, theory_ser,
                   name) == 7) begin
      entry = '{name: name, modulation: b, negative: bit'(c), esn0: esn0, theory: theory,
                theory_ser: theory_ser, records: 0, first_lock: -1, held_from: 0, drops: 0, timing: 1'b0,
                timing_drops: 0, bits: 0,
                bit_errors: 0, locked: 1'b0, carrier_records: 0, blocks: 0, slips: 0,
                false_blocks: 0, block_errors: 0, block_bit_errors: 0, delay: -1,
                rotation: -1, signal: 1'b0, symbol_rate: 0.0, samples: 0, halfbands: -1,
                seen: 0};
      channels[a]      = entry;
      channel_order.push_back(a);
    end

    while ($fscanf(handle, "rate %d %f %d\n", a, rate, b) == 3) begin
      if (!channels.exists(a)) $fatal(1, "%s: symbol rate of unknown channel %0d", test_name, a);
      channels[a].symbol_rate = rate;
      channels[a].signal      = bit'(b);
      rated++;
    end
    if (rated != channels.num()) begin
      $fatal(1, "%s: symbol rates of %0d of %0d channels", test_name, rated, channels.num());
    end

    while ($fscanf(handle, "job %d %d %d %d %d %d\n", job.channel, a, job.modulation,
                   job.rate_step, job.halfbands, job.count) == 6) begin
      job.restart      = bit'(a);
      job.first_sample = sample_re.size();
      if (!channels.exists(job.channel)) begin
        $fatal(1, "%s: job of unknown channel %0d", test_name, job.channel);
      end
      if (channels[job.channel].halfbands >= 0 && channels[job.channel].halfbands != job.halfbands)
      begin
        $fatal(1, "%s: channel %0d changes its half-band setting", test_name, job.channel);
      end
      channels[job.channel].halfbands = job.halfbands;
      channels[job.channel].samples  += job.count;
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

    handle = $fopen({folder, "/sent.txt"}, "r");
    if (handle == 0) $fatal(1, "cannot open %s/sent.txt", folder);
    while ($fscanf(handle, "sent %d %d\n", a, b) == 2) begin
      for (int k = 0; k < b; k++) begin
        code = $fscanf(handle, "%d", c);
        if (code != 1) $fatal(1, "%s: short sent list of channel %0d", test_name, a);
        sent[a].push_back(c);
      end
      code = $fscanf(handle, "\n");
    end
    $fclose(handle);
    foreach (channels[channel]) begin
      if (!sent.exists(channel)) $fatal(1, "%s: no sent list of channel %0d", test_name, channel);
    end

    // Eb/N0 at which Q(sqrt(2 Eb/N0)) meets the BER target
    handle = $fopen({folder, "/theory.txt"}, "r");
    if (handle == 0) $fatal(1, "cannot open %s/theory.txt", folder);
    if ($fscanf(handle, "ebn0_at_target %f", qpsk_ebn0_target) != 1) begin
      $fatal(1, "%s: malformed theory.txt", test_name);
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

  function automatic int points(int modulation);
    if (modulation == int'(MOD_BPSK)) return 2;
    if (modulation == int'(MOD_8PSK)) return 8;
    return 4;
  endfunction

  // Point index k of the decision, 45 + 90 k degrees for the four-point ones
  function automatic int decision_index(int modulation, logic signed [SOFT_W-1:0] soft_i,
                                        logic signed [SOFT_W-1:0] soft_q);
    int sector;
    if (modulation == int'(MOD_BPSK)) return int'(soft_i < 0);
    if (modulation == int'(MOD_8PSK)) begin
      sector = int'($floor($atan2(real'(soft_q), real'(soft_i)) / (PI / 4.0) + 0.5));
      return (sector % 8 + 8) % 8;
    end
    case ({soft_q < 0, soft_i < 0})
      2'b00:   return 0;
      2'b01:   return 1;
      2'b11:   return 2;
      default: return 3;
    endcase
  endfunction

  // A constant carrier phase cancels in the differential decisions
  function automatic int rotations(int modulation);
    if (modulation == int'(MOD_PI4QPSK) || modulation == int'(MOD_DQPSK)) return 1;
    return points(modulation);
  endfunction

  // Best delay and rotation of one block, then its errors and any slip
  task automatic check_block(int channel);
    int base;
    int size;
    int hits;
    int best_hits;
    int best_delay;
    int best_rotation;
    int want;
    int wrong;
    int errors_here;

    size      = points(channels[channel].modulation);
    base      = channels[channel].first_lock + BLOCK * channels[channel].blocks;
    best_hits = -1;
    for (int delay = 0; delay < MAX_DELAY; delay++) begin
      if (base + delay + BLOCK > sent[channel].size()) break;
      for (int rotation = 0; rotation < rotations(channels[channel].modulation); rotation++)
      begin
        hits = 0;
        for (int k = 0; k < BLOCK; k++) begin
          hits += int'((sent[channel][base + delay + k] + rotation) % size == pending[channel][k]);
        end
        if (hits > best_hits) begin
          best_hits     = hits;
          best_delay    = delay;
          best_rotation = rotation;
        end
      end
    end
    if (best_hits < 0) begin
      errors++;
      $display("ERROR channel %0d: too few sent symbols to align the block at record %0d",
               channel, base);
      pending[channel].delete();
      return;
    end

    errors_here = BLOCK - best_hits;
    if (channels[channel].blocks > 0 && (best_delay != channels[channel].delay ||
                                         best_rotation != channels[channel].rotation)) begin
      channels[channel].slips++;
    end
    if (real'(errors_here) > FALSE_SER * BLOCK) channels[channel].false_blocks++;
    for (int k = 0; k < BLOCK; k++) begin
      want  = (sent[channel][base + best_delay + k] + best_rotation) % size;
      wrong = (want ^ (want >> 1)) ^ (pending[channel][k] ^ (pending[channel][k] >> 1));
      channels[channel].block_bit_errors += ones(wrong);
    end
    channels[channel].delay         = best_delay;
    channels[channel].rotation      = best_rotation;
    channels[channel].block_errors += errors_here;
    channels[channel].blocks++;
    pending[channel].delete();
  endtask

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
      if (channels.exists(channel)) channels[channel].seen++;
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
        if (!both) channels[channel].held_from = channels[channel].records + 1;
        if (channels[channel].timing && !record.flags.timing_lock) channels[channel].timing_drops++;
        channels[channel].timing = record.flags.timing_lock;
        channels[channel].locked = both;
        if (record.flags.carrier_lock) channels[channel].carrier_records++;
        if (channels[channel].first_lock >= 0 && !channels[channel].negative) begin
          pending[channel].push_back(decision_index(channels[channel].modulation,
                                                    record.soft_i, record.soft_q));
          if (pending[channel].size() == BLOCK) check_block(channel);
        end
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

  // A lock test misses on a late lock, a dropped flag, a slip or a false lock,
  // and a burst test also on a timing flag that clears after it was first set
  task automatic report_lock(bit burst = 1'b0);
    int  missed = 0;
    int  latest = -1;
    real ser;
    bit  miss;

    $display("%-44s %5s %5s %5s %5s %6s %9s %9s %7s %6s  %s", "channel", "lock", "drops",
             "slips", "false", "blocks", "SER", "theory", "BER", "timing", "result");
    foreach (channel_order[k]) begin
      channel_t entry = channels[channel_order[k]];
      ser  = entry.blocks > 0 ? real'(entry.block_errors) / real'(BLOCK * entry.blocks) : 0.0;
      miss = entry.first_lock < 0 || entry.first_lock > lock_target || entry.drops > 0 ||
             entry.slips > 0 || entry.false_blocks > 0 || entry.blocks == 0 ||
             (burst && entry.timing_drops > 0);
      $display("%-44s %5d %5d %5d %5d %6d %9.2e %9.2e %7.1e %6d  %s", entry.name, entry.first_lock,
               entry.drops, entry.slips, entry.false_blocks, entry.blocks, ser, entry.theory_ser,
               entry.blocks > 0 ? real'(entry.block_bit_errors) /
               real'(BLOCK * entry.blocks * $clog2(points(entry.modulation))) : 0.0,
               entry.timing_drops, miss ? "miss" : "pass");
      if (miss) missed++;
      if (entry.first_lock < 0) latest = 1 << 30;
      else if (entry.first_lock > latest) latest = entry.first_lock;
    end
    if (latest == 1 << 30) $display("latest lock: never, in at least one channel");
    else $display("latest lock: %0d symbols", latest);
    if (missed > 0) begin
      errors++;
      $display("ERROR %0d of %0d channels missed (lock within %0d symbols, %s)", missed,
               channel_order.size(), lock_target, "no drop, slip or false lock");
    end
  endtask

  // A relock test misses when the flags were not both set before the event or
  // are not both set from some record after it to the end of the run
  task automatic report_relock();
    int relock;
    int missed = 0;
    bit miss;

    $display("%-48s %5s %7s %7s  %s", "channel", "lock", "records", "relock", "result");
    foreach (channel_order[k]) begin
      channel_t entry = channels[channel_order[k]];
      miss   = entry.first_lock < 0 || entry.first_lock >= event_at ||
               entry.held_from >= entry.records;
      relock = entry.held_from > event_end ? entry.held_from - event_end : 0;
      $display("%-48s %5d %7d %7d  %s", entry.name, entry.first_lock, entry.records,
               miss ? -1 : relock, miss ? "miss" : "pass");
      if (miss) missed++;
    end
    if (missed > 0) begin
      errors++;
      $display("ERROR %0d of %0d channels did not lock again after record %0d", missed,
               channel_order.size(), event_end);
    end
  endtask

  // A negative test misses on any record or final status with carrier lock
  task automatic report_quiet();
    int missed = 0;
    bit status_lock;
    bit miss;

    $display("%-44s %7s %14s %6s  %s", "channel", "records", "carrier locked", "status", "result");
    foreach (channel_order[k]) begin
      channel_t entry = channels[channel_order[k]];
      status_lock = status_memory.exists(channel_order[k]) && status_memory[channel_order[k]][1];
      miss        = entry.carrier_records > 0 || status_lock;
      $display("%-44s %7d %14d %6d  %s", entry.name, entry.records, entry.carrier_records,
               status_lock, miss ? "miss" : "pass");
      if (miss) missed++;
    end
    if (missed > 0) begin
      errors++;
      $display("ERROR %0d of %0d channels set carrier lock", missed, channel_order.size());
    end
  endtask

  // A noise-only channel's count is printed and not checked, because its
  // timing loop has no symbol rate to follow
  task automatic check_counts();
    real elapsed;
    real want;
    real offset;
    real low        = 1.0e9;
    real high       = -1.0e9;
    real noise_low  = 1.0e9;
    real noise_high = -1.0e9;
    int  missed     = 0;
    int  noise_only = 0;

    foreach (channel_order[k]) begin
      channel_t entry = channels[channel_order[k]];
      elapsed = real'(entry.samples) / (CHANNEL_RATE / real'(1 << entry.halfbands));
      want    = elapsed * entry.symbol_rate;
      offset  = real'(entry.seen) - want;
      if (!entry.signal) begin
        noise_only++;
        if (offset < noise_low) noise_low = offset;
        if (offset > noise_high) noise_high = offset;
        continue;
      end
      if (offset < low) low = offset;
      if (offset > high) high = offset;
      if (offset > COUNT_SLACK + 1.0e-6 || offset < -COUNT_SLACK - 1.0e-6) begin
        missed++;
        $display("ERROR %s: %0d records, expected %.3f (%0d samples over %.4f s at %.3f baud)",
                 entry.name, entry.seen, want, entry.samples, elapsed, entry.symbol_rate);
      end
    end
    if (noise_only < channel_order.size()) begin
      $display("records minus elapsed time times rate: %.3f to %.3f over %0d channels", low,
               high, channel_order.size() - noise_only);
    end
    if (noise_only > 0) begin
      $display("records minus elapsed time times rate: %.3f to %.3f over %0d %s", noise_low,
               noise_high, noise_only, "noise-only channels, not checked");
    end
    if (missed > 0) begin
      errors++;
      $display("ERROR %0d of %0d channels off elapsed time times rate by more than %.0f symbol",
               missed, channel_order.size() - noise_only, COUNT_SLACK);
    end
  endtask

  task automatic report();
    int  bits       = 0;
    int  bit_errors = 0;
    real ber;

    if (test_name.substr(0, 4) == "lock_" || test_name.substr(0, 5) == "sweep_" ||
        test_name.substr(0, 4) == "late_") begin
      report_lock();
      return;
    end
    if (test_name.substr(0, 5) == "burst_") begin
      report_lock(1'b1);
      return;
    end
    if (test_name.substr(0, 6) == "relock_") begin
      report_relock();
      return;
    end
    if (test_name.substr(0, 7) == "no_lock_") begin
      report_quiet();
      return;
    end

    $display("%-40s %6s %5s %5s %8s %6s %9s %9s", "channel", "esn0", "lock", "drops", "bits",
             "errors", "BER", "theory");
    foreach (channel_order[k]) begin
      channel_t entry = channels[channel_order[k]];
      ber = entry.bits > 0 ? real'(entry.bit_errors) / real'(entry.bits) : 0.0;
      $display("%-40s %6.2f %5d %5d %8d %6d %9.2e %9.2e", entry.name, entry.esn0,
               entry.first_lock, entry.drops, entry.bits, entry.bit_errors, ber, entry.theory);
      bits       += entry.bits;
      bit_errors += entry.bit_errors;
    end
    ber = bits > 0 ? real'(bit_errors) / real'(bits) : 1.0;
    $display("pooled: %0d bits, %0d errors, BER %.2e", bits, bit_errors, ber);

    if (test_name == "ber") begin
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
                  qpsk_ebn0_target, needed - qpsk_ebn0_target);
    if (needed - qpsk_ebn0_target > LOSS_TARGET) begin
      errors++;
      $display("ERROR loss of %.2f dB at BER 1e-3 exceeds %.1f dB", needed - qpsk_ebn0_target,
               LOSS_TARGET);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test");
    if (!$value$plusargs("vectors=%s", folder)) $fatal(1, "no +vectors");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("lock_target=%d", lock_target)) lock_target = LOCK_TARGET;
    if (!$value$plusargs("event_at=%d", event_at)) event_at = 0;
    if (!$value$plusargs("event_end=%d", event_end)) event_end = event_at;
    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = 8;
    void'($urandom(seed));
    folder = {folder, "/", test_name};

    idle_links();
    credits                   = ENGINE_SLOTS;
    issue_done                = 1'b0;
    errors                    = 0;
    matched                   = 0;

    read_vectors();
    cycle_limit = 64 * longint'(sample_re.size()) + 100_000;
    rst_n = 1'b0;
    repeat (reset_clocks) @(posedge clk);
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
    check_counts();
    report();

    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $fatal(1, "TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
