// =============================================================================
// tb_top.sv : top-level testbench of the receiver
// =============================================================================

module tb_top;

  import gdc_pkg::*;

  `include "tb_top_harness.svh"

  // ===========================================================================
  // Test configuration
  // ===========================================================================

  bit          irq_allowed;

  string       test_name;
  int          seed;
  int unsigned input_words[$];
  int          coefficients[$];
  int          profile_bins[$];
  entry_t      entries[$];

  // Sample flags: over-range, back to back, long gap, two clocks, pause before
  localparam int FLAG_TUSER = 1;
  localparam int FLAG_BURST = 2;
  localparam int FLAG_GAP   = 4;
  localparam int FLAG_PAIR  = 8;
  localparam int FLAG_PAUSE = 16;
  localparam int LONG_GAP   = 64;
  localparam int PAUSE      = 600;

  int unsigned sample_flags[int];
  string       script[$];

  function automatic int option(string key);
    return config_value.exists(key) ? config_value[key] : 0;
  endfunction

  task automatic read_vectors();
    int          fd;
    string       key;
    int          value;
    int unsigned word;
    entry_t      entry;

    fd = tb_top_pkg::open_vector("config.txt");
    while ($fscanf(fd, "%s %d", key, value) == 2) config_value[key] = value;
    $fclose(fd);

    fd = tb_top_pkg::open_vector("samples.txt");
    while ($fscanf(fd, "%h", word) == 1) input_words.push_back(word);
    $fclose(fd);

    fd = $fopen(tb_top_pkg::vector_path("sample_flags.txt"), "r");
    if (fd != 0) begin
      int index;
      while ($fscanf(fd, "%d %h", index, word) == 2) sample_flags[index] = word;
      $fclose(fd);
    end

    fd = $fopen(tb_top_pkg::vector_path("script.txt"), "r");
    if (fd != 0) begin
      string line;
      while ($fgets(line, fd) != 0) begin
        if (line.len() > 1) script.push_back(line);
      end
      $fclose(fd);
    end

    read_lock_channels();

    fd = tb_top_pkg::open_vector("coef.txt");
    while ($fscanf(fd, "%d", value) == 1) coefficients.push_back(value);
    $fclose(fd);

    fd = tb_top_pkg::open_vector("profiles.txt");
    while ($fscanf(fd, "%d", value) == 1) profile_bins.push_back(value);
    $fclose(fd);

    fd = tb_top_pkg::open_vector("channels.txt");
    while ($fscanf(fd, "%d %d %d %d %d %d %d %d %d", entry.channel, entry.enable,
                   entry.modulation, entry.subband, entry.bin_offset, entry.fine_freq,
                   entry.profile, entry.halfbands, entry.rate_step) == 9) begin
      entries.push_back(entry);
    end
    $fclose(fd);

    if (cfg("subbands") != SUBBANDS)
      $fatal(1, "vectors are for %0d sub-bands, the design has %0d", cfg("subbands"), SUBBANDS);
    if (coefficients.size() != PFB_TAPS) $fatal(1, "coef.txt holds %0d taps", coefficients.size());
    if (profile_bins.size() != PROFILES * PROFILE_BINS)
      $fatal(1, "profiles.txt holds %0d bins", profile_bins.size());
  endtask

  // ===========================================================================
  // ADC model
  // ===========================================================================

  // Inputs are driven on the falling edge, so the design samples them cleanly
  typedef enum {
    ADC_IDLE,
    ADC_NOISE,
    ADC_PLAY
  } adc_mode_e;

  adc_mode_e adc_mode;
  int        adc_next;
  int        adc_limit;
  int        adc_gap;
  int        adc_excess;
  int        adc_phase;
  int        adc_period_milli;
  int        adc_accepted;

  always @(negedge clk) begin
    s_axis_tvalid <= 1'b0;
    if (adc_mode != ADC_IDLE) begin
      if (adc_gap > 1) begin
        adc_gap <= adc_gap - 1;
      end else begin
        // Gaps of 7 and 8 clocks, kept within 2 clocks of 7.5 on average, or
        // a fixed mean period in thousandths of a clock for an off-nominal source
        if (adc_mode == ADC_PLAY && sample_flags.exists(adc_next + 1)
            && (sample_flags[adc_next + 1] & FLAG_BURST) != 0) begin
          adc_gap <= 1;
        end else if (adc_mode == ADC_PLAY && sample_flags.exists(adc_next + 1)
                     && (sample_flags[adc_next + 1] & FLAG_GAP) != 0) begin
          adc_gap <= LONG_GAP;
        end else if (adc_mode == ADC_PLAY && sample_flags.exists(adc_next + 1)
                     && (sample_flags[adc_next + 1] & FLAG_PAIR) != 0) begin
          adc_gap <= 2;
        end else if (adc_mode == ADC_PLAY && sample_flags.exists(adc_next + 1)
                     && (sample_flags[adc_next + 1] & FLAG_PAUSE) != 0) begin
          adc_gap <= PAUSE;
        end else if (adc_period_milli > 0) begin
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

        if (adc_mode == ADC_NOISE) begin
          s_axis_tvalid <= 1'b1;
          s_axis_tdata  <= $urandom & 32'h03FF_03FF;
          s_axis_tuser  <= 1'b0;
        end else if (adc_next < adc_limit) begin
          s_axis_tvalid <= 1'b1;
          s_axis_tdata  <= input_words[adc_next];
          s_axis_tuser  <= sample_flags.exists(adc_next) && (sample_flags[adc_next] & FLAG_TUSER) != 0;
          adc_next      <= adc_next + 1;
        end
      end
    end
  end

  // Over-range and full scale on the data lines in a long gap, which must not count
  always @(negedge clk) begin
    if (adc_mode == ADC_PLAY && adc_gap > 2 && sample_flags.exists(adc_next)
        && (sample_flags[adc_next] & FLAG_GAP) != 0) begin
      s_axis_tdata <= 32'h7FFF_7FFF;
      s_axis_tuser <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && s_axis_tvalid && s_axis_tready && adc_mode == ADC_PLAY) adc_accepted++;
  end

  task automatic adc_start(adc_mode_e mode, int limit);
    adc_next     = 0;
    adc_accepted = 0;
    adc_limit    = limit;
    adc_gap      = 8;
    adc_excess   = 0;
    adc_phase    = 0;
    adc_mode     = mode;
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic write_reg(string name, int unsigned data);
    int unsigned rdata;
    bit          error;
    apb(1'b1, reg_of(name), data, rdata, error);
    if (error) $error("write of 0x%08h to %s completed with PSLVERR", data, name);
  endtask

  task automatic read_reg(string name, output int unsigned data);
    bit error;
    apb(1'b0, reg_of(name), 0, data, error);
    if (error) $error("read of %s completed with PSLVERR", name);
  endtask

  task automatic expect_reg(string name, int unsigned expected, int unsigned mask = '1);
    int unsigned data;
    read_reg(name, data);
    if ((data & mask) != (expected & mask))
      $error("%s read 0x%08h, expected 0x%08h (mask 0x%08h)", name, data, expected, mask);
  endtask

  // ===========================================================================
  // Record consumer and scoreboard
  // ===========================================================================

  longint unsigned expected[int][$];
  int              records_expected;
  int              records_pending;
  int              records_received;
  int              record_errors;
  int              ready_percent;
  bit              consumer_on;

  task automatic load_records(int phase);
    int              fd;
    int              channel;
    int              sequence_number;
    longint unsigned word;
    expected.delete();
    records_expected = 0;
    records_pending  = 0;
    records_received = 0;
    fd = tb_top_pkg::open_vector($sformatf("records_%0d.txt", phase));
    while ($fscanf(fd, "%d %d %h", channel, sequence_number, word) == 3) begin
      expected[channel].push_back(word);
      records_expected++;
    end
    records_pending = records_expected;
    $fclose(fd);
  endtask

  function automatic void record_error(string message);
    int shown = 20;
    void'($value$plusargs("shown_errors=%d", shown));
    if (record_errors < shown) $error("record: %s", message);
    record_errors++;
  endfunction

  function automatic void check_record(longint unsigned word);
    int channel = int'(tb_record_channel(word));
    records_received++;
    track_lock(channel, word);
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

  always @(negedge clk) begin
    m_axis_tready <= consumer_on && ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && tb_top_pkg::checks_on && m_axis_tvalid && m_axis_tready) check_record(m_axis_tdata);
  end

  // Kept as a count, because the drain polls it every clock
  function automatic int records_missing();
    return records_pending;
  endfunction

  // ===========================================================================
  // Lock target
  // ===========================================================================

  // Per channel of lock_channels.txt: elapsed time times rate in symbols, the
  // records received, the first that carries both lock flags and the falls
  // of that pair after it
  int    lock_symbols[int];
  string lock_label[int];
  int    lock_records[int];
  int    lock_first[int];
  int    lock_drops[int];
  bit    lock_both[int];
  int    lock_errors;
  int    timing_lock_bit;
  int    carrier_lock_bit;

  task automatic read_lock_channels();
    int    fd;
    int    channel;
    int    symbols;
    string label;

    fd = $fopen(tb_top_pkg::vector_path("lock_channels.txt"), "r");
    if (fd == 0) return;
    timing_lock_bit  = int'(reg_of("RECORD_TIMING_LOCK_SHIFT"));
    carrier_lock_bit = int'(reg_of("RECORD_CARRIER_LOCK_SHIFT"));
    while ($fscanf(fd, "%d %d %s", channel, symbols, label) == 3) begin
      lock_symbols[channel] = symbols;
      lock_label[channel]   = label;
      lock_records[channel] = 0;
      lock_first[channel]   = -1;
      lock_drops[channel]   = 0;
      lock_both[channel]    = 1'b0;
    end
    $fclose(fd);
    if (lock_symbols.size() == 0) $fatal(1, "lock_channels.txt holds no channel");
  endtask

  // Observed records, whether or not they match the model
  function automatic void track_lock(int channel, longint unsigned word);
    bit both;
    if (!lock_symbols.exists(channel)) return;
    both = word[timing_lock_bit] && word[carrier_lock_bit];
    if (both && lock_first[channel] < 0) lock_first[channel] = lock_records[channel];
    if (!both && lock_both[channel]) lock_drops[channel]++;
    lock_both[channel] = both;
    lock_records[channel]++;
  endfunction

  // Both flags by record lock_limit and held to the end, and the symbol count
  // within one of elapsed time times rate
  task automatic check_lock_target();
    int limit;
    int missed = 0;

    if (lock_symbols.size() == 0) return;
    limit = cfg("lock_limit");
    $display("lock target: channel, records, elapsed time times rate, lock record, drops, result");
    foreach (lock_symbols[channel]) begin
      string first = lock_first[channel] < 0 ? "none" : $sformatf("%0d", lock_first[channel]);
      bit    met = lock_first[channel] >= 0 && lock_first[channel] <= limit
                   && lock_drops[channel] == 0
                   && lock_records[channel] >= lock_symbols[channel] - 1
                   && lock_records[channel] <= lock_symbols[channel] + 1;
      $display("lock target: %4d %4d %4d %5s %3d %6s  %s", channel, lock_records[channel],
               lock_symbols[channel], first, lock_drops[channel], met ? "met" : "missed",
               lock_label[channel]);
      if (!met) missed++;
    end
    $display("lock target: %0d of %0d channels miss (lock record at most %0d, no drop, symbols within 1)",
             missed, lock_symbols.size(), limit);
    lock_errors += missed;
  endtask

  // ===========================================================================
  // Firmware
  // ===========================================================================

  task automatic load_tables();
    int probe;

    expect_reg("ID", reg_of("ID_VALUE"));

    // The model runs the loops at the reset values of these registers
    expect_reg("AGC_CONFIG", cfg("agc_config"));
    expect_reg("TIMING_GAIN", cfg("timing_gain"));
    expect_reg("CARRIER_GAIN", cfg("carrier_gain"));
    expect_reg("LOCK_THRESHOLD", cfg("lock_threshold"));
    write_reg("AGC_CONFIG", cfg("agc_config"));
    write_reg("TIMING_GAIN", cfg("timing_gain"));
    write_reg("CARRIER_GAIN", cfg("carrier_gain"));
    write_reg("LOCK_THRESHOLD", cfg("lock_threshold"));

    write_reg("PFB_COEF_INDEX", 0);
    foreach (coefficients[tap]) write_reg("PFB_COEF_DATA", coefficients[tap] & reg_of("PFB_COEF_DATA_MASK"));
    probe = 1537;
    write_reg("PFB_COEF_INDEX", probe);
    expect_reg("PFB_COEF_DATA", coefficients[probe] & reg_of("PFB_COEF_DATA_MASK"));

    write_reg("PROFILE_INDEX", 0);
    foreach (profile_bins[bin]) write_reg("PROFILE_DATA", profile_bins[bin] & reg_of("PROFILE_DATA_MASK"));
    write_reg("PROFILE_INDEX", tb_profile_index(3, 64));
    expect_reg("PROFILE_DATA", profile_bins[3*PROFILE_BINS+64] & reg_of("PROFILE_DATA_MASK"));
  endtask

  task automatic write_channels();
    foreach (entries[i]) begin
      write_reg("CHAN_INDEX", entries[i].channel);
      for (int word = 0; word < 3; word++) begin
        write_reg($sformatf("CHAN_DATA%0d", word), chan_word(entries[i], word));
      end
    end

    foreach (entries[i]) begin
      write_reg("CHAN_INDEX", entries[i].channel);
      for (int word = 0; word < 3; word++) begin
        expect_reg($sformatf("CHAN_DATA%0d", word), chan_word(entries[i], word));
      end
    end
  endtask

  function automatic int unsigned chan_word(entry_t entry, int word);
    return tb_chan_word(word, entry.enable, entry.modulation, entry.subband, entry.bin_offset,
                        entry.fine_freq, entry.profile, entry.halfbands, entry.rate_step);
  endfunction

  // Commit, then wait for the interrupt of the applied plan
  task automatic commit(int expected_frame);
    int unsigned data;
    int          waited = 0;

    irq_allowed = 1'b1;
    write_reg("IRQ_ENABLE", reg_of("IRQ_COMMIT_APPLIED"));
    write_reg("COMMIT", reg_of("COMMIT_START_MASK"));
    while (!irq) begin
      tick();
      waited++;
      if (waited > 3 * FRAME_PFB_FRAMES * PFB_FRAME_CLOCKS) begin
        int unsigned commit_word;
        int unsigned irq_status;
        int unsigned commit_status;
        int unsigned event_data;
        read_reg("COMMIT", commit_word);
        read_reg("COMMIT_STATUS", commit_status);
        read_reg("IRQ_STATUS", irq_status);
        read_reg("EVENT_DATA", event_data);
        $fatal(1, "no commit-applied irq within three frames (COMMIT 0x%08h COMMIT_STATUS 0x%08h IRQ_STATUS 0x%08h event 0x%08h)",
               commit_word, commit_status, irq_status, event_data);
      end
    end

    read_reg("COMMIT", data);
    if ((data & reg_of("COMMIT_APPLIED_MASK")) == 0 || (data & reg_of("COMMIT_PENDING_MASK")) != 0)
      $error("COMMIT read 0x%08h after the applied interrupt", data);

    expect_reg("COMMIT_STATUS", 0);

    // A commit with RUN at 0 is applied at once and reports frame 0
    read_reg("EVENT_DATA", data);
    if ((data >> reg_of("EVENT_KIND_SHIFT")) != reg_of("EVENT_COMMIT_APPLIED"))
      $error("first event 0x%08h is not commit applied", data);
    else if (expected_frame < 0 && (data & reg_of("EVENT_INFO_MASK")) != reg_of("EVENT_APPLIED_AT_ONCE_MASK"))
      $error("commit with RUN at 0 reported 0x%08h", data);
    else if (expected_frame >= 0 && (data & reg_of("EVENT_INFO_MASK")) != expected_frame)
      $error("plan active from frame %0d, expected %0d",
             data & reg_of("EVENT_APPLIED_FRAME_MASK"), expected_frame);

    write_reg("IRQ_STATUS", reg_of("IRQ_COMMIT_APPLIED"));
    tick();
    if (irq) $error("irq still high after its status bit was cleared");
    write_reg("IRQ_ENABLE", 0);
    irq_allowed = 1'b0;
  endtask

  task automatic set_run();
    adc_mode = ADC_IDLE;
    write_reg("CTRL", reg_of("CTRL_RUN_MASK"));
    repeat (8) tick();
  endtask

  // ===========================================================================
  // Scripted register traffic
  // ===========================================================================

  // A script line is "<when> <action> <arguments>", where <when> is pre (before
  // RUN is set), an input sample number, or end (after the drain)
  bit agc_recovered;
  int script_errors;

  // Separators are compared as character codes, because the four-state
  // simulator reads the escapes of a string literal as plain letters
  function automatic void split(string line, ref string words[$]);
    int first = 0;
    words.delete();
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] inside {8'd9, 8'd10, 8'd13, 8'd32}) begin
        if (i > first) words.push_back(line.substr(first, i - 1));
        first = i + 1;
      end
    end
  endfunction

  function automatic void script_error(string line, string message);
    $error("script line \"%s\": %s", line.substr(0, line.len() - 2), message);
    script_errors++;
  endfunction

  task automatic script_status(string line, string words[$]);
    int          channel = words[2].atoi();
    int          repeats = words[3].atoi();
    string       tag = words[4];
    int          choices = words[5].atoi();
    int unsigned word0;
    int unsigned word1;
    bit          error0;
    bit          error1;
    bit          found;

    if (words.size() != 6 + 2 * choices) script_error(line, "malformed status action");
    write_reg("STATUS_INDEX", channel);
    for (int r = 0; r < repeats; r++) begin
      apb(1'b0, reg_of("STATUS_DATA0"), 0, word0, error0);
      apb(1'b0, reg_of("STATUS_DATA1"), 0, word1, error1);
      found = 1'b0;
      for (int c = 0; c < choices; c++) begin
        if (word0 == words[6+2*c].atohex() && word1 == words[7+2*c].atohex()) found = 1'b1;
      end
      if (error0 || error1 || !found) begin
        script_error(line, $sformatf("channel %0d read STATUS 0x%08h 0x%08h (errors %0d %0d) in read %0d",
                                     channel, word0, word1, error0, error1, r));
        break;
      end
    end
    if (found && tag == "recovery") agc_recovered = 1'b1;
  endtask

  task automatic script_events(string line, string words[$]);
    int          count = words[2].atoi();
    int unsigned mask = words[3].atohex();
    int unsigned wanted[$];
    int unsigned data;
    bit          error;

    for (int i = 0; i < count; i++) wanted.push_back(words[4+i].atohex() & mask);
    for (int i = 0; i < count; i++) begin
      int where[$];
      apb(1'b0, reg_of("EVENT_DATA"), 0, data, error);
      where = wanted.find_first_index(value) with (value == (data & mask));
      if (error || where.size() == 0) begin
        script_error(line, $sformatf("event %0d read 0x%08h (error %0d), not expected", i, data, error));
      end else begin
        wanted.delete(where[0]);
      end
    end
  endtask

  // Rejected commits aimed at the clock in which an overrun event is posted.
  // The slot start to overrun post and the write to rejection post are measured
  // on the scheduler's ports, and each attempt uses the figures of the one
  // before. When both results wait in one clock the overrun is posted first and
  // the rejection one clock after its own time.
  bit two_waiting_seen;

  // Slots ahead of a drop at which its commit is timed, more than a build
  localparam int AIM_SLOTS = 3;

  task automatic wait_slot_start(int frame, int slot);
    while (tb_top_pkg::slot_started != slot || tb_top_pkg::frame_started != frame) tick();
  endtask

  function automatic int posts(bit rejections);
    return rejections ? tb_top_pkg::rejected_posts.size() : tb_top_pkg::overrun_posts.size();
  endfunction

  task automatic wait_posts(bit rejections, int count, string line);
    int waited = 0;
    while (posts(rejections) < count && waited < 4 * FRAME_PFB_FRAMES * PFB_FRAME_CLOCKS) begin
      tick();
      waited++;
    end
    if (posts(rejections) < count)
      script_error(line, $sformatf("%0d events posted, %0d expected", posts(rejections), count));
  endtask

  task automatic script_collide(string line, string words[$]);
    int              slot_clocks = words[2].atoi();
    int unsigned     status = words[3].atohex();
    int unsigned     rejected = words[4].atohex();
    int              drops = words[5].atoi();
    longint          offset = 0;
    longint          latency = 0;
    int              attempts = 0;
    int unsigned     data;

    two_waiting_seen = 1'b0;
    tb_top_pkg::overrun_posts.delete();
    tb_top_pkg::rejected_posts.delete();
    for (int i = 0; i < drops; i++) begin
      int              frame = words[6 + 3 * i].atoi();
      int              slot = words[7 + 3 * i].atoi();
      int unsigned     overrun = words[8 + 3 * i].atohex();
      int unsigned     wanted[$];
      longint unsigned start = 0;
      longint unsigned slot_clock;
      bit              aimed = i > 0 && !two_waiting_seen;

      // Commit written so that its rejection would be posted with the overrun
      if (aimed) begin
        longint unsigned target;
        wait_slot_start(frame, slot - AIM_SLOTS);
        target = tb_top_pkg::slot_start_clock + longint'(AIM_SLOTS * slot_clocks) + offset - latency;
        if (target <= tb_top_pkg::scheduler_clock) begin
          script_error(line, $sformatf("commit for the drop of slot %0d due before it can be written", slot));
          aimed = 1'b0;
        end else begin
          while (tb_top_pkg::scheduler_clock < target) tick();
          start = tb_top_pkg::scheduler_clock;
          write_reg("COMMIT", reg_of("COMMIT_START_MASK"));
          attempts++;
        end
      end

      wait_slot_start(frame, slot);
      slot_clock = tb_top_pkg::slot_start_clock;
      wait_posts(1'b0, i + 1, line);
      offset = longint'(tb_top_pkg::overrun_posts[i]) - longint'(slot_clock);
      if (aimed) begin
        longint unsigned posted;
        string           note = "";
        wait_posts(1'b1, attempts, line);
        posted = tb_top_pkg::rejected_posts[$];
        if (posted == tb_top_pkg::overrun_posts[i] + 1 && longint'(posted - start) == latency + 1) begin
          two_waiting_seen = 1'b1;
          note             = ", one clock late behind the overrun";
        end else begin
          latency = longint'(posted - start);
        end
        $display("drop of slot %0d: overrun posted %0d clocks after the slot start, rejection %0d clocks after the write%s",
                 slot, offset, posted - start, note);
        wanted.push_back(posted > tb_top_pkg::overrun_posts[i] ? overrun : rejected);
        wanted.push_back(posted > tb_top_pkg::overrun_posts[i] ? rejected : overrun);
        poll_commit_done(line);
        expect_reg("COMMIT_STATUS", status);
      end else begin
        wanted.push_back(overrun);
      end

      // Events in the order of posting
      expect_reg("EVENT_STATUS", wanted.size(), reg_of("EVENT_STATUS_COUNT_MASK"));
      foreach (wanted[k]) begin
        read_reg("EVENT_DATA", data);
        if (data != wanted[k]) script_error(line, $sformatf("event %0d of the drop of slot %0d read 0x%08h, expected 0x%08h",
                                                            k, slot, data, wanted[k]));
      end

      // A first rejection away from any overrun gives the write to post time
      if (i == 0) begin
        start = tb_top_pkg::scheduler_clock;
        write_reg("COMMIT", reg_of("COMMIT_START_MASK"));
        attempts++;
        wait_posts(1'b1, attempts, line);
        latency = longint'(tb_top_pkg::rejected_posts[$] - start);
        poll_commit_done(line);
        expect_reg("COMMIT_STATUS", status);
        expect_reg("EVENT_DATA", rejected);
        $display("drop of slot %0d: overrun posted %0d clocks after the slot start, a rejection %0d clocks after the write",
                 slot, offset, latency);
      end
    end
    if (!two_waiting_seen) script_error(line, $sformatf("no rejection waited beside an overrun in %0d attempts", attempts - 1));
  endtask

  task automatic poll_commit_done(string line);
    int unsigned data;
    int          waited = 0;
    do begin
      read_reg("COMMIT", data);
      waited++;
    end while ((data & reg_of("COMMIT_PENDING_MASK")) != 0 && waited < 4096);
    if ((data & reg_of("COMMIT_REJECTED_MASK")) == 0) script_error(line, $sformatf("COMMIT read 0x%08h", data));
  endtask

  task automatic script_action(string line);
    string       words[$];
    int unsigned data;
    bit          error;

    split(line, words);
    case (words[1])
      "write", "strobe": begin
        bit [3:0] strobes = words[1] == "strobe" ? 4'(words[4].atohex()) : 4'hF;
        int       wanted = words[words.size()-1].atoi();
        apb_strobed(1'b1, words[2].atohex(), words[3].atohex(), strobes, data, error);
        if (error != wanted) script_error(line, $sformatf("PSLVERR %0d", error));
      end
      "read": begin
        int unsigned mask = words[4].atohex();
        apb(1'b0, words[2].atohex(), 0, data, error);
        if (error != words[5].atoi() || (data & mask) != (words[3].atohex() & mask))
          script_error(line, $sformatf("read 0x%08h PSLVERR %0d", data, error));
      end
      "poll": begin
        int unsigned mask = words[3].atohex();
        int          waited = 0;
        do begin
          apb(1'b0, words[2].atohex(), 0, data, error);
          waited += 4;
        end while ((data & mask) != (words[4].atohex() & mask) && waited < words[5].atoi());
        if ((data & mask) != (words[4].atohex() & mask))
          script_error(line, $sformatf("last read 0x%08h", data));
      end
      "range": begin
        int unsigned mask = words[3].atohex();
        apb(1'b0, words[2].atohex(), 0, data, error);
        if (error || (data & mask) < words[4].atoi() || (data & mask) > words[5].atoi())
          script_error(line, $sformatf("read 0x%08h PSLVERR %0d", data, error));
      end
      "irqen": begin
        int unsigned mask = words[2].atohex();
        if (mask != 0) irq_allowed = 1'b1;
        write_reg("IRQ_ENABLE", mask);
        if (mask == 0) begin
          repeat (2) tick();
          irq_allowed = 1'b0;
        end
      end
      "irq": begin
        if (irq != 1'(words[2].atoi())) script_error(line, $sformatf("irq is %0d", irq));
      end
      "waitirq": begin
        int waited = 0;
        while (irq != 1'(words[2].atoi()) && waited < words[3].atoi()) begin
          tick();
          waited++;
        end
        if (irq != 1'(words[2].atoi())) script_error(line, "irq did not change");
      end
      "ready": ready_percent = words[2].atoi();
      "prot": random_prot = words[2].atoi() != 0;
      "clocks": repeat (words[2].atoi()) tick();
      "status": script_status(line, words);
      "events": script_events(line, words);
      "collide": script_collide(line, words);
      default: $fatal(1, "unknown script action in \"%s\"", line);
    endcase
  endtask

  task automatic run_script(string section);
    foreach (script[i]) begin
      string words[$];
      split(script[i], words);
      if (section == "run" && words[0] != "pre" && words[0] != "end") begin
        // The sample number is converted once, because a wait re-evaluates
        // its whole condition at every time step
        int at = words[0].atoi();
        wait (adc_next >= at);
        tick();
        script_action(script[i]);
      end else if (words[0] == section) begin
        script_action(script[i]);
      end
    end
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  localparam int DRAIN_CLOCKS = 200_000;
  localparam int QUIET_CLOCKS = 20_000;

  // Programme, run the input and, unless cut by reset, drain and check
  task automatic run_phase(int phase);
    int commit_sample = cfg($sformatf("commit_sample_%0d", phase));
    int samples = cfg($sformatf("samples_%0d", phase));
    int waited;

    tb_top_pkg::phase = phase;
    load_records(phase);
    adc_period_milli = option("adc_period_milli");
    tb_top_pkg::pool_check_on = source_within_check(adc_period_milli);
    adc_start(ADC_NOISE, 0);

    load_tables();
    write_channels();
    if (commit_sample < 0) commit(-1);
    run_script("pre");
    set_run();
    adc_start(ADC_PLAY, samples);

    if (commit_sample >= 0) begin
      wait (adc_next >= commit_sample);
      tick();
      if (records_received != 0) $error("records before the first commit after reset");
      commit(1);
    end

    run_script("run");
    wait (adc_next >= samples);
    tick();
    if (cfg("phases") > 1 && phase == 0) return;

    waited = 0;
    while (records_missing() != 0 && waited < DRAIN_CLOCKS) begin
      tick();
      waited++;
    end
    repeat (QUIET_CLOCKS) tick();
    adc_mode = ADC_IDLE;
    run_script("end");
    final_checks(phase);
  endtask

  task automatic final_checks(int phase);
    int fd;
    int channel;
    int unsigned word0;
    int unsigned word1;

    check_lock_target();
    if (records_missing() != 0) begin
      foreach (expected[ch]) begin
        if (expected[ch].size() != 0)
          record_error($sformatf("channel %0d lacks %0d records from sequence %0d", ch,
                                 expected[ch].size(), tb_record_sequence(expected[ch][0])));
      end
    end
    for (int point = 0; point < 2; point++) begin
      if (tb_top_pkg::jobs_checked[point][phase] != cfg($sformatf("jobs_%0d", phase)))
        $error("stream monitor %0d saw %0d jobs, the model has %0d", point,
               tb_top_pkg::jobs_checked[point][phase], cfg($sformatf("jobs_%0d", phase)));
    end
    if (adc_accepted != cfg($sformatf("samples_%0d", phase)))
      $error("ADC delivered %0d samples of %0d", adc_accepted, cfg($sformatf("samples_%0d", phase)));

    expect_reg("INPUT_OVERFLOW_COUNT", 0);
    expect_reg("RECORD_DROP_COUNT", 0);
    expect_reg("SUBBAND_OVERRUN_COUNT", 0);
    expect_reg("EVENT_STATUS", 0, reg_of("EVENT_STATUS_COUNT_MASK"));
    if (tb_top_pkg::pool_overruns != option("pool_overruns"))
      $error("spectrum pool overran %0d times, the model has %0d", tb_top_pkg::pool_overruns,
             option("pool_overruns"));

    fd = tb_top_pkg::open_vector($sformatf("status_%0d.txt", phase));
    while ($fscanf(fd, "%d %h %h", channel, word0, word1) == 3) begin
      write_reg("STATUS_INDEX", channel);
      expect_reg("STATUS_DATA0", word0);
      expect_reg("STATUS_DATA1", word1);
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  task automatic reset_design(int clocks = RESET_CLOCKS);
    rst_n = 1'b0;
    repeat (clocks) tick();
  endtask

  // Release reset with an APB read and an input sample in the first clock after it
  task automatic release_with_traffic();
    int unsigned data;
    bit          error;
    rst_n         = 1'b1;
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = 32'h1234_5678;
    apb(1'b0, reg_of("CTRL"), 0, data, error);
    if (error || data != 0) $error("CTRL read 0x%08h error %0d in the first clock after reset", data,
                                   error);
  endtask

  task automatic check_after_reset();
    expect_reg("INPUT_OVERFLOW_COUNT", 0);
    expect_reg("COMMIT", 0);
    expect_reg("EVENT_STATUS", 0);
    foreach (entries[i]) begin
      write_reg("CHAN_INDEX", entries[i].channel);
      for (int word = 0; word < 3; word++) expect_reg($sformatf("CHAN_DATA%0d", word), 0);
      write_reg("STATUS_INDEX", entries[i].channel);
      expect_reg("STATUS_DATA0", 0);
      expect_reg("STATUS_DATA1", 0);
    end
  endtask

  // Random inputs while the design is held in reset from its power-up state
  task automatic random_inputs(int clocks);
    repeat (clocks) begin
      psel          = 1'($urandom_range(1));
      penable       = 1'($urandom_range(1));
      pwrite        = 1'($urandom_range(1));
      paddr         = 16'($urandom);
      pwdata        = $urandom;
      pstrb         = 4'($urandom);
      s_axis_tvalid = 1'($urandom_range(1));
      s_axis_tdata  = $urandom;
      s_axis_tuser  = 1'($urandom);
      tick();
    end
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  longint unsigned cycles;
  longint unsigned cycle_limit = 64'd50_000_000;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > cycle_limit) $fatal(1, "watchdog: %0d clocks without the end of %s", cycles,
                                     test_name);
  end

  // ===========================================================================
  // Reset from an unknown state
  // ===========================================================================

  localparam int X_RUN_CLOCKS = 3000;

  int x_errors;

  // Data inputs stay unknown in reset, because nothing may be taken from them there
  task automatic reset_from_x(int clocks = RESET_CLOCKS);
    int unsigned data;
    bit          error;

    cycle_limit   = 64'(RESET_CLOCKS + X_RUN_CLOCKS) + 64'd10_000;
    s_axis_tdata  = 'x;
    s_axis_tuser  = 'x;
    paddr         = 'x;
    pwdata        = 'x;
    pstrb         = 'x;
    pprot         = 'x;
    tb_top_pkg::checks_on = 1'b1;
    reset_design(clocks);

    // APB read and input sample in the first clock after reset
    rst_n         = 1'b1;
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = 32'h0155_02AA;
    s_axis_tuser  = 1'b0;
    apb(1'b0, reg_of("ID"), 0, data, error);
    if (error || data != reg_of("ID_VALUE"))
      $error("ID read 0x%08h error %0d in the first clock after reset", data, error);

    consumer_on = 1'b1;
    expect_reg("CTRL", 0);
    expect_reg("COMMIT", 0);
    expect_reg("IRQ_STATUS", 0);
    expect_reg("EVENT_STATUS", 0);
    expect_reg("INPUT_OVERFLOW_COUNT", 0);
    write_reg("IRQ_ENABLE", 0);

    adc_start(ADC_NOISE, 0);
    repeat (X_RUN_CLOCKS) tick();
    adc_mode = ADC_IDLE;
    expect_reg("ID", reg_of("ID_VALUE"));

    if (x_errors != 0) $fatal(1, "TEST FAILED %s: %0d unknown outputs", test_name, x_errors);
  endtask

  // ===========================================================================
  // Reset in mid-operation and the first clock after it
  // ===========================================================================

  function automatic void reset_error(string message);
    $error("reset: %s", message);
    script_errors++;
  endfunction

  // Write whose setup phase is in the last clock of reset, with a sample and a
  // ready record consumer on the same clocks
  task automatic reset_with_setup(int unsigned address, int unsigned data, int clocks);
    int waited = 0;
    rst_n = 1'b0;
    repeat (clocks - 1) tick();
    ready_percent = 100;
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = 32'h0101_0202;
    psel          = 1'b1;
    penable       = 1'b0;
    pwrite        = 1'b1;
    paddr         = 16'(address);
    pwdata        = data;
    pstrb         = 4'hF;
    tick();
    rst_n   = 1'b1;
    penable = 1'b1;
    while (!pready && waited < APB_TIMEOUT) begin
      tick();
      s_axis_tvalid = 1'b0;
      waited++;
    end
    s_axis_tvalid = 1'b0;
    if (pslverr || waited != 1)
      reset_error($sformatf("write set up in reset took %0d wait states, PSLVERR %0d", waited, pslverr));
    tick();
    psel          = 1'b0;
    penable       = 1'b0;
    ready_percent = 50;
  endtask

  // Both reset lengths in turn, the long one first
  task automatic reset_ports();
    foreach (RESET_LENGTHS[length]) reset_ports_once(RESET_LENGTHS[length]);
  endtask

  task automatic reset_ports_once(int clocks);
    int unsigned data;
    bit          error;

    cycle_limit = cycles + 64'd200_000;

    // Pending commit, a queued event and a running front end
    write_reg("COMMIT", reg_of("COMMIT_START_MASK"));
    repeat (20000) tick();
    write_reg("CTRL", reg_of("CTRL_RUN_MASK"));
    write_reg("COMMIT", reg_of("COMMIT_START_MASK"));
    expect_reg("COMMIT", reg_of("COMMIT_PENDING_MASK"), reg_of("COMMIT_PENDING_MASK"));
    adc_start(ADC_NOISE, 0);
    repeat (2000) tick();
    reset_with_setup(reg_of("OVERLOAD_WINDOW"), 32'h0000_0123, clocks);
    expect_reg("OVERLOAD_WINDOW", 32'h0000_0123);
    expect_reg("CTRL", 0);
    expect_reg("COMMIT", 0);
    expect_reg("EVENT_STATUS", 0);
    expect_reg("IRQ_STATUS", 0);
    write_reg("COMMIT", reg_of("COMMIT_START_MASK"));
    expect_reg("COMMIT", reg_of("COMMIT_PENDING_MASK"), reg_of("COMMIT_PENDING_MASK"));

    // Reset while the commit builds, then an indirect read in the first clock after it
    repeat (500) tick();
    reset_design(clocks);
    rst_n = 1'b1;
    apb(1'b0, reg_of("CHAN_DATA0"), 0, data, error);
    if (error || data != 0) reset_error($sformatf("CHAN_DATA0 read 0x%08h PSLVERR %0d after reset", data, error));
    expect_reg("COMMIT", 0);
    expect_reg("OVERLOAD_WINDOW", 32'h0000_0400);

    // A record consumer that was ready throughout sees no record
    adc_mode = ADC_IDLE;
    repeat (2000) tick();
    if (records_received != 0 || record_errors != 0)
      reset_error($sformatf("%0d records after reset with no plan", records_received));
  endtask

  // ===========================================================================
  // Front-end flag set as its clear reaches the front end
  // ====================================================================  endtask

  // ===========================================================================

  // A drop or an overloaded sample in the clock in which the clear reaches the
  // front end wins, the flag stays set and no new event is posted (Ports and
  // Registers, sections 2 and 9, and the design description, section 9.1). The
  // bit then reads 1 in every read after the write and irq holds. The clear
  // meets a set or not as the input lines up, so each write is judged by the
  // flag and the events after it, and some writes must meet a set.

  bit irq_watch;
  int irq_falls;

  always @(posedge clk) begin
    if (irq_watch && irq !== 1'b1) irq_falls++;
  end

  function automatic void flag_error(string message);
    $error("flag_meets_clear: %s", message);
    script_errors++;
  endfunction

  // Pops the event queue empty and counts the events of one kind
  task automatic pop_events(int unsigned kind, output int found);
    int unsigned data;
    found = 0;
    for (int i = 0; i <= int'(reg_of("EVENT_QUEUE_DEPTH")); i++) begin
      read_reg("EVENT_STATUS", data);
      if ((data & reg_of("EVENT_STATUS_COUNT_MASK")) == 0) break;
      read_reg("EVENT_DATA", data);
      if ((data >> reg_of("EVENT_KIND_SHIFT")) == kind) found++;
    end
  endtask

  // Samples of value 0, each followed by a gap of one or two clocks
  task automatic play_samples(int count, int unsigned flags);
    adc_mode = ADC_IDLE;
    tick();
    input_words.delete();
    sample_flags.delete();
    for (int i = 0; i < count; i++) begin
      input_words.push_back(0);
      sample_flags[i] = flags;
    end
    adc_start(ADC_PLAY, count);
  endtask

  // One clearing write and four reads of IRQ_STATUS back to back. The clear
  // was lost if the flag is set 64 clocks later and posted no event, since a
  // flag that was cleared posts one when it rises again. Returns 1 if so.
  task automatic clear_attempt(string name, int unsigned data, int unsigned mask, int unsigned kind,
                               int offset, output bit lost);
    int unsigned reads[4];
    int unsigned count_before;
    int unsigned count_after;
    int unsigned status_after;
    int          found;
    pop_events(kind, found);
    read_reg("INPUT_OVERFLOW_COUNT", count_before);
    repeat (offset) tick();
    irq_falls = 0;
    irq_watch = 1'b1;
    write_reg(name, data);
    foreach (reads[i]) read_reg("IRQ_STATUS", reads[i]);
    irq_watch = 1'b0;
    read_reg("INPUT_OVERFLOW_COUNT", count_after);
    repeat (64) tick();
    read_reg("IRQ_STATUS", status_after);
    repeat (8) tick();
    pop_events(kind, found);
    lost = found == 0 && (status_after & mask) != 0;
    if (!lost) return;
    foreach (reads[i]) begin
      if ((reads[i] & mask) == 0)
        flag_error($sformatf("write of 0x%08h to %s lost to a set, yet read %0d of IRQ_STATUS gave 0x%08h",
                             data, name, i, reads[i]));
    end
    if (irq_falls != 0)
      flag_error($sformatf("irq fell for %0d clocks after a write of 0x%08h to %s that a set met",
                           irq_falls, data, name));
    if (mask == reg_of("IRQ_INPUT_OVERFLOW") && count_after <= count_before)
      flag_error($sformatf("INPUT_OVERFLOW_COUNT went from %0d to %0d across a lost clear",
                           count_before, count_after));
  endtask

  task automatic flag_meets_clear();
    int unsigned overflow = reg_of("IRQ_INPUT_OVERFLOW");
    int unsigned overload = reg_of("IRQ_ADC_OVERLOAD");
    int unsigned data;
    int          found;
    bit          lost;
    int          lost_overload = 0;
    int          lost_overflow = 0;
    int          lost_count = 0;

    cycle_limit = cycles + 64'd400_000;
    irq_allowed = 1'b1;

    // The filed case: every overloaded sample raises the flag, one sample
    // first and then a sample every 2 clocks
    write_reg("OVERLOAD_WINDOW", 0);
    write_reg("OVERLOAD_LIMIT", 1);
    write_reg("CTRL", reg_of("CTRL_RUN_MASK"));
    play_samples(1, FLAG_TUSER);
    repeat (100) tick();
    expect_reg("IRQ_STATUS", overload, overload);
    pop_events(int'(EVENT_ADC_OVERLOAD), found);
    if (found != 1) flag_error($sformatf("%0d ADC-overload events for one overloaded sample", found));
    write_reg("IRQ_ENABLE", overload);
    play_samples(20_000, FLAG_TUSER | FLAG_PAIR);
    repeat (100) tick();
    for (int attempt = 0; attempt < 12; attempt++) begin
      clear_attempt("IRQ_STATUS", overload, overload, int'(EVENT_ADC_OVERLOAD), attempt % 3, lost);
      lost_overload += int'(lost);
    end

    // A source of one sample per clock overflows the input FIFO
    write_reg("IRQ_ENABLE", overflow);
    play_samples(20_000, FLAG_BURST);
    repeat (100) tick();
    expect_reg("IRQ_STATUS", overflow, overflow);
    for (int attempt = 0; attempt < 12; attempt++) begin
      clear_attempt("IRQ_STATUS", overflow, overflow, int'(EVENT_INPUT_OVERFLOW), attempt % 3, lost);
      lost_overflow += int'(lost);
      clear_attempt("INPUT_OVERFLOW_COUNT", 0, overflow, int'(EVENT_INPUT_OVERFLOW), attempt % 3, lost);
      lost_count += int'(lost);
    end
    $display("flag_meets_clear: clears lost to a set: %0d of 12 overload, %0d of 12 overflow, %0d of 12 count writes",
             lost_overload, lost_overflow, lost_count);
    if (lost_overload == 0 || lost_overflow == 0 || lost_count == 0)
      flag_error("no clear met a set");

    // A clear that no set meets reads 0 in the first read after the write
    adc_mode = ADC_IDLE;
    repeat (2000) tick();
    write_reg("IRQ_ENABLE", overflow | overload);
    expect_reg("IRQ_STATUS", overflow | overload, overflow | overload);
    write_reg("IRQ_STATUS", overflow | overload);
    read_reg("IRQ_STATUS", data);
    if ((data & (overflow | overload)) != 0)
      flag_error($sformatf("IRQ_STATUS read 0x%08h after a clear that no set met", data));
    expect_reg("INPUT_OVERFLOW_COUNT", 0);
    if (irq !== 1'b0) flag_error("irq high after both flags were cleared");
    pop_events(int'(EVENT_ADC_OVERLOAD), found);
    write_reg("IRQ_ENABLE", 0);
    write_reg("CTRL", 0);
  endtask

  // ===========================================================================
  // Reset of one clock with an interrupt raised
  // ===========================================================================

  // An empty commit is applied at once with RUN clear, which raises irq with
  // every enable set. The reset then holds rst_n low for one rising edge only.
  task automatic reset_irq();
    int unsigned data;
    bit          error;
    int          waited = 0;

    cycle_limit = cycles + 64'd100_000;

    irq_allowed = 1'b1;
    write_reg("IRQ_ENABLE", reg_of("IRQ_ALL"));
    write_reg("COMMIT", reg_of("COMMIT_START_MASK"));
    while (!irq && waited < 3 * FRAME_PFB_FRAMES * PFB_FRAME_CLOCKS) begin
      tick();
      waited++;
    end
    if (!irq) reset_error("no irq after an empty commit");
    expect_reg("COMMIT", reg_of("COMMIT_APPLIED_MASK"), reg_of("COMMIT_APPLIED_MASK"));
    expect_reg("IRQ_STATUS", reg_of("IRQ_COMMIT_APPLIED"), reg_of("IRQ_COMMIT_APPLIED"));

    // Read set up in the first clock after reset, with a sample beside it
    rst_n = 1'b0;
    tick();
    irq_allowed   = 1'b0;
    rst_n         = 1'b1;
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = 32'h0203_0405;
    if (irq) reset_error("irq high in the first clock after reset");
    apb(1'b0, reg_of("IRQ_STATUS"), 0, data, error);
    s_axis_tvalid = 1'b0;
    if (error || data != 0)
      reset_error($sformatf("IRQ_STATUS read 0x%08h PSLVERR %0d in the first clock after reset", data, error));

    expect_reg("IRQ_ENABLE", 0);
    expect_reg("CTRL", 0);
    expect_reg("COMMIT", 0);
    expect_reg("COMMIT_STATUS", 0);
    expect_reg("EVENT_STATUS", 0);
    expect_reg("INPUT_OVERFLOW_COUNT", 0);
    expect_reg("OVERLOAD_WINDOW", 32'h0000_0400);

    // The design runs on after the reset, and a commit still raises irq
    adc_start(ADC_NOISE, 0);
    repeat (2000) tick();
    adc_mode = ADC_IDLE;
    commit(-1);
  endtask

  // ===========================================================================
  // Protocol assertions
  // ===========================================================================

  // Holds from the first clock, whatever the power-up state
  property idle_in_reset;
    @(posedge clk) !rst_n |-> !s_axis_tready && !m_axis_tvalid && !pready;
  endproperty

  property first_clock_quiet;
    @(posedge clk) disable iff (!tb_top_pkg::checks_on)
    $rose(rst_n) |-> !m_axis_tvalid;
  endproperty

  property no_interrupt_unless_enabled;
    @(posedge clk) disable iff (!rst_n || !tb_top_pkg::checks_on)
    !irq_allowed |-> !irq;
  endproperty

  // No X or Z on a control output once out of reset
  property known_controls;
    @(posedge clk) disable iff (!tb_top_pkg::checks_on)
    rst_n |-> !$isunknown({s_axis_tready, m_axis_tvalid, pready, pslverr, irq});
  endproperty

  property known_read_data;
    @(posedge clk) disable iff (!tb_top_pkg::checks_on)
    rst_n && psel && penable && pready && !pwrite |-> !$isunknown(prdata);
  endproperty

  // ===========================================================================
  // Cover points
  // ===========================================================================

  localparam int RECORD_OVERLOAD_BIT = 34;

  c_adc_overload_burst : cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tready && m_axis_tdata[RECORD_OVERLOAD_BIT]);

  c_agc_recovery : cover property (@(posedge clk) disable iff (!rst_n) $rose(agc_recovered));

  assert property (idle_in_reset) else $error("a port accepts or offers a transfer in reset");
  assert property (first_clock_quiet) else $error("m_axis_tvalid high in the first clock after reset");
  assert property (no_interrupt_unless_enabled) else $error("irq high with every enable clear");

  assert property (known_controls)
  else begin
    x_errors++;
    $error("unknown control output at clock %0d: s_axis_tready %b m_axis_tvalid %b pready %b pslverr %b irq %b",
           cycles, s_axis_tready, m_axis_tvalid, pready, pslverr, irq);
  end
  assert property (known_read_data)
  else begin
    x_errors++;
    $error("unknown prdata 0x%08h at clock %0d, address 0x%04h", prdata, cycles, paddr);
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "firmware_example";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    idle_ports();
    adc_mode      = ADC_IDLE;
    consumer_on   = 1'b0;
    irq_allowed   = 1'b0;
    tb_top_pkg::pool_check_on = 1'b1;

    if (test_name inside {"reset_x", "reset_one", "reset_ports", "reset_irq", "flag_meets_clear"}) begin
      ready_percent = 50;
      reset_from_x(test_name == "reset_one" ? 1 : RESET_CLOCKS);
      if (test_name == "reset_ports") reset_ports();
      if (test_name == "flag_meets_clear") flag_meets_clear();
      if (test_name == "reset_irq") reset_irq();
      if (script_errors != 0) $fatal(1, "TEST FAILED %s: %0d errors", test_name, script_errors);
      $display("TEST PASSED %s after %0d clocks", test_name, cycles);
    end else begin
      read_vectors();
      ready_percent = cfg("ready_percent");
      cycle_limit   = 64'(cfg("samples_0")) * 8 + (cfg("phases") > 1 ? 64'(cfg("samples_1")) * 8 : 64'd0)
                    + 64'd2_000_000;

      if (cfg("random_state") != 0) begin
        if (!$test$plusargs("verilator+rand+reset+2"))
          $fatal(1, "%s needs +verilator+rand+reset+2 for a random initial state", test_name);
        tick();
        random_inputs(200);
      end

      tick();
      tb_top_pkg::checks_on = 1'b1;
      reset_design();
      rst_n = 1'b1;
      tick();
      consumer_on = 1'b1;

      run_phase(0);

      if (cfg("phases") > 1) begin
        reset_design();
        tb_top_pkg::phase = 1;
        adc_mode = ADC_IDLE;
        release_with_traffic();
        check_after_reset();
        run_phase(1);
      end

      if (record_errors == 0 && tb_top_pkg::stream_errors[0] == 0 && tb_top_pkg::stream_errors[1] == 0
          && script_errors == 0 && lock_errors == 0)
        $display("TEST PASSED %s after %0d clocks", test_name, cycles);
      else $fatal(1, "TEST FAILED %s: %0d record errors, %0d matched-filter and %0d conditioned-sample errors, %0d script errors, %0d channels off the lock target",
                  test_name, record_errors, tb_top_pkg::stream_errors[0], tb_top_pkg::stream_errors[1],
                  script_errors, lock_errors);
    end
    $finish;
  end

endmodule
