// =============================================================================
// tb_top_load.sv : full-load and signal-target tests of the receiver
// =============================================================================

module tb_top_load;

  import gdc_pkg::*;

  `include "tb_top_harness.svh"

  // ===========================================================================
  // Test configuration
  // ===========================================================================

  typedef struct {
    int    channel;
    string kind;
    real   scale;
    string label;
  } measure_t;

  string       test_name;
  int          seed;
  int          errors;
  int unsigned input_words[$];
  int          coefficients[$];
  int          profile_bins[$];
  entry_t      entries[$];
  measure_t    measures[tb_top_load_pkg::PHASES][$];

  // Commit made while the input plays
  bit          late_commit;
  int          late_at;
  int          late_applied;
  int          late_reason;
  int          late_index;
  int          late_frame;
  entry_t      late_entries[$];

  function automatic void fail(string message);
    $error("%s", message);
    errors++;
  endfunction

  task automatic read_tables();
    int    fd;
    string key;
    int    value;

    fd = tb_top_load_pkg::open_vector("config.txt");
    while ($fscanf(fd, "%s %d", key, value) == 2) config_value[key] = value;
    $fclose(fd);

    fd = tb_top_load_pkg::open_vector("coef.txt");
    while ($fscanf(fd, "%d", value) == 1) coefficients.push_back(value);
    $fclose(fd);

    fd = tb_top_load_pkg::open_vector("profiles.txt");
    while ($fscanf(fd, "%d", value) == 1) profile_bins.push_back(value);
    $fclose(fd);

    if (cfg("subbands") != SUBBANDS)
      $fatal(1, "vectors are for %0d sub-bands, the design has %0d", cfg("subbands"), SUBBANDS);
    if (coefficients.size() != PFB_TAPS) $fatal(1, "coef.txt holds %0d taps", coefficients.size());
    if (profile_bins.size() != PROFILES * PROFILE_BINS)
      $fatal(1, "profiles.txt holds %0d bins", profile_bins.size());
    ready_percent = cfg("ready_percent");
  endtask

  task automatic read_phase(int phase);
    int          fd;
    int unsigned word;
    entry_t      entry;
    measure_t    measure;
    string       line;

    input_words.delete();
    fd = tb_top_load_pkg::open_vector($sformatf("samples_%0d.txt", phase));
    while ($fscanf(fd, "%h", word) == 1) input_words.push_back(word);
    $fclose(fd);

    entries.delete();
    fd = tb_top_load_pkg::open_vector($sformatf("channels_%0d.txt", phase));
    while ($fscanf(fd, "%d %d %d %d %d %d %d %d %d", entry.channel, entry.enable,
                   entry.modulation, entry.subband, entry.bin_offset, entry.fine_freq,
                   entry.profile, entry.halfbands, entry.rate_step) == 9) begin
      entries.push_back(entry);
    end
    $fclose(fd);

    fd = tb_top_load_pkg::open_vector($sformatf("measure_%0d.txt", phase));
    while ($fgets(line, fd) != 0) begin
      int    position;
      string scale_text;
      if ($sscanf(line, "%d %s %s", measure.channel, measure.kind, scale_text) != 3) continue;
      measure.scale = scale_text.atoreal();
      position = 0;
      for (int field = 0; field < 3; field++) begin
        while (position < line.len() && line[position] == " ") position++;
        while (position < line.len() && line[position] != " ") position++;
      end
      measure.label = line.substr(position + 1, line.len() - 2);
      measures[phase].push_back(measure);
    end
    $fclose(fd);

    if (input_words.size() != cfg($sformatf("samples_%0d", phase)))
      $fatal(1, "samples_%0d.txt holds %0d samples", phase, input_words.size());

    late_entries.delete();
    late_commit = config_value.exists($sformatf("commit_%0d", phase));
    if (late_commit) begin
      int count;
      fd = tb_top_load_pkg::open_vector($sformatf("commit_%0d.txt", phase));
      if ($fscanf(fd, "%d %d %d %d %d %d", late_at, late_applied, late_reason, late_index, late_frame,
                  count) != 6)
        $fatal(1, "commit_%0d.txt has no header line", phase);
      repeat (count) begin
        if ($fscanf(fd, "%d %d %d %d %d %d %d %d %d", entry.channel, entry.enable,
                    entry.modulation, entry.subband, entry.bin_offset, entry.fine_freq,
                    entry.profile, entry.halfbands, entry.rate_step) != 9)
          $fatal(1, "commit_%0d.txt ends early", phase);
        late_entries.push_back(entry);
      end
      $fclose(fd);
    end
  endtask

  // ===========================================================================
  // ADC model
  // ===========================================================================

  // Inputs change on the falling edge, so the design samples them cleanly
  bit adc_on;
  int adc_next;
  int adc_limit;
  int adc_gap;
  int adc_excess;
  int adc_phase;
  int adc_period_milli;
  int adc_accepted;

  always @(negedge clk) begin
    s_axis_tvalid <= 1'b0;
    if (adc_on) begin
      if (adc_gap > 1) begin
        adc_gap <= adc_gap - 1;
      end else begin
        // Gaps of 7 and 8 clocks, kept within 2 clocks of 7.5 on average, or
        // a fixed mean period in thousandths of a clock for an off-nominal source
        if (adc_period_milli > 0) begin
          adc_gap   <= (adc_phase + adc_period_milli) / 1000;
          adc_phase <= (adc_phase + adc_period_milli) % 1000;
        end else if (adc_excess >= 3) begin
          adc_gap    <= 7;
          adc_excess <= adc_excess - 1;
        end else if (adc_excess <= -3 || $urandom_range(1) != 0) begin
          adc_gap    <= 8;
          adc_excess <= adc_excess + 1;
        end else begin
          adc_gap    <= 7;
          adc_excess <= adc_excess - 1;
        end

        if (adc_next < adc_limit) begin
          s_axis_tvalid <= 1'b1;
          s_axis_tdata  <= input_words[adc_next];
          s_axis_tuser  <= 1'b0;
          adc_next      <= adc_next + 1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && s_axis_tvalid && s_axis_tready && adc_on) adc_accepted++;
  end

  task automatic adc_start(int limit);
    adc_next     = 0;
    adc_accepted = 0;
    adc_limit    = limit;
    adc_gap      = 8;
    adc_excess   = 0;
    adc_phase    = 0;
    if (!$value$plusargs("adc_period_milli=%d", adc_period_milli)) adc_period_milli = 0;
    tb_top_pkg::pool_check_on = source_within_check(adc_period_milli);
    adc_on       = 1'b1;
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic write_reg(string name, int unsigned data);
    int unsigned rdata;
    bit          error;
    apb(1'b1, reg_of(name), data, rdata, error);
    if (error) fail($sformatf("write of 0x%08h to %s completed with PSLVERR", data, name));
  endtask

  task automatic read_reg(string name, output int unsigned data);
    bit error;
    apb(1'b0, reg_of(name), 0, data, error);
    if (error) fail($sformatf("read of %s completed with PSLVERR", name));
  endtask

  task automatic expect_reg(string name, int unsigned expected, int unsigned mask = '1);
    int unsigned data;
    read_reg(name, data);
    if ((data & mask) != (expected & mask))
      fail($sformatf("%s read 0x%08h, expected 0x%08h (mask 0x%08h)", name, data, expected, mask));
  endtask

  // ===========================================================================
  // Record consumer and scoreboard
  // ===========================================================================

  longint unsigned expected[int][$];
  int              received[int];
  int              records_pending;
  int              records_received;
  int              record_errors;
  int              ready_percent;
  bit              records_checked;
  bit              consumer_on;

  task automatic load_records(int phase);
    int              fd;
    int              channel;
    int              sequence_number;
    longint unsigned word;
    expected.delete();
    received.delete();
    records_pending  = 0;
    records_received = 0;
    records_checked  = cfg($sformatf("records_%0d", phase)) >= 0;
    if (!records_checked) return;
    fd = tb_top_load_pkg::open_vector($sformatf("records_%0d.txt", phase));
    while ($fscanf(fd, "%d %d %h", channel, sequence_number, word) == 3) begin
      expected[channel].push_back(word);
      records_pending++;
    end
    $fclose(fd);
  endtask

  function automatic void record_error(string message);
    if (record_errors < 20) $error("record: %s", message);
    record_errors++;
  endfunction

  function automatic void check_record(longint unsigned word);
    int channel = int'(tb_record_channel(word));
    records_received++;
    if (!received.exists(channel)) received[channel] = 0;
    received[channel]++;
    if (!records_checked) return;
    if (!expected.exists(channel) || expected[channel].size() == 0) begin
      record_error($sformatf("unexpected record 0x%016h of channel %0d sequence %0d", word,
                             channel, tb_record_sequence(word)));
    end else begin
      if (word != expected[channel][0])
        record_error($sformatf("channel %0d sequence %0d expected 0x%016h observed 0x%016h",
                               channel, tb_record_sequence(expected[channel][0]),
                               expected[channel][0], word));
      void'(expected[channel].pop_front());
      records_pending--;
    end
  endfunction

  // Ready on a random half of the clocks
  always @(negedge clk) begin
    m_axis_tready <= consumer_on && ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && tb_top_pkg::checks_on && m_axis_tvalid && m_axis_tready)
      check_record(m_axis_tdata);
  end

  // Kept as a count, because the drain polls it every clock
  function automatic int records_missing();
    return records_pending;
  endfunction

  // ===========================================================================
  // Firmware
  // ===========================================================================

  task automatic load_tables();
    write_reg("AGC_CONFIG", cfg("agc_config"));
    write_reg("TIMING_GAIN", cfg("timing_gain"));
    write_reg("CARRIER_GAIN", cfg("carrier_gain"));
    write_reg("LOCK_THRESHOLD", cfg("lock_threshold"));

    write_reg("PFB_COEF_INDEX", 0);
    foreach (coefficients[tap]) write_reg("PFB_COEF_DATA", coefficients[tap] & reg_of("PFB_COEF_DATA_MASK"));
    write_reg("PROFILE_INDEX", 0);
    foreach (profile_bins[bin]) write_reg("PROFILE_DATA", profile_bins[bin] & reg_of("PROFILE_DATA_MASK"));

    foreach (entries[i]) write_entry(entries[i]);
  endtask

  task automatic write_entry(entry_t entry);
    write_reg("CHAN_INDEX", entry.channel);
    for (int word = 0; word < 3; word++) begin
      write_reg($sformatf("CHAN_DATA%0d", word),
                tb_chan_word(word, entry.enable, entry.modulation, entry.subband, entry.bin_offset,
                             entry.fine_freq, entry.profile, entry.halfbands, entry.rate_step));
    end
  endtask

  // Commit with RUN at 0, which is applied as soon as its build completes
  task automatic commit();
    int unsigned data;
    int          waited = 0;

    write_reg("COMMIT", reg_of("COMMIT_START_MASK"));
    do begin
      read_reg("COMMIT", data);
      waited++;
      if (waited > 10_000) $fatal(1, "commit still pending (COMMIT 0x%08h)", data);
    end while ((data & reg_of("COMMIT_PENDING_MASK")) != 0);
    if ((data & reg_of("COMMIT_APPLIED_MASK")) == 0) begin
      read_reg("COMMIT_STATUS", data);
      $fatal(1, "commit of %0d channels rejected (COMMIT_STATUS 0x%08h)", entries.size(), data);
    end

    read_reg("EVENT_DATA", data);
    write_reg("IRQ_STATUS", reg_of("IRQ_ALL"));
  endtask

  // Commit while running, whose result and status registers are checked
  task automatic commit_running();
    int unsigned data;
    int unsigned expected_status;
    int unsigned expected_event;
    int          waited = 0;

    drain_events();
    foreach (late_entries[i]) write_entry(late_entries[i]);
    write_reg("COMMIT", reg_of("COMMIT_START_MASK"));
    do begin
      repeat (64) tick();
      read_reg("COMMIT", data);
      waited++;
      if (waited > 100_000) $fatal(1, "running commit still pending (COMMIT 0x%08h)", data);
    end while ((data & reg_of("COMMIT_PENDING_MASK")) != 0);
    $display("running commit finished at clock %0d with COMMIT 0x%08h", cycles, data);

    if (late_applied != 0) begin
      if (data != reg_of("COMMIT_APPLIED_MASK")) fail($sformatf("COMMIT 0x%08h, expected applied", data));
      expected_status = 0;
    end else begin
      if (data != reg_of("COMMIT_REJECTED_MASK"))
        fail($sformatf("COMMIT 0x%08h, expected rejected", data));
      expected_status = field_put(late_reason, "COMMIT_STATUS_REASON") |
                        field_put(late_index, "COMMIT_STATUS_INDEX");
    end
    expect_reg("COMMIT_STATUS", expected_status);

    if (late_applied != 0) begin
      expected_event = reg_of("EVENT_COMMIT_APPLIED") << reg_of("EVENT_KIND_SHIFT") |
                       field_put(late_frame, "EVENT_APPLIED_FRAME");
      expect_event(expected_event);
      write_reg("IRQ_STATUS", reg_of("IRQ_COMMIT_APPLIED"));
    end else begin
      expected_event = reg_of("EVENT_COMMIT_REJECTED") << reg_of("EVENT_KIND_SHIFT") |
                       late_reason | late_index << 4;
      expect_event(expected_event);
      read_reg("IRQ_STATUS", data);
      if ((data & reg_of("IRQ_COMMIT_REJECTED")) == 0)
        fail($sformatf("IRQ_STATUS 0x%08h without the commit-rejected bit", data));
      write_reg("IRQ_STATUS", reg_of("IRQ_COMMIT_REJECTED"));
    end
  endtask

  // Lock-change events of the running channels
  task automatic drain_events();
    int unsigned data;
    read_reg("EVENT_STATUS", data);
    repeat (data & reg_of("EVENT_STATUS_COUNT_MASK")) read_reg("EVENT_DATA", data);
  endtask

  // Lock-change events posted during the build may come ahead of the commit
  // event, so they are passed over
  task automatic expect_event(int unsigned expected);
    int unsigned word;
    int          reads = 0;
    do begin
      read_reg("EVENT_DATA", word);
      reads++;
    end while ((word >> reg_of("EVENT_KIND_SHIFT")) == reg_of("EVENT_LOCK_CHANGE") && reads < 64);
    if (word != expected) fail($sformatf("EVENT_DATA read 0x%08h, expected 0x%08h", word, expected));
  endtask

  function automatic int unsigned field_put(int value, string field);
    return (value << reg_of({field, "_SHIFT"})) & reg_of({field, "_MASK"});
  endfunction

  // ===========================================================================
  // Loss interrupt watch
  // ===========================================================================

  bit          irq_watch;
  int unsigned loss_mask;

  always @(posedge clk) begin
    if (rst_n && irq_watch && irq) begin
      fail("irq raised during the run");
      irq_watch <= 1'b0;
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  localparam int DRAIN_CLOCKS = 400_000;
  localparam int QUIET_CLOCKS = 20_000;

  longint unsigned cycles;

  task automatic run_phase(int phase);
    int samples = cfg($sformatf("samples_%0d", phase));
    int waited;
    int progress;

    tb_top_pkg::phase = phase;
    read_phase(phase);
    load_records(phase);
    load_tables();
    commit();

    // Lock-change events of many channels can fill the event queue, so a lost
    // event is not a loss of data here
    loss_mask = reg_of("IRQ_INPUT_OVERFLOW") | reg_of("IRQ_RECORD_DROP") |
                reg_of("IRQ_SUBBAND_OVERRUN");
    write_reg("IRQ_ENABLE", loss_mask);
    irq_watch = 1'b1;

    write_reg("CTRL", reg_of("CTRL_RUN_MASK"));
    repeat (8) tick();
    adc_start(samples);
    $display("phase %0d: %0d channels, %0d samples from clock %0d", phase, entries.size(),
             samples, cycles);

    progress = 0;
    while (adc_next < samples) begin
      repeat (1000) tick();
      if (late_commit && adc_next >= late_at) begin
        late_commit = 1'b0;
        commit_running();
      end
      if (adc_next >= progress + 1_000_000) begin
        progress += 1_000_000;
        $display("phase %0d: %0d samples at clock %0d", phase, adc_next, cycles);
        $system("date -u +%T");
      end
    end
    tick();

    waited = 0;
    while (records_missing() != 0 && waited < DRAIN_CLOCKS) begin
      tick();
      waited++;
    end
    repeat (QUIET_CLOCKS) tick();
    irq_watch = 1'b0;
    adc_on = 1'b0;
    final_checks(phase);
  endtask

  task automatic final_checks(int phase);
    int unsigned data;
    int          per_channel = cfg("symbols_per_channel");
    int          counted = 0;

    if (adc_accepted != cfg($sformatf("samples_%0d", phase)))
      fail($sformatf("ADC delivered %0d samples of %0d", adc_accepted,
                     cfg($sformatf("samples_%0d", phase))));
    if (tb_top_load_pkg::jobs_checked[phase] != cfg($sformatf("jobs_%0d", phase)))
      fail($sformatf("matched-filter probe saw %0d jobs, the model has %0d",
                     tb_top_load_pkg::jobs_checked[phase], cfg($sformatf("jobs_%0d", phase))));

    expect_reg("INPUT_OVERFLOW_COUNT", 0);
    expect_reg("RECORD_DROP_COUNT", 0);
    expect_reg("SUBBAND_OVERRUN_COUNT", 0);
    if (tb_top_pkg::pool_overruns != 0)
      fail($sformatf("spectrum pool overran %0d times", tb_top_pkg::pool_overruns));
    read_reg("IRQ_STATUS", data);
    if ((data & loss_mask) != 0) fail($sformatf("IRQ_STATUS 0x%08h shows a loss", data));
    read_reg("EVENT_STATUS", data);
    repeat (data & reg_of("EVENT_STATUS_COUNT_MASK")) begin
      int unsigned event_word;
      read_reg("EVENT_DATA", event_word);
      if ((event_word >> reg_of("EVENT_KIND_SHIFT")) != reg_of("EVENT_LOCK_CHANGE"))
        fail($sformatf("event 0x%08h after the run", event_word));
    end

    if (records_checked && records_missing() != 0) begin
      foreach (expected[channel]) begin
        if (expected[channel].size() != 0)
          record_error($sformatf("channel %0d lacks %0d records from sequence %0d", channel,
                                 expected[channel].size(), tb_record_sequence(expected[channel][0])));
      end
    end

    // Symbols of every channel against elapsed time and symbol rate
    if (per_channel > 0) begin
      int low = per_channel;
      int high = per_channel;
      foreach (entries[i]) begin
        int count = received.exists(entries[i].channel) ? received[entries[i].channel] : 0;
        if (count < low) low = count;
        if (count > high) high = count;
        if (count < per_channel - 1 || count > per_channel + 1) begin
          if (counted < 20) fail($sformatf("channel %0d delivered %0d symbols, expected %0d +- 1",
                                           entries[i].channel, count, per_channel));
          counted++;
        end
      end
      $display("phase %0d: %0d records, %0d to %0d symbols per channel (expected %0d), %0d channels off",
               phase, records_received, low, high, per_channel, counted);
    end
  endtask

  // ===========================================================================
  // Figures
  // ===========================================================================

  function automatic real to_db(real ratio);
    return 10.0 * $ln(ratio) / $ln(10.0);
  endfunction

  // An output that rounds to zero counts as rounding noise of 1/12 LSB^2 per sample
  function automatic real mean_power(int phase, int channel);
    real count;
    if (!tb_top_load_pkg::signal_power[phase].exists(channel)) return -1.0;
    count = tb_top_load_pkg::signal_count[phase][channel];
    return tb_top_load_pkg::signal_power[phase][channel] / count > 1.0 / 12.0 ?
           tb_top_load_pkg::signal_power[phase][channel] / count : 1.0 / 12.0;
  endfunction

  localparam real SELECTIVITY_TARGET = 75.0;
  localparam real ACCURACY_TARGET    = 55.0;

  task automatic report_figures();
    real worst = 1.0e9;

    foreach (measures[1][i]) begin
      measure_t unwanted = measures[1][i];
      if (unwanted.kind != "unwanted") continue;
      foreach (measures[0][j]) begin
        if (measures[0][j].channel == unwanted.channel && measures[0][j].kind == "wanted") begin
          real wanted = mean_power(0, unwanted.channel) * measures[0][j].scale;
          real leak = mean_power(1, unwanted.channel);
          real rejection;
          if (wanted < 0.0 || leak < 0.0) begin
            fail($sformatf("channel %0d has no matched-filter output to measure", unwanted.channel));
            continue;
          end
          rejection = to_db(wanted / leak);
          if (rejection < worst) worst = rejection;
          $display("selectivity channel %4d %-40s %7.1f dB%s", unwanted.channel, unwanted.label,
                   rejection, rejection < SELECTIVITY_TARGET ? "  below target" : "");
          if (rejection < SELECTIVITY_TARGET)
            fail($sformatf("channel %0d rejects %s by %.1f dB", unwanted.channel, unwanted.label,
                           rejection));
        end
      end
    end
    if (worst < 1.0e9) $display("selectivity worst %.1f dB (target %.0f dB)", worst, SELECTIVITY_TARGET);

    for (int phase = 0; phase < tb_top_load_pkg::PHASES; phase++) begin
      foreach (measures[phase][i]) begin
        measure_t item = measures[phase][i];
        real      ratio;
        if (item.kind != "twin") continue;
        if (!tb_top_load_pkg::twin_power[phase].exists(item.channel)) begin
          fail($sformatf("channel %0d has no output to compare with the twin", item.channel));
          continue;
        end
        ratio = to_db(tb_top_load_pkg::twin_power[phase][item.channel] /
                      tb_top_load_pkg::twin_error[phase][item.channel]);
        $display("accuracy channel %0d at %s: error %.1f dB below signal (target %.0f dB)",
                 item.channel, item.label, ratio, ACCURACY_TARGET);
        if (ratio < ACCURACY_TARGET)
          fail($sformatf("channel %0d at %s: error only %.1f dB below signal", item.channel,
                         item.label, ratio));
      end
    end
  endtask

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  longint unsigned cycle_limit = 64'd10_000_000;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > cycle_limit)
      $fatal(1, "watchdog: %0d clocks without the end of %s", cycles, test_name);
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "selectivity";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    idle_ports();
    adc_on        = 1'b0;
    consumer_on   = 1'b0;
    irq_watch     = 1'b0;

    read_tables();
    cycle_limit = 64'd1_000_000;
    for (int phase = 0; phase < cfg("phases"); phase++)
      cycle_limit += 64'(cfg($sformatf("samples_%0d", phase))) * 8 + 64'd1_000_000;

    // Resets between phases hold rst_n low for one clock
    for (int phase = 0; phase < cfg("phases"); phase++) begin
      rst_n = 1'b0;
      repeat (phase == 0 ? RESET_CLOCKS : 1) tick();
      tb_top_pkg::checks_on = 1'b1;
      rst_n = 1'b1;
      tick();
      consumer_on = 1'b1;
      run_phase(phase);
    end

    report_figures();
    $display("%0d clocks simulated", cycles);

    if (errors == 0 && record_errors == 0 && tb_top_load_pkg::sample_errors == 0 &&
        tb_error_count() == 0)
      $display("TEST PASSED %s", test_name);
    else
      $fatal(1, "TEST FAILED %s: %0d check, %0d record, %0d matched-filter and %0d simulator errors",
             test_name, errors, record_errors, tb_top_load_pkg::sample_errors, tb_error_count());
    $finish;
  end

endmodule

// Matched-filter output, the observation point of the selectivity and accuracy targets
bind gdc_condition tb_mf_probe u_mf_probe (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(mf.valid),
  .re   (mf.re),
  .im   (mf.im),
  .index(mf.index),
  .first(mf.first),
  .last (mf.last),
  .tag  (mf.tag)
);
