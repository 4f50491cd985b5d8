// =============================================================================
// tb_tx_top.sv : top-level testbench of the transmitter
// =============================================================================

module tb_tx_top;

  import tb_tx_top_pkg::*;

  // ===========================================================================
  // Clock, reset and the design
  // ===========================================================================

  localparam realtime PERIOD = 2.604;

  logic         clk = 1'b0;
  logic         rst_n;

  logic         s_axis_tvalid;
  logic         s_axis_tready;
  logic [127:0] s_axis_tdata;
  logic         m_req_tvalid;
  logic         m_req_tready;
  logic [31:0]  m_req_tdata;
  logic         m_axis_tvalid;
  logic         m_axis_tready;
  logic [31:0]  m_axis_tdata;
  logic [0:0]   m_axis_tuser;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [15:0]  paddr;
  logic [31:0]  pwdata;
  logic [3:0]   pstrb;
  logic [2:0]   pprot;
  logic [31:0]  prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;

  always #(PERIOD / 2) clk = ~clk;

  gdc_tx_top u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .m_req_tvalid (m_req_tvalid),
    .m_req_tready (m_req_tready),
    .m_req_tdata  (m_req_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq)
  );

  // ===========================================================================
  // Watchdog and errors
  // ===========================================================================

  string           test_name;
  int              seed = 0;
  longint unsigned cycles = 0;
  longint unsigned cycle_limit = 64'd20_000_000;
  int              errors = 0;
  int              shown_errors = 40;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > cycle_limit)
      $fatal(1, "TEST FAILED %s: watchdog after %0d clocks", test_name, cycles);
  end

  // Errors are counted and the test goes on, so that one run shows every kind
  function automatic void fail(string message);
    if (errors < shown_errors) $display("ERROR at clock %0d: %s", cycles, message);
    errors++;
  endfunction

  // ===========================================================================
  // Test configuration
  // ===========================================================================

  int          config_value[string];
  int          pulse_table[$];
  int          profile_table[$];
  int          prototype[$];
  entry_t      entries[$];
  int          channel_modulation[int];

  localparam int REQUEST_FIFO = 512;

  // Every event read is noted for the cover points
  int unsigned event_note_word = 0;
  int          event_note_count = 0;

  function automatic void note_event(int unsigned word);
    event_note_word = word;
    event_note_count++;
  endfunction

  function automatic int cfg(string key);
    if (!config_value.exists(key)) $fatal(1, "config.txt lacks %s", key);
    return config_value[key];
  endfunction

  task automatic read_list(string file, ref int values[$], input int size);
    int fd;
    int value;
    values.delete();
    fd = open_vector(file);
    while ($fscanf(fd, "%d", value) == 1) values.push_back(value);
    $fclose(fd);
    if (values.size() != size) $fatal(1, "%s holds %0d values, not %0d", file, values.size(), size);
  endtask

  task automatic read_config();
    int    fd;
    string key;
    int    value;
    fd = open_vector("config.txt");
    while ($fscanf(fd, "%s %d", key, value) == 2) config_value[key] = value;
    $fclose(fd);
    if (cfg("subbands") != SUBBANDS || cfg("channels") != CHANNELS)
      $fatal(1, "vectors are for %0d sub-bands and %0d channels, the build has %0d and %0d",
             cfg("subbands"), cfg("channels"), SUBBANDS, CHANNELS);
    read_list("pulse.txt", pulse_table, PULSE_ENTRIES);
    read_list("profiles.txt", profile_table, PROFILE_ENTRIES);
    read_list("coef.txt", prototype, PFB_TAPS);
  endtask

  // Expected results of one phase
  typedef struct {
    int generation;
    int sequence_number;
    int issue;
  } request_t;

  int unsigned expected_data[$];
  bit          expected_clip[$];
  request_t    expected_requests[int][$];
  int unsigned expected_events[$];
  int          event_issue[$];
  int unsigned expected_status[int][2];
  int unsigned probe_status[int][2];

  // Mid-run commits, held records and end-of-burst blocks
  typedef struct {
    int          sample;
    int unsigned result;
    int unsigned status;
    int unsigned event_word;
    entry_t      writes[$];
  } commit_t;

  commit_t     commits[$];
  int          hold_release[int][int];
  int          duplicate_release[int][int];
  int          duplicates_expected = 0;
  bit          end_of_burst[int][int];
  int          late_frame_of[int][int];

  typedef struct {
    int channel;
    int generation;
    int sequence_number;
  } backlog_t;

  backlog_t    backlog_requests[$];

  typedef struct {
    int              channel;
    int              generation;
    int              sequence_number;
    longint unsigned due;
    int              release_sample;
    int              late_frame;
    bit              stale;
  } pending_t;

  // Records of an old generation that answer no request, each sent once at
  // its sample with symbols of another seed
  pending_t        stale_records[$];

  task automatic read_phase(int phase);
    int          fd;
    int unsigned word;
    int          clip;
    int          channel;
    request_t    request;
    int unsigned word0;
    int unsigned word1;
    int          issue;
    entry_t      item;

    entries.delete();
    fd = open_vector($sformatf("channels_%0d.txt", phase));
    while ($fscanf(fd, "%d %d %d %d %d %d %d %d %d", item.channel, item.enable, item.modulation,
                   item.subband, item.bin_offset, item.fine_freq, item.profile, item.gain,
                   item.rate_step) == 9) entries.push_back(item);
    $fclose(fd);

    expected_data.delete();
    expected_clip.delete();
    fd = open_vector($sformatf("samples_%0d.txt", phase));
    while ($fscanf(fd, "%h %d", word, clip) == 2) begin
      expected_data.push_back(word);
      expected_clip.push_back(clip != 0);
    end
    $fclose(fd);
    if (expected_data.size() != cfg($sformatf("samples_%0d", phase)))
      $fatal(1, "samples_%0d.txt holds %0d samples", phase, expected_data.size());

    expected_requests.delete();
    fd = open_vector($sformatf("requests_%0d.txt", phase));
    while ($fscanf(fd, "%d %d %d %d", channel, request.generation, request.sequence_number,
                   request.issue) == 4) expected_requests[channel].push_back(request);
    $fclose(fd);

    expected_events.delete();
    event_issue.delete();
    fd = open_vector($sformatf("events_%0d.txt", phase));
    while ($fscanf(fd, "%h %d", word, issue) == 2) begin
      expected_events.push_back(word);
      event_issue.push_back(issue);
    end
    $fclose(fd);

    expected_status.delete();
    fd = open_vector($sformatf("status_%0d.txt", phase));
    while ($fscanf(fd, "%d %h %h", channel, word0, word1) == 3) begin
      expected_status[channel][0] = word0;
      expected_status[channel][1] = word1;
    end
    $fclose(fd);

    probe_status.delete();
    fd = open_vector($sformatf("probe_status_%0d.txt", phase));
    while ($fscanf(fd, "%d %h %h", channel, word0, word1) == 3) begin
      probe_status[channel][0] = word0;
      probe_status[channel][1] = word1;
    end
    $fclose(fd);

    commits.delete();
    fd = open_vector($sformatf("commits_%0d.txt", phase));
    begin
      commit_t commit;
      int      count;
      while ($fscanf(fd, "%d %d %h %h %d", commit.sample, commit.result, commit.status, commit.event_word,
                     count) == 5) begin
        commit.writes.delete();
        repeat (count) begin
          void'($fscanf(fd, "%d %d %d %d %d %d %d %d %d", item.channel, item.enable, item.modulation,
                        item.subband, item.bin_offset, item.fine_freq, item.profile, item.gain,
                        item.rate_step));
          commit.writes.push_back(item);
        end
        commits.push_back(commit);
      end
    end
    $fclose(fd);
    if (commits.size() != cfg($sformatf("commits_%0d", phase)))
      $fatal(1, "commits_%0d.txt holds %0d commits", phase, commits.size());

    hold_release.delete();
    fd = open_vector($sformatf("holds_%0d.txt", phase));
    begin
      int sequence_number;
      int release_sample;
      while ($fscanf(fd, "%d %d %d", channel, sequence_number, release_sample) == 3)
        hold_release[channel][sequence_number] = release_sample;
    end
    $fclose(fd);

    duplicate_release.delete();
    duplicates_expected = 0;
    fd = open_vector($sformatf("duplicates_%0d.txt", phase));
    begin
      int sequence_number;
      int release_sample;
      while ($fscanf(fd, "%d %d %d", channel, sequence_number, release_sample) == 3) begin
        duplicate_release[channel][sequence_number] = release_sample;
        duplicates_expected++;
      end
    end
    $fclose(fd);

    late_frame_of.delete();
    fd = open_vector($sformatf("late_%0d.txt", phase));
    begin
      int sequence_number;
      int frame;
      while ($fscanf(fd, "%d %d %d", channel, sequence_number, frame) == 3)
        late_frame_of[channel][sequence_number] = frame;
    end
    $fclose(fd);

    stale_records.delete();
    fd = open_vector($sformatf("stale_%0d.txt", phase));
    begin
      pending_t record;
      record = '{default: 0};
      record.late_frame = -1;
      record.stale      = 1'b1;
      while ($fscanf(fd, "%d %d %d %d", record.channel, record.generation, record.sequence_number,
                     record.release_sample) == 4) stale_records.push_back(record);
    end
    $fclose(fd);
    if (stale_records.size() != cfg($sformatf("stale_%0d", phase)))
      $fatal(1, "stale_%0d.txt holds %0d records", phase, stale_records.size());

    backlog_requests.delete();
    fd = open_vector($sformatf("backlog_%0d.txt", phase));
    begin
      backlog_t waiting;
      while ($fscanf(fd, "%d %d %d", waiting.channel, waiting.generation, waiting.sequence_number) == 3)
        backlog_requests.push_back(waiting);
    end
    $fclose(fd);
    if (backlog_requests.size() != cfg($sformatf("backlog_%0d", phase)))
      $fatal(1, "backlog_%0d.txt holds %0d requests", phase, backlog_requests.size());

    end_of_burst.delete();
    fd = open_vector($sformatf("eob_%0d.txt", phase));
    begin
      int sequence_number;
      while ($fscanf(fd, "%d %d", channel, sequence_number) == 2) end_of_burst[channel][sequence_number] = 1'b1;
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Host model: requests in, records out
  // ===========================================================================

  int              samples_received = 0;
  bit              host_on = 0;
  bit              requests_allowed = 0;
  int              request_stall = 0;
  int              records_held = 0;
  int              request_ready_percent = 100;
  int              record_gap_percent = 0;
  int              host_delay = 0;
  int unsigned     symbol_seed = 0;
  pending_t        pending[$];
  bit              held_offered = 0;
  bit              record_taken = 0;
  int              requests_taken = 0;
  int              records_offered = 0;
  int              records_taken = 0;
  int              records_duplicated = 0;
  int              records_late = 0;
  int              late_released = 0;
  int              request_generation_of[int];
  bit              generation_changed = 0;
  int              backlog_size = 0;
  int              backlog_drains = 0;
  int              backlog_run = 0;
  int              backlog_longest_run = 0;
  longint unsigned backlog_first_clock = 0;
  longint unsigned backlog_last_clock = 0;

  // The requests that wait for a stalled host leave in the order of posting
  function automatic void take_backlog(logic [31:0] word);
    backlog_t wanted = backlog_requests.pop_front();
    if (request_channel(word) != wanted.channel || request_generation(word) != wanted.generation
        || request_sequence(word) != wanted.sequence_number)
      fail($sformatf("backlog request %0d expected channel %0d generation %0d sequence %0d, observed 0x%08h",
                     backlog_size - backlog_requests.size() - 1, wanted.channel, wanted.generation,
                     wanted.sequence_number, word));
    if (backlog_requests.size() == backlog_size - 1) begin
      backlog_first_clock = cycles;
      backlog_run         = 0;
    end
    backlog_run         = cycles == backlog_last_clock + 1 ? backlog_run + 1 : 1;
    backlog_longest_run = backlog_run > backlog_longest_run ? backlog_run : backlog_longest_run;
    backlog_last_clock  = cycles;
    if (backlog_requests.size() == 0 && backlog_size == REQUEST_FIFO) backlog_drains++;
  endfunction

  function automatic void take_request(logic [31:0] word);
    int       channel = request_channel(word);
    request_t wanted;
    pending_t entry;

    requests_taken++;
    if (word[11] !== 1'b0) fail($sformatf("request 0x%08h has reserved bit 11 set", word));
    if (!requests_allowed) begin
      fail($sformatf("request 0x%08h with no run in progress", word));
      return;
    end
    if (!expected_requests.exists(channel) || expected_requests[channel].size() == 0) begin
      fail($sformatf("unexpected request of channel %0d generation %0d sequence %0d", channel,
                     request_generation(word), request_sequence(word)));
      return;
    end
    if (backlog_requests.size() != 0) take_backlog(word);
    wanted = expected_requests[channel].pop_front();
    if (request_generation_of.exists(channel) && request_generation_of[channel] != request_generation(word))
      generation_changed = 1'b1;
    request_generation_of[channel] = request_generation(word);
    if (request_generation(word) != wanted.generation || request_sequence(word) != wanted.sequence_number)
      fail($sformatf("channel %0d request expected generation %0d sequence %0d, observed generation %0d sequence %0d",
                     channel, wanted.generation, wanted.sequence_number, request_generation(word),
                     request_sequence(word)));

    entry.channel         = channel;
    entry.generation      = request_generation(word);
    entry.sequence_number = request_sequence(word);
    entry.due             = cycles + 64'($urandom_range(host_delay));
    entry.release_sample  = 0;
    entry.late_frame      = -1;
    entry.stale           = 1'b0;

    // A second copy of the record follows at its sample
    if (duplicate_release.exists(channel) && duplicate_release[channel].exists(entry.sequence_number)) begin
      pending_t copy = entry;
      copy.release_sample = duplicate_release[channel][entry.sequence_number];
      pending.push_back(copy);
      records_duplicated++;
    end

    // A late record waits for the fetch of the job it is to meet
    if (late_frame_of.exists(channel) && late_frame_of[channel].exists(entry.sequence_number)) begin
      records_late++;
      entry.late_frame     = late_frame_of[channel][entry.sequence_number];
      entry.release_sample = 32'h7FFF_FFFF;
    end

    // A held record goes out at its sample, or never
    if (hold_release.exists(channel) && hold_release[channel].exists(entry.sequence_number)) begin
      records_held++;
      entry.release_sample = hold_release[channel][entry.sequence_number];
      if (entry.release_sample < 0) return;
    end
    pending.push_back(entry);
  endfunction

  function automatic bit record_end(int channel, int sequence_number);
    return end_of_burst.exists(channel) && end_of_burst[channel].exists(sequence_number);
  endfunction

  // A late record goes out as its job is fetched, so it arrives after the job
  // has taken its window and long before the job ends
  always @(posedge clk) begin
    fetched_job_t job;
    while (fetched_jobs.size() != 0) begin
      job = fetched_jobs.pop_front();
      foreach (pending[i]) begin
        if (pending[i].late_frame == job.frame && pending[i].channel == job.channel) begin
          pending[i].late_frame     = -1;
          pending[i].release_sample = 0;
          late_released++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && m_req_tvalid && m_req_tready) take_request(m_req_tdata);
    if (rst_n && s_axis_tvalid && s_axis_tready) begin
      records_taken++;
      record_taken = 1'b1;
    end
  end

  // Inputs are driven on the falling edge, so the design samples them cleanly.
  // A record goes out once its random delay has passed, oldest due first.
  always @(negedge clk) begin
    if (host_on) begin
      m_req_tready <= $urandom_range(99) < request_ready_percent && samples_received >= request_stall;
      if (!s_axis_tvalid || record_taken) begin
        int pick;
        pick = -1;
        record_taken = 1'b0;
        s_axis_tvalid <= 1'b0;
        if ($urandom_range(99) >= record_gap_percent) begin
          foreach (pending[i]) begin
            if (pending[i].due <= cycles && samples_received >= pending[i].release_sample
                && (pick < 0 || pending[i].due < pending[pick].due)) pick = i;
          end
        end
        if (pick >= 0) begin
          s_axis_tvalid <= 1'b1;
          s_axis_tdata  <= record_word(pending[pick].channel, pending[pick].generation,
                                       pending[pick].sequence_number,
                                       block_symbols(pending[pick].stale ? ~symbol_seed : symbol_seed,
                                                     pending[pick].channel,
                                                     pending[pick].sequence_number),
                                       record_end(pending[pick].channel, pending[pick].sequence_number));
          held_offered = pending[pick].release_sample > 0;
          pending.delete(pick);
          records_offered++;
        end
      end
    end
  end

  // Record ready may drop for at most 8 clocks in a row and 16 in any 128
  int               ready_low_run = 0;
  logic [127:0]     ready_low_history = '0;
  int               ready_low_window = 0;
  bit               ready_checks_on = 0;

  always @(posedge clk) begin
    if (!rst_n || !ready_checks_on) begin
      ready_low_run     <= 0;
      ready_low_history <= '0;
      ready_low_window  <= 0;
    end else begin
      ready_low_run     <= s_axis_tready ? 0 : ready_low_run + 1;
      ready_low_history <= {ready_low_history[126:0], !s_axis_tready};
      ready_low_window  <= ready_low_window + int'(!s_axis_tready) - int'(ready_low_history[127]);
      if (!s_axis_tready && ready_low_run >= 8)
        fail($sformatf("s_axis_tready low for %0d clocks in a row at clock %0d", ready_low_run + 1, cycles));
      if (ready_low_window + int'(!s_axis_tready) - int'(ready_low_history[127]) > 16)
        fail($sformatf("s_axis_tready low for more than 16 of 128 clocks at clock %0d", cycles));
    end
  end

  // ===========================================================================
  // DAC model and output check
  // ===========================================================================

  bit          dac_on = 0;
  bit          dac_jitter = 0;
  bit          samples_allowed = 0;
  bit          samples_unchecked = 0;
  int          dac_gap = 0;
  bit          dac_long = 0;
  int          dac_fast_first = -1;
  int          dac_fast_last = -1;
  int          dac_excess = 0;
  int          samples_wanted = 0;
  int          sample_errors = 0;
  int          missed_pulls = 0;
  longint unsigned first_sample_clock = 0;
  longint unsigned last_sample_clock = 0;

  // One pull every 7 or 8 clocks in turn, or a random gap of 5 to 10 clocks
  // that keeps the sum within 16 clocks of the nominal 7.5 per sample. Between
  // the fast samples the pulls come every 6 and 7 clocks, beyond the bound.
  always @(negedge clk) begin
    if (dac_on) begin
      m_axis_tready <= 1'b0;
      if (dac_gap > 1) begin
        dac_gap <= dac_gap - 1;
      end else if (samples_received < samples_wanted) begin
        m_axis_tready <= 1'b1;
        if (!dac_jitter) begin
          if (samples_received >= dac_fast_first && samples_received < dac_fast_last)
            dac_gap <= dac_long ? 7 : 6;
          else
            dac_gap <= dac_long ? 8 : 7;
          dac_long <= !dac_long;
        end else begin
          int gap;
          gap = 5 + $urandom_range(5);
          if (dac_excess + 2 * gap - 15 > 32) gap = 5;
          else if (dac_excess + 2 * gap - 15 < -32) gap = 10;
          dac_gap    <= gap;
          dac_excess <= dac_excess + 2 * gap - 15;
        end
      end
    end
  end

  function automatic void check_sample(logic [31:0] data, logic clip);
    int index = samples_received;
    samples_received++;
    last_sample_clock = cycles;
    if (index == 0) first_sample_clock = cycles;
    if (index % (256 * PFB_FRAME_SAMPLES) == 0)
      $display("PFB frame %0d at clock %0d, %0d errors", index / PFB_FRAME_SAMPLES, cycles, errors);
    if (index >= expected_data.size()) begin
      fail($sformatf("sample %0d beyond the %0d expected", index, expected_data.size()));
      return;
    end
    if (data !== expected_data[index] || clip !== expected_clip[index]) begin
      if (sample_errors == 0)
        $display("FIRST MISMATCH sample %0d, PFB frame %0d (sample %0d of it): expected I %0d Q %0d clip %0d, observed I %0d Q %0d clip %0d",
                 index, index / PFB_FRAME_SAMPLES, index % PFB_FRAME_SAMPLES,
                 $signed(expected_data[index][15:0]), $signed(expected_data[index][31:16]),
                 expected_clip[index], $signed(data[15:0]), $signed(data[31:16]), clip);
      fail($sformatf("sample %0d PFB frame %0d expected 0x%08h clip %0d observed 0x%08h clip %0d", index,
                     index / PFB_FRAME_SAMPLES, expected_data[index], expected_clip[index], data, clip));
      sample_errors++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && m_axis_tvalid && m_axis_tready && samples_unchecked) begin
      samples_received++;
    end else if (rst_n && m_axis_tvalid && m_axis_tready) begin
      if (!samples_allowed) fail($sformatf("sample 0x%08h with no run in progress", m_axis_tdata));
      else check_sample(m_axis_tdata, m_axis_tuser[0]);
    end else if (rst_n && dac_on && m_axis_tready && samples_received > 0) begin
      missed_pulls++;
      fail($sformatf("no sample for the pull after sample %0d at clock %0d", samples_received - 1, cycles));
    end
  end

  task automatic dac_start(int wanted, bit jitter);
    samples_wanted   = wanted;
    samples_received = 0;
    missed_pulls     = 0;
    dac_jitter       = jitter;
    dac_gap          = 8;
    dac_long         = 1'b0;
    dac_excess       = 0;
    samples_allowed  = 1'b1;
    dac_on           = 1'b1;
  endtask

  task automatic dac_stop();
    dac_on = 1'b0;
    @(negedge clk);
    m_axis_tready = 1'b0;
  endtask

  // ===========================================================================
  // APB4 driver
  // ===========================================================================

  localparam int APB_TIMEOUT = 4096;

  // Every sequence step runs just after a falling edge, once the free-running
  // drivers of that edge have updated, so the two never race
  task automatic tick();
    @(negedge clk);
    #(PERIOD / 8);
  endtask

  bit random_prot = 0;
  bit irq_allowed = 0;
  int apb_waits = 0;

  task automatic apb_strobed(input bit write, input int unsigned address, input int unsigned data,
                             input bit [3:0] strobes, output int unsigned rdata, output bit error);
    int waited = 0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 16'(address);
    pwdata  = data;
    pstrb   = write || !random_prot ? strobes : 4'($urandom);
    pprot   = random_prot ? 3'($urandom) : 3'b000;
    tick();
    penable = 1'b1;
    while (!pready) begin
      tick();
      waited++;
      if (waited > APB_TIMEOUT) $fatal(1, "TEST FAILED %s: APB transfer to 0x%04h not completed in %0d clocks",
                                       test_name, address, APB_TIMEOUT);
    end
    rdata     = prdata;
    error     = pslverr;
    apb_waits = waited;
    tick();
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb(input bit write, input int unsigned address, input int unsigned data,
                     output int unsigned rdata, output bit error);
    apb_strobed(write, address, data, 4'hF, rdata, error);
  endtask

  task automatic write_reg(int unsigned address, int unsigned data);
    int unsigned rdata;
    bit          error;
    apb(1'b1, address, data, rdata, error);
    if (error) fail($sformatf("write of 0x%08h to 0x%04h completed with PSLVERR", data, address));
  endtask

  task automatic read_reg(int unsigned address, output int unsigned data);
    bit error;
    apb(1'b0, address, 0, data, error);
    if (error) fail($sformatf("read of 0x%04h completed with PSLVERR", address));
  endtask

  task automatic expect_reg(int unsigned address, int unsigned expected, int unsigned mask = '1);
    int unsigned data;
    read_reg(address, data);
    if ((data & mask) != (expected & mask))
      fail($sformatf("0x%04h read 0x%08h, expected 0x%08h (mask 0x%08h)", address, data, expected, mask));
  endtask

  // Access with an expected PSLVERR and, for reads, expected data
  task automatic expect_access(bit write, int unsigned address, int unsigned data, bit [3:0] strobes,
                               bit wanted_error, int unsigned wanted_data = 0, int unsigned mask = 0);
    int unsigned rdata;
    bit          error;
    apb_strobed(write, address, data, strobes, rdata, error);
    if (error != wanted_error)
      fail($sformatf("%s of 0x%04h (data 0x%08h strobes %b) gave PSLVERR %0d, expected %0d",
                     write ? "write" : "read", address, data, strobes, error, wanted_error));
    if (!write && (rdata & mask) != (wanted_data & mask))
      fail($sformatf("read of 0x%04h returned 0x%08h, expected 0x%08h (mask 0x%08h)", address, rdata,
                     wanted_data, mask));
  endtask

  function automatic int unsigned sext18(int value);
    return 32'(int'(value << 14) >>> 14);
  endfunction

  function automatic int unsigned sext16(int value);
    return 32'(int'(value << 16) >>> 16);
  endfunction

  // ===========================================================================
  // Firmware
  // ===========================================================================

  task automatic load_tables();
    expect_reg(ID, ID_VALUE);

    write_reg(PROFILE_INDEX, 0);
    foreach (profile_table[i]) write_reg(PROFILE_DATA, profile_table[i] & 32'hFFFF);
    write_reg(PROFILE_INDEX, 3 * 128 + 64);
    expect_reg(PROFILE_DATA, sext16(profile_table[3 * 128 + 64]));

    write_reg(PULSE_INDEX, 0);
    foreach (pulse_table[i]) write_reg(PULSE_DATA, pulse_table[i] & 32'h3_FFFF);
    write_reg(PULSE_INDEX, 255);
    expect_reg(PULSE_DATA, sext18(pulse_table[255]));
    expect_reg(PULSE_DATA, sext18(pulse_table[256]));

    write_reg(PFB_COEF_INDEX, 0);
    foreach (prototype[i]) write_reg(PFB_COEF_DATA, prototype[i] & 32'h3_FFFF);
    write_reg(PFB_COEF_INDEX, 1537);
    expect_reg(PFB_COEF_DATA, sext18(prototype[1537]));

    write_reg(OUT_SCALE, cfg("out_scale"));
    expect_reg(OUT_SCALE, cfg("out_scale"));
  endtask

  task automatic write_channels();
    channel_modulation.delete();
    foreach (entries[i]) if (entries[i].enable) channel_modulation[entries[i].channel] = entries[i].modulation;
    foreach (entries[i]) begin
      write_reg(CHAN_INDEX, entries[i].channel);
      write_reg(CHAN_DATA0, chan_word(entries[i], 0));
      write_reg(CHAN_DATA1, chan_word(entries[i], 1));
      write_reg(CHAN_DATA2, chan_word(entries[i], 2));
    end
    foreach (entries[i]) begin
      write_reg(CHAN_INDEX, entries[i].channel);
      expect_reg(CHAN_DATA0, chan_word(entries[i], 0));
      expect_reg(CHAN_DATA1, chan_word(entries[i], 1));
      expect_reg(CHAN_DATA2, chan_word(entries[i], 2));
    end
  endtask

  // Start a commit and wait for its interrupt, applied or rejected
  task automatic commit_wait(output int unsigned result);
    int              waited = 0;
    int              reads = 0;
    int unsigned     status;
    longint unsigned start;
    irq_allowed = 1'b1;
    write_reg(IRQ_ENABLE, 1 << IRQ_COMMIT_APPLIED | 1 << IRQ_COMMIT_REJECTED);
    start = cycles;
    write_reg(COMMIT, COMMIT_START);
    while (!irq) begin
      tick();
      waited++;
      if (waited > 3 * FRAME_CLOCKS) $fatal(1, "TEST FAILED %s: no commit interrupt within three frames", test_name);
    end
    read_reg(COMMIT, result);

    // A result still pending is reported with the state around it
    if ((result & COMMIT_PENDING) != 0) begin
      int unsigned events;
      int unsigned later;
      read_reg(IRQ_STATUS, status);
      read_reg(EVENT_STATUS, events);
      do begin
        read_reg(COMMIT, later);
        reads++;
      end while ((later & COMMIT_PENDING) != 0 && reads < 100_000);
      fail($sformatf("commit started at clock %0d: interrupt %0d clocks after the write with COMMIT 0x%08h, IRQ_STATUS 0x%08h, EVENT_STATUS 0x%08h; COMMIT 0x%08h after %0d more reads (clock %0d)",
                     start, waited, result, status, events, later, reads, cycles));
      result = later;
    end
    write_reg(IRQ_STATUS, 1 << IRQ_COMMIT_APPLIED | 1 << IRQ_COMMIT_REJECTED);
    tick();
    if (irq) fail("irq still high after the commit status bits were cleared");
    write_reg(IRQ_ENABLE, 0);
    irq_allowed = 1'b0;
  endtask

  // A commit with RUN at 0 is applied at once and reports frame 0
  task automatic commit_at_once();
    int unsigned result;
    commit_wait(result);
    if (result != COMMIT_APPLIED) fail($sformatf("COMMIT read 0x%08h after the commit interrupt", result));
    expect_reg(COMMIT_STATUS, 0);
    expect_reg(EVENT_DATA, event_word(EVENT_COMMIT_APPLIED, APPLIED_AT_ONCE));
    expect_reg(EVENT_STATUS, 0);
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  localparam int QUIET_CLOCKS = 60_000;
  localparam int RESET_CLOCKS = 16;

  // Clocks of every reset, one in the tests that check the shortest
  int reset_clocks = RESET_CLOCKS;

  task automatic start_phase(int phase);
    read_phase(phase);
    symbol_seed           = cfg($sformatf("seed_%0d", phase));
    request_ready_percent = cfg("request_ready");
    record_gap_percent    = cfg("record_gap");
    host_delay            = cfg("host_delay");
    cycle_limit           = cycles + 64'd200_000
                          + 64'(expected_data.size()) * 8 + 64'(QUIET_CLOCKS) + 64'(FRAME_CLOCKS) / 2;

    load_tables();
    write_channels();
    commit_at_once();

    requests_taken   = 0;
    records_offered  = 0;
    records_taken    = 0;
    records_held     = 0;
    request_stall    = cfg($sformatf("stall_%0d", phase));
    records_duplicated = 0;
    records_late     = 0;
    late_released    = 0;
    fetched_jobs.delete();
    backlog_size     = backlog_requests.size();
    backlog_longest_run = 0;
    request_generation_of.delete();
    foreach (stale_records[i]) pending.push_back(stale_records[i]);
    dac_fast_first   = cfg($sformatf("fast_first_%0d", phase));
    dac_fast_last    = cfg($sformatf("fast_last_%0d", phase));
    requests_allowed = 1'b1;
    host_on          = 1'b1;
    ready_checks_on  = 1'b1;
    write_reg(CTRL, CTRL_RUN);
    dac_start(expected_data.size(), cfg("consumer") != 0);
  endtask

  task automatic check_status(ref int unsigned wanted[int][2]);
    foreach (wanted[channel]) begin
      int unsigned word0;
      int unsigned word1;
      write_reg(STATUS_INDEX, channel);
      read_reg(STATUS_DATA0, word0);
      read_reg(STATUS_DATA1, word1);
      if (word0 != wanted[channel][0] || word1 != wanted[channel][1])
        fail($sformatf("channel %0d STATUS 0x%08h 0x%08h, expected 0x%08h 0x%08h", channel, word0, word1,
                       wanted[channel][0], wanted[channel][1]));
    end
  endtask

  // IRQ_STATUS from the events posted since it was last cleared, then the
  // events themselves in any order, or a full queue with the lost flag
  task automatic check_events(int unsigned wanted[$], int clips_low, int clips_high);
    int unsigned data;
    int unsigned count;
    int unsigned wanted_irq = 0;
    int unsigned left[$];

    if (wanted.size() != 0) wanted_irq |= 1 << IRQ_EVENT_PENDING;
    if (wanted.size() > EVENT_DEPTH) wanted_irq |= 1 << IRQ_EVENT_LOST;
    foreach (wanted[i]) begin
      case (wanted[i] >> 28)
        EVENT_BURST_START, EVENT_BURST_END: wanted_irq |= 1 << IRQ_BURST;
        EVENT_UNDERRUN:                     wanted_irq |= 1 << IRQ_UNDERRUN;
        EVENT_OVERRUN:                      wanted_irq |= 1 << IRQ_SUBBAND_OVERRUN;
        EVENT_RECORD_DROP:                  wanted_irq |= 1 << IRQ_RECORD_DROP;
        default: ;
      endcase
    end
    if (clips_low > 0) wanted_irq |= 1 << IRQ_CLIP;
    read_reg(IRQ_STATUS, data);
    if (clips_low == 0 && clips_high > 0) data &= ~(32'(1) << IRQ_CLIP);
    if (data != wanted_irq) fail($sformatf("IRQ_STATUS 0x%08h, expected 0x%08h", data, wanted_irq));

    read_reg(EVENT_STATUS, count);
    if (wanted.size() > EVENT_DEPTH) begin
      if (count != (EVENT_LOST | EVENT_DEPTH))
        fail($sformatf("EVENT_STATUS 0x%08h with %0d events posted", count, wanted.size()));
    end else if (count != wanted.size()) begin
      fail($sformatf("EVENT_STATUS 0x%08h, expected %0d events", count, wanted.size()));
    end
    left = wanted;
    repeat (count & EVENT_COUNT_MASK) begin
      int where[$];
      read_reg(EVENT_DATA, data);
      note_event(data);
      where = left.find_first_index(value) with (value == data);
      if (where.size() == 0) fail($sformatf("event 0x%08h not expected", data));
      else left.delete(where[0]);
    end
    if (wanted.size() <= EVENT_DEPTH && left.size() != 0)
      fail($sformatf("%0d events missing, the first 0x%08h", left.size(), left[0]));
    expect_reg(EVENT_DATA, 0);
  endtask

  bit events_lost_seen = 0;

  // STATUS, interrupt status and events in mid-run, where no job is near
  task automatic probe_phase(int phase);
    int          probe = cfg($sformatf("probe_%0d", phase));
    int unsigned wanted[$];
    if (probe < 0) return;
    wait (samples_received >= probe * PFB_FRAME_SAMPLES);
    tick();
    check_status(probe_status);
    foreach (expected_events[i]) if (event_issue[i] < probe) wanted.push_back(expected_events[i]);
    check_events(wanted, 0, cfg($sformatf("clips_high_%0d", phase)));
    if (wanted.size() > EVENT_DEPTH) begin
      events_lost_seen = 1'b1;
      write_reg(EVENT_STATUS, EVENT_LOST);
      events_lost_seen = 1'b0;
    end
    write_reg(IRQ_STATUS, IRQ_ALL);
    $display("mid-run probe at PFB frame %0d: %0d channels, %0d events", probe, probe_status.size(),
             wanted.size());
  endtask

  // Entries go in a few PFB frames ahead of the COMMIT write, and about 12
  // clocks earlier for each, so that the write lands at its sample and the
  // model knows the issue frame it applies from
  task automatic run_commits();
    foreach (commits[i]) begin
      int unsigned     result;
      longint unsigned start;
      wait (samples_received >= commits[i].sample - 3 * PFB_FRAME_SAMPLES - 2 * commits[i].writes.size());
      tick();
      foreach (commits[i].writes[k]) begin
        write_reg(CHAN_INDEX, commits[i].writes[k].channel);
        for (int word = 0; word < 3; word++) write_reg(CHAN_DATA0 + 4 * word, chan_word(commits[i].writes[k], word));
      end
      wait (samples_received >= commits[i].sample);
      tick();
      start = cycles;
      commit_wait(result);
      if (result == COMMIT_APPLIED) begin
        foreach (commits[i].writes[k]) begin
          if (commits[i].writes[k].enable)
            channel_modulation[commits[i].writes[k].channel] = commits[i].writes[k].modulation;
          else
            channel_modulation.delete(commits[i].writes[k].channel);
        end
      end
      $display("commit %0d written at sample %0d, %0s at sample %0d after %0d clocks", i, commits[i].sample,
               result == COMMIT_APPLIED ? "applied" : "rejected", samples_received, cycles - start);
      if (result == COMMIT_REJECTED) begin
        rejected_running = 1'b1;
        tick();
        rejected_running = 1'b0;
      end
      if (result != commits[i].result)
        fail($sformatf("commit %0d: COMMIT 0x%08h, expected 0x%08h", i, result, commits[i].result));
      expect_reg(COMMIT_STATUS, commits[i].status);
    end
  endtask

  bit rejected_running = 0;

  // A consumer that pulls on every clock runs the FIFO dry under traffic
  task automatic greedy_consumer(int clips_expected);
    int unsigned data;
    samples_unchecked = 1'b1;
    repeat (3 * PFB_FRAME_CLOCKS) begin
      @(negedge clk);
      m_axis_tready = 1'b1;
    end
    @(negedge clk);
    m_axis_tready = 1'b0;
    samples_unchecked = 1'b0;
    read_reg(UNDERFLOW_COUNT, data);
    $display("greedy consumer: %0d underflow clocks", data);
    if (data == 0) fail("no underflow counted for a consumer ready on every clock");
    expect_reg(IRQ_STATUS, 1 << IRQ_UNDERFLOW | 1 << IRQ_EVENT_PENDING, 1 << IRQ_UNDERFLOW | 1 << IRQ_EVENT_PENDING);

    // The clip flag was cleared at the end check, so a clipping plan posts
    // its clip event again beside the one underflow event
    begin
      int unsigned count;
      int          underflows = 0;
      read_reg(EVENT_STATUS, count);
      repeat (count & EVENT_COUNT_MASK) begin
        read_reg(EVENT_DATA, data);
        note_event(data);
        if (data == event_word(EVENT_UNDERFLOW, 0)) underflows++;
        else if (data != event_word(EVENT_CLIP, 0) || clips_expected == 0)
          fail($sformatf("event 0x%08h during the greedy pulls", data));
      end
      if (underflows != 1) fail($sformatf("%0d underflow events, expected 1", underflows));
    end
    write_reg(UNDERFLOW_COUNT, 0);
    write_reg(IRQ_STATUS, 1 << IRQ_UNDERFLOW);
    expect_reg(IRQ_STATUS, 0, 1 << IRQ_UNDERFLOW);
  endtask

  task automatic end_phase(int phase);
    int unsigned data;

    probe_phase(phase);
    run_commits();
    wait (samples_received >= samples_wanted);
    dac_stop();
    repeat (QUIET_CLOCKS) tick();

    // Samples and time
    if (samples_received != expected_data.size())
      fail($sformatf("%0d samples of %0d", samples_received, expected_data.size()));
    $display("samples %0d in %0d clocks, %0.3f clocks per sample, %0d missed pulls", samples_received,
             last_sample_clock - first_sample_clock,
             real'(last_sample_clock - first_sample_clock) / real'(samples_received - 1), missed_pulls);
    if (2 * (last_sample_clock - first_sample_clock) > 64'(15 * (samples_received - 1) + 6 * 16))
      fail($sformatf("%0d samples took %0d clocks, more than 7.5 each", samples_received,
                     last_sample_clock - first_sample_clock));

    // Requests and records
    foreach (expected_requests[channel]) begin
      if (expected_requests[channel].size() != 0)
        fail($sformatf("channel %0d lacks %0d requests from sequence %0d", channel,
                       expected_requests[channel].size(), expected_requests[channel][0].sequence_number));
    end
    if (pending.size() != 0 || s_axis_tvalid)
      fail($sformatf("%0d records not taken at the end", pending.size() + int'(s_axis_tvalid)));
    if (backlog_requests.size() != 0)
      fail($sformatf("%0d of the %0d requests that waited for the host not taken", backlog_requests.size(),
                     backlog_size));
    if (backlog_size != 0)
      $display("backlog of %0d requests taken in %0d clocks from clock %0d, longest run %0d", backlog_size,
               backlog_last_clock - backlog_first_clock + 1, backlog_first_clock, backlog_longest_run);
    $display("requests %0d, records offered %0d, taken %0d, held %0d, stale %0d", requests_taken,
             records_offered, records_taken, records_held, stale_records.size());
    if (records_held != cfg($sformatf("holds_%0d", phase)))
      fail($sformatf("%0d records held, expected %0d", records_held, cfg($sformatf("holds_%0d", phase))));
    if (records_duplicated != duplicates_expected)
      fail($sformatf("%0d records sent twice, expected %0d", records_duplicated, duplicates_expected));
    if (records_late != cfg($sformatf("lates_%0d", phase)) || late_released != records_late)
      fail($sformatf("%0d late records, %0d sent in their job's flight, expected %0d", records_late,
                     late_released, cfg($sformatf("lates_%0d", phase))));

    // Counters
    expect_reg(RECORD_DROP_COUNT, cfg($sformatf("drops_%0d", phase)));
    expect_reg(UNDERRUN_COUNT, cfg($sformatf("underruns_%0d", phase)));
    expect_reg(SUBBAND_OVERRUN_COUNT, cfg($sformatf("overruns_%0d", phase)));
    expect_reg(UNDERFLOW_COUNT, 0);
    read_reg(CLIP_COUNT, data);
    if (data < cfg($sformatf("clips_low_%0d", phase)) || data > cfg($sformatf("clips_high_%0d", phase)))
      fail($sformatf("CLIP_COUNT %0d outside %0d to %0d", data, cfg($sformatf("clips_low_%0d", phase)),
                     cfg($sformatf("clips_high_%0d", phase))));

    // Status, then the events since the probe
    check_status(expected_status);
    begin
      int          probe = cfg($sformatf("probe_%0d", phase));
      int unsigned wanted[$];
      foreach (expected_events[i]) if (event_issue[i] >= probe) wanted.push_back(expected_events[i]);
      check_events(wanted, probe < 0 ? cfg($sformatf("clips_low_%0d", phase)) : 0,
                   cfg($sformatf("clips_high_%0d", phase)));
    end

    // Interrupt line follows status and enable
    irq_allowed = 1'b1;
    read_reg(IRQ_STATUS, data);
    write_reg(IRQ_ENABLE, IRQ_ALL);
    tick();
    if (irq != (data != 0)) fail($sformatf("irq %0d with IRQ_STATUS 0x%08h and every enable set", irq, data));
    write_reg(IRQ_STATUS, IRQ_ALL);
    write_reg(EVENT_STATUS, EVENT_LOST);
    expect_reg(IRQ_STATUS, 0);
    tick();
    if (irq) fail("irq high with IRQ_STATUS clear");
    write_reg(IRQ_ENABLE, 0);
    irq_allowed = 1'b0;

    if (cfg($sformatf("underflow_%0d", phase)) != 0) greedy_consumer(cfg($sformatf("clips_high_%0d", phase)));
  endtask

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================

  localparam int BUILD_CLOCKS = 8644;

  bit reset_in_flow = 0;
  bit reset_commit_pending = 0;
  bit reset_request_full = 0;

  task automatic reset_in_traffic(int phase);
    int unsigned data;
    bit          error;
    int          channel;
    int          waited;

    // A commit under traffic, still building when the reset comes
    foreach (commits[i]) begin
      wait (samples_received >= commits[i].sample - 3 * PFB_FRAME_SAMPLES - 2 * commits[i].writes.size());
      tick();
      foreach (commits[i].writes[k]) begin
        write_reg(CHAN_INDEX, commits[i].writes[k].channel);
        for (int word = 0; word < 3; word++) write_reg(CHAN_DATA0 + 4 * word, chan_word(commits[i].writes[k], word));
      end
      wait (samples_received >= commits[i].sample);
      tick();
      write_reg(COMMIT, COMMIT_START);
    end

    wait (samples_received >= cfg($sformatf("reset_sample_%0d", phase)));
    tick();
    if (commits.size() != 0) begin
      read_reg(COMMIT, data);
      if ((data & COMMIT_PENDING) == 0) fail($sformatf("COMMIT 0x%08h just before the reset, expected pending", data));
    end
    reset_commit_pending = commits.size() != 0 && (data & COMMIT_PENDING) != 0;
    reset_request_full   = cfg($sformatf("requests_waiting_%0d", phase)) == REQUEST_FIFO
                           && m_req_tvalid && !m_req_tready;
    reset_in_flow        = samples_received > 0 && records_taken > 0;
    rst_n            = 1'b0;
    host_on          = 1'b0;
    dac_on           = 1'b0;
    samples_allowed  = 1'b0;
    requests_allowed = 1'b0;
    ready_checks_on  = 1'b0;
    s_axis_tvalid    = 1'b0;
    m_req_tready     = 1'b0;
    m_axis_tready    = 1'b0;
    pending.delete();
    channel_modulation.delete();
    repeat (reset_clocks) tick();

    // A record, a ready request port, a ready consumer and an APB read in the
    // first clock after reset
    channel       = entries[0].channel;
    rst_n         = 1'b1;
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = record_word(channel, 1, 3, block_symbols(symbol_seed, channel, 3), 1'b0);
    m_req_tready  = 1'b1;
    m_axis_tready = 1'b1;
    record_taken  = 1'b0;
    fork
      apb(1'b0, CTRL, 0, data, error);
      begin
        waited = 0;
        while (!record_taken && waited < 8) begin
          tick();
          waited++;
        end
        s_axis_tvalid = 1'b0;
        if (!record_taken) fail("record offered in the first clock after reset not taken in 8 clocks");
      end
    join
    if (error || data != 0) fail($sformatf("CTRL read 0x%08h PSLVERR %0d in the first clock after reset", data, error));

    // The record meets no active plan, so it is dropped as disabled. The drop
    // is counted some clocks after the transfer, so the checks wait for it.
    repeat (32) tick();
    expect_reg(RECORD_DROP_COUNT, 1);
    expect_reg(IRQ_STATUS, 1 << IRQ_RECORD_DROP | 1 << IRQ_EVENT_PENDING);
    expect_reg(EVENT_STATUS, 1);
    read_reg(EVENT_DATA, data);
    note_event(data);
    if (data != event_word(EVENT_RECORD_DROP, channel))
      fail($sformatf("event 0x%08h after the first record of the reset, expected 0x%08h", data,
                     event_word(EVENT_RECORD_DROP, channel)));
    write_reg(IRQ_STATUS, IRQ_ALL);
    write_reg(RECORD_DROP_COUNT, 0);
    expect_reg(RECORD_DROP_COUNT, 0);
    expect_reg(IRQ_STATUS, 0);

    // Reset values and an empty table
    expect_reg(CTRL, 0);
    expect_reg(COMMIT, 0);
    expect_reg(COMMIT_STATUS, 0);
    expect_reg(OUT_SCALE, OUT_SCALE_UNITY);
    expect_reg(UNDERRUN_COUNT, 0);
    expect_reg(CLIP_COUNT, 0);
    expect_reg(UNDERFLOW_COUNT, 0);
    foreach (entries[i]) begin
      write_reg(CHAN_INDEX, entries[i].channel);
      expect_reg(CHAN_DATA0, 0);
      expect_reg(CHAN_DATA1, 0);
      expect_reg(CHAN_DATA2, 0);
      write_reg(STATUS_INDEX, entries[i].channel);
      expect_reg(STATUS_DATA0, 0);
      expect_reg(STATUS_DATA1, 0);
    end

    // The cancelled commit never completes, and the emptied FIFOs stay empty
    // with both output ports ready
    repeat (2 * BUILD_CLOCKS) tick();
    expect_reg(COMMIT, 0);
    expect_reg(EVENT_STATUS, 0);
    expect_reg(IRQ_STATUS, 0);
    m_axis_tready = 1'b0;
    m_req_tready  = 1'b0;
    if (m_axis_tvalid || m_req_tvalid) fail("sample or request offered after reset with RUN clear");
    reset_in_flow        = 1'b0;
    reset_commit_pending = 1'b0;
    reset_request_full   = 1'b0;
  endtask

  // ===========================================================================
  // Reset from an unknown state
  // ===========================================================================

  localparam int X_RUN_CLOCKS = 3000;

  // The data inputs may be unknown through reset. A record, ready output ports
  // and an APB read follow at once, then the reset values and a quiet run with
  // both output ports ready.
  task automatic check_after_reset();
    int unsigned data;
    bit          error;
    int          waited;
    int          channel = 3;

    cycle_limit   = cycles + 64'(X_RUN_CLOCKS) + 64'd20_000;
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = record_word(channel, 0, 0, block_symbols(1, channel, 0), 1'b0);
    m_req_tready  = 1'b1;
    m_axis_tready = 1'b1;
    record_taken  = 1'b0;
    fork
      apb(1'b0, ID, 0, data, error);
      begin
        waited = 0;
        while (!record_taken && waited < 8) begin
          tick();
          waited++;
        end
        s_axis_tvalid = 1'b0;
        if (!record_taken) fail("record offered after reset not taken in 8 clocks");
      end
    join
    if (error || data != ID_VALUE) fail($sformatf("ID read 0x%08h PSLVERR %0d after reset", data, error));

    // The record meets no plan and is dropped as disabled
    repeat (32) tick();
    expect_reg(RECORD_DROP_COUNT, 1);
    expect_reg(IRQ_STATUS, 1 << IRQ_RECORD_DROP | 1 << IRQ_EVENT_PENDING);
    expect_reg(EVENT_STATUS, 1);
    expect_reg(EVENT_DATA, event_word(EVENT_RECORD_DROP, channel));
    write_reg(IRQ_STATUS, IRQ_ALL);

    expect_reg(CTRL, 0);
    expect_reg(COMMIT, 0);
    expect_reg(COMMIT_STATUS, 0);
    expect_reg(IRQ_ENABLE, 0);
    expect_reg(OUT_SCALE, OUT_SCALE_UNITY);
    expect_reg(UNDERRUN_COUNT, 0);
    expect_reg(SUBBAND_OVERRUN_COUNT, 0);
    expect_reg(CLIP_COUNT, 0);
    expect_reg(UNDERFLOW_COUNT, 0);
    expect_reg(EVENT_STATUS, 0);
    expect_reg(IRQ_STATUS, 0);
    write_reg(CHAN_INDEX, channel);
    expect_reg(CHAN_DATA0, 0);
    write_reg(STATUS_INDEX, channel);
    expect_reg(STATUS_DATA0, 0);
    expect_reg(STATUS_DATA1, 0);

    // No sample or request with RUN clear
    repeat (X_RUN_CLOCKS) tick();
    if (m_axis_tvalid !== 1'b0 || m_req_tvalid !== 1'b0) fail("sample or request offered with RUN clear");
    m_req_tready  = 1'b0;
    m_axis_tready = 1'b0;
    expect_reg(ID, ID_VALUE);
  endtask

  // ===========================================================================
  // One-clock reset with the interrupt raised
  // ===========================================================================

  // An empty commit with RUN clear is applied at once and raises irq through
  // COMMIT_APPLIED. A reset of one clock follows, and the accesses and checks
  // of the reset from X start in the first clock after it.
  task automatic reset_applied_test();
    int unsigned result;
    int          waited = 0;

    cycle_limit = cycles + 64'(3 * FRAME_CLOCKS) + 64'd20_000;
    irq_allowed = 1'b1;
    write_reg(IRQ_ENABLE, 32'h1FF);
    write_reg(COMMIT, COMMIT_START);
    while (!irq) begin
      tick();
      waited++;
      if (waited > 3 * FRAME_CLOCKS) $fatal(1, "TEST FAILED %s: no commit interrupt within three frames", test_name);
    end
    read_reg(COMMIT, result);
    if (result != COMMIT_APPLIED) fail($sformatf("COMMIT read 0x%08h after the empty commit", result));
    expect_reg(IRQ_STATUS, 1 << IRQ_COMMIT_APPLIED, 1 << IRQ_COMMIT_APPLIED);
    if (irq !== 1'b1) fail("irq not high before the reset with COMMIT_APPLIED set and enabled");

    rst_n = 1'b0;
    tick();
    irq_allowed = 1'b0;
    if (irq !== 1'b0) fail("irq still high after one clock of reset");
    rst_n = 1'b1;
    check_after_reset();
  endtask

  // ===========================================================================
  // Register test
  // ===========================================================================

  typedef struct {
    int unsigned address;
    int unsigned reset_value;
    int unsigned keep_mask;
    bit          read_only;
  } register_t;

  // Offset, reset value, bits that a write keeps, read-only
  task automatic register_table(ref register_t registers[$]);
    register_t item;
    registers.delete();
    item = '{ID,                    ID_VALUE,        32'h0,         1'b1}; registers.push_back(item);
    item = '{CTRL,                  0,               32'h1,         1'b0}; registers.push_back(item);
    item = '{COMMIT,                0,               32'h0,         1'b0}; registers.push_back(item);
    item = '{COMMIT_STATUS,         0,               32'h0,         1'b1}; registers.push_back(item);
    item = '{IRQ_STATUS,            0,               32'h0,         1'b0}; registers.push_back(item);
    item = '{IRQ_ENABLE,            0,               IRQ_ALL,       1'b0}; registers.push_back(item);
    item = '{RECORD_DROP_COUNT,     0,               32'h0,         1'b0}; registers.push_back(item);
    item = '{UNDERRUN_COUNT,        0,               32'h0,         1'b0}; registers.push_back(item);
    item = '{SUBBAND_OVERRUN_COUNT, 0,               32'h0,         1'b0}; registers.push_back(item);
    item = '{CLIP_COUNT,            0,               32'h0,         1'b0}; registers.push_back(item);
    item = '{UNDERFLOW_COUNT,       0,               32'h0,         1'b0}; registers.push_back(item);
    item = '{OUT_SCALE,             OUT_SCALE_UNITY, 32'hFFFF,      1'b0}; registers.push_back(item);
    item = '{EVENT_DATA,            0,               32'h0,         1'b1}; registers.push_back(item);
    item = '{EVENT_STATUS,          0,               32'h0,         1'b0}; registers.push_back(item);
    item = '{CHAN_INDEX,            0,               32'h7FF,       1'b0}; registers.push_back(item);
    item = '{STATUS_INDEX,          0,               32'h7FF,       1'b0}; registers.push_back(item);
    item = '{STATUS_DATA0,          0,               32'h0,         1'b1}; registers.push_back(item);
    item = '{STATUS_DATA1,          0,               32'h0,         1'b1}; registers.push_back(item);
    item = '{PROFILE_INDEX,         0,               32'h3FF,       1'b0}; registers.push_back(item);
    item = '{PFB_COEF_INDEX,        0,               32'hFFF,       1'b0}; registers.push_back(item);
    item = '{PULSE_INDEX,           0,               32'h1FF,       1'b0}; registers.push_back(item);
  endtask

  // An index register refuses a value at or above its range and keeps its value
  task automatic check_index(int unsigned index, int unsigned limit);
    write_reg(index, limit - 1);
    expect_reg(index, limit - 1);
    expect_access(1'b1, index, limit, 4'hF, 1'b1);
    expect_reg(index, limit - 1);
    expect_access(1'b1, index, 32'hFFFF_FFFF, 4'hF, 1'b1);
    expect_reg(index, limit - 1);
    write_reg(index, 0);
  endtask

  // A data register behind an index: sign extension, auto-increment and wrap
  task automatic check_table(int unsigned index, int unsigned data, int unsigned entries_count,
                             int unsigned data_bits);
    int unsigned top = 32'(1) << (data_bits - 1);
    int unsigned field = (32'(1) << data_bits) - 1;
    int unsigned value_a = top | 32'h5;
    int unsigned value_b = (top - 1) & 32'h5A5A5;
    int unsigned value_c = 32'h1;

    write_reg(index, entries_count - 2);
    write_reg(data, 32'hFFFF_FFFF ^ field | value_a);
    expect_reg(index, entries_count - 1);
    write_reg(data, value_b);
    expect_reg(index, 0);
    write_reg(data, value_c);
    expect_reg(index, 1);

    // Reads advance and wrap like writes
    write_reg(index, entries_count - 2);
    expect_reg(data, value_a | ~field);
    expect_reg(index, entries_count - 1);
    expect_reg(data, value_b);
    expect_reg(index, 0);
    expect_reg(data, value_c);
    expect_reg(index, 1);

    // A write with a strobe low changes neither the entry nor the index
    write_reg(index, 0);
    expect_access(1'b1, data, 32'h0000_0007, 4'b0111, 1'b1);
    expect_reg(index, 0);
    expect_reg(data, value_c);
    expect_reg(index, 1);
    check_index(index, entries_count);
  endtask

  // Before the first commit no access may start one or raise a status bit
  task automatic expect_idle(string section);
    int unsigned commit_word;
    int unsigned status;
    read_reg(COMMIT, commit_word);
    read_reg(IRQ_STATUS, status);
    if (commit_word != 0 || status != 0)
      fail($sformatf("after %s: COMMIT 0x%08h IRQ_STATUS 0x%08h, expected both 0", section, commit_word, status));
  endtask

  task automatic registers_test();
    register_t   registers[$];
    int unsigned data;
    int unsigned result;
    bit          error;
    entry_t      item;
    int          low_channel;
    int          high_channel;
    int unsigned unmapped[$] = '{16'h0018, 16'h001C, 16'h0034, 16'h0038, 16'h003C, 16'h0044, 16'h0058,
                                 16'h005C, 16'h007C, 16'h0098, 16'h00FC, 16'h0100, 16'hFFFC};

    cycle_limit = 64'd3_000_000;
    random_prot = 1'b1;

    // Reset values, and reads ignore strobes and pprot
    register_table(registers);
    foreach (registers[i]) expect_reg(registers[i].address, registers[i].reset_value);
    expect_reg(ID, ID_VALUE);

    // Read-only registers refuse writes and keep their value
    foreach (registers[i]) begin
      if (registers[i].read_only) begin
        expect_access(1'b1, registers[i].address, 32'hFFFF_FFFF, 4'hF, 1'b1);
        expect_reg(registers[i].address, registers[i].reset_value);
      end
    end

    expect_idle("reset values and read-only writes");

    // Read-write registers keep exactly their defined bits
    foreach (registers[i]) begin
      if (registers[i].keep_mask != 0 && !(registers[i].address inside {CTRL, CHAN_INDEX, STATUS_INDEX, PROFILE_INDEX,
                                                                 PFB_COEF_INDEX, PULSE_INDEX})) begin
        write_reg(registers[i].address, 32'hA5A5_A5A5);
        expect_reg(registers[i].address, 32'hA5A5_A5A5 & registers[i].keep_mask);
        write_reg(registers[i].address, registers[i].reset_value);
        expect_reg(registers[i].address, registers[i].reset_value);
      end
    end
    write_reg(OUT_SCALE, 32'hFFFF_ABCD);
    expect_reg(OUT_SCALE, 32'h0000_ABCD);
    write_reg(OUT_SCALE, OUT_SCALE_UNITY);

    expect_idle("read-write registers");

    // Counters clear on a write of any value
    foreach (registers[i]) begin
      if (registers[i].address inside {RECORD_DROP_COUNT, UNDERRUN_COUNT, SUBBAND_OVERRUN_COUNT, CLIP_COUNT,
                                   UNDERFLOW_COUNT}) begin
        write_reg(registers[i].address, 32'h1234_5678);
        expect_reg(registers[i].address, 0);
      end
    end

    expect_idle("counter clears");

    // Unmapped and unaligned addresses
    foreach (unmapped[i]) begin
      expect_access(1'b0, unmapped[i], 0, 4'hF, 1'b1, 0, '1);
      expect_access(1'b1, unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    for (int offset = 1; offset < 4; offset++) begin
      expect_access(1'b0, OUT_SCALE + offset, 0, 4'hF, 1'b1, 0, '1);
      expect_access(1'b1, OUT_SCALE + offset, 32'h0000_0100, 4'hF, 1'b1);
    end
    expect_reg(OUT_SCALE, OUT_SCALE_UNITY);

    expect_idle("unmapped and unaligned addresses");

    // Partial strobes refuse a write
    for (int strobes = 0; strobes < 15; strobes++) begin
      expect_access(1'b1, OUT_SCALE, 32'h0000_0200, 4'(strobes), 1'b1);
      expect_access(1'b1, IRQ_ENABLE, IRQ_ALL, 4'(strobes), 1'b1);
    end
    expect_reg(OUT_SCALE, OUT_SCALE_UNITY);
    expect_reg(IRQ_ENABLE, 0);

    expect_idle("partial strobes");

    // Index ranges and the three tables
    check_index(CHAN_INDEX, CHANNELS);
    check_index(STATUS_INDEX, CHANNELS);
    check_table(PROFILE_INDEX, PROFILE_DATA, PROFILE_ENTRIES, 16);
    check_table(PFB_COEF_INDEX, PFB_COEF_DATA, PFB_TAPS, 14);
    check_table(PULSE_INDEX, PULSE_DATA, PULSE_ENTRIES, 16);

    expect_idle("index and table checks");

    // Channel words keep their fields, and the index does not move
    write_reg(CHAN_INDEX, CHANNELS - 1);
    write_reg(CHAN_DATA0, 32'hFFFF_FFFE);
    write_reg(CHAN_DATA1, 32'hFFFF_FFFF);
    write_reg(CHAN_DATA2, 32'hFFFF_FFFF);
    expect_reg(CHAN_DATA0, 32'hFFFF_FFFE & CHAN_DATA0_MASK);
    expect_reg(CHAN_DATA1, CHAN_DATA1_MASK);
    expect_reg(CHAN_DATA2, CHAN_DATA2_MASK);
    expect_reg(CHAN_INDEX, CHANNELS - 1);
    expect_access(1'b1, CHAN_DATA1, 32'h0, 4'b1110, 1'b1);
    expect_reg(CHAN_DATA1, CHAN_DATA1_MASK);
    write_reg(CHAN_DATA0, 0);
    write_reg(CHAN_DATA1, 0);
    write_reg(CHAN_DATA2, 0);
    write_reg(CHAN_INDEX, 0);
    expect_reg(CHAN_DATA0, 0);

    // Status of channels that are not enabled
    write_reg(STATUS_INDEX, CHANNELS - 1);
    expect_reg(STATUS_DATA0, 0);
    expect_reg(STATUS_DATA1, 0);

    expect_idle("channel words and status");

    // Empty plan: applied at once, with its event and interrupt
    commit_at_once();

    // Rejections: the lowest failing channel, and the first failing check of it
    low_channel  = 9;
    high_channel = CHANNELS - 2;
    item = '{channel: high_channel, enable: 1, modulation: 5, subband: 0, bin_offset: 0,
             fine_freq: 0, profile: 0, gain: 32'h4000, rate_step: 32'h40000};
    write_reg(CHAN_INDEX, item.channel);
    for (int word = 0; word < 3; word++) write_reg(CHAN_DATA0 + 4 * word, chan_word(item, word));
    commit_wait(result);
    if (result != COMMIT_REJECTED) fail($sformatf("COMMIT 0x%08h after a commit with MOD 5", result));
    expect_reg(COMMIT_STATUS, 4 | high_channel << 16);
    expect_reg(EVENT_DATA, event_word(EVENT_COMMIT_REJECTED, 4 | high_channel << 4));

    // MOD and RATE_STEP both bad: the modulation check comes first
    item.rate_step = 32'h0FFFF;
    write_reg(CHAN_DATA2, chan_word(item, 2));
    commit_wait(result);
    expect_reg(COMMIT_STATUS, 4 | high_channel << 16);
    expect_reg(EVENT_DATA, event_word(EVENT_COMMIT_REJECTED, 4 | high_channel << 4));

    // A lower channel with RATE_STEP above 0.5 takes precedence
    item = '{channel: low_channel, enable: 1, modulation: 1, subband: 3, bin_offset: -7,
             fine_freq: 0, profile: 0, gain: 32'h4000, rate_step: 32'h40001};
    write_reg(CHAN_INDEX, item.channel);
    for (int word = 0; word < 3; word++) write_reg(CHAN_DATA0 + 4 * word, chan_word(item, word));
    commit_wait(result);
    expect_reg(COMMIT_STATUS, 6 | low_channel << 16);
    expect_reg(EVENT_DATA, event_word(EVENT_COMMIT_REJECTED, 6 | low_channel << 4));
    expect_reg(COMMIT, COMMIT_REJECTED);

`ifdef GDC_REDUCED
    // Sub-band out of range, reachable only in a build with fewer than 256
    item.rate_step = 32'h10000;
    item.subband   = SUBBANDS;
    write_reg(CHAN_DATA0, chan_word(item, 0));
    write_reg(CHAN_DATA2, chan_word(item, 2));
    commit_wait(result);
    expect_reg(COMMIT_STATUS, 1 | low_channel << 16);
    expect_reg(EVENT_DATA, event_word(EVENT_COMMIT_REJECTED, 1 | low_channel << 4));
`else
    $display("sub-band range check (reason 1) not reachable with %0d sub-bands", SUBBANDS);
`endif

    // Range limits pass: 0.125 and 0.5 symbols per sample
    item.subband   = 3;
    item.rate_step = 32'h10000;
    write_reg(CHAN_INDEX, low_channel);
    write_reg(CHAN_DATA0, chan_word(item, 0));
    write_reg(CHAN_DATA2, chan_word(item, 2));
    write_reg(CHAN_INDEX, high_channel);
    write_reg(CHAN_DATA0, 0);
    commit_wait(result);
    if (result != COMMIT_APPLIED) fail($sformatf("COMMIT 0x%08h for RATE_STEP 0x10000", result));
    expect_reg(COMMIT_STATUS, 0);
    expect_reg(EVENT_DATA, event_word(EVENT_COMMIT_APPLIED, APPLIED_AT_ONCE));

    // A second start and a shadow write while a commit is pending
    write_reg(COMMIT, COMMIT_START);
    expect_access(1'b1, COMMIT, COMMIT_START, 4'hF, 1'b1);
    expect_access(1'b1, CHAN_DATA2, 32'h40000, 4'hF, 1'b1);
    expect_reg(COMMIT, COMMIT_PENDING | COMMIT_APPLIED);
    do read_reg(COMMIT, data); while ((data & COMMIT_PENDING) != 0);
    expect_reg(COMMIT, COMMIT_APPLIED);
    write_reg(CHAN_INDEX, low_channel);
    expect_reg(CHAN_DATA2, 32'h10000);
    expect_reg(EVENT_DATA, event_word(EVENT_COMMIT_APPLIED, APPLIED_AT_ONCE));
    write_reg(CHAN_DATA0, 0);
    write_reg(IRQ_STATUS, 1 << IRQ_COMMIT_APPLIED | 1 << IRQ_COMMIT_REJECTED);
    commit_at_once();
    write_reg(IRQ_STATUS, IRQ_ALL);
    expect_reg(IRQ_STATUS, 0);

    // Event queue: 65 events into 64, then read empty
    for (int i = 0; i < EVENT_DEPTH + 1; i++) begin
      write_reg(COMMIT, COMMIT_START);
      do read_reg(COMMIT, data); while ((data & COMMIT_PENDING) != 0);
    end
    expect_reg(EVENT_STATUS, EVENT_LOST | EVENT_DEPTH);
    expect_reg(IRQ_STATUS, 1 << IRQ_COMMIT_APPLIED | 1 << IRQ_EVENT_PENDING | 1 << IRQ_EVENT_LOST);
    irq_allowed = 1'b1;
    write_reg(IRQ_ENABLE, 1 << IRQ_EVENT_LOST);
    tick();
    if (!irq) fail("irq low with EVENT_LOST set and enabled");
    write_reg(IRQ_STATUS, 1 << IRQ_EVENT_LOST | 1 << IRQ_EVENT_PENDING | 1 << IRQ_COMMIT_APPLIED);
    tick();
    if (irq) fail("irq high after EVENT_LOST was cleared");
    expect_reg(IRQ_STATUS, 1 << IRQ_EVENT_PENDING);
    expect_reg(EVENT_STATUS, EVENT_LOST | EVENT_DEPTH);
    write_reg(EVENT_STATUS, EVENT_LOST);
    expect_reg(EVENT_STATUS, EVENT_DEPTH);
    for (int i = 0; i < EVENT_DEPTH; i++) expect_reg(EVENT_DATA, event_word(EVENT_COMMIT_APPLIED, APPLIED_AT_ONCE));
    expect_reg(EVENT_STATUS, 0);
    expect_reg(EVENT_DATA, 0);
    expect_reg(IRQ_STATUS, 0);
    write_reg(IRQ_ENABLE, 0);
    irq_allowed = 1'b0;

    // Prototype refused while running, and the stream runs with no plan
    write_reg(PFB_COEF_INDEX, 5);
    write_reg(CTRL, CTRL_RUN);
    expect_reg(CTRL, CTRL_RUN);
    expect_access(1'b1, PFB_COEF_DATA, 32'h0000_1234, 4'hF, 1'b1);
    expect_access(1'b0, PFB_COEF_DATA, 0, 4'hF, 1'b1, 0, '1);
    expect_reg(PFB_COEF_INDEX, 5);
    register_stream();
    write_reg(CTRL, 0);
    write_reg(PFB_COEF_DATA, 32'h0000_1234);
    expect_reg(PFB_COEF_INDEX, 6);
    write_reg(PFB_COEF_INDEX, 5);
    expect_reg(PFB_COEF_DATA, 32'h0000_1234);
    random_prot = 1'b0;
  endtask

  // With RUN set and no plan the output is silence, and a consumer that pulls
  // on every clock runs the FIFO dry, which is an underflow
  task automatic register_stream();
    int unsigned data;
    int          zeros = 0;
    int          nonzero = 0;

    samples_allowed = 1'b1;
    expected_data.delete();
    expected_clip.delete();
    for (int i = 0; i < 16 * PFB_FRAME_SAMPLES; i++) begin
      expected_data.push_back(0);
      expected_clip.push_back(1'b0);
    end
    dac_start(4 * PFB_FRAME_SAMPLES, 1'b0);
    wait (samples_received >= samples_wanted);
    dac_stop();
    expect_reg(UNDERFLOW_COUNT, 0);
    expect_reg(IRQ_STATUS, 0);

    // Greedy consumer
    fork
      begin
        repeat (3 * PFB_FRAME_CLOCKS) begin
          @(negedge clk);
          m_axis_tready = 1'b1;
        end
        @(negedge clk);
        m_axis_tready = 1'b0;
      end
    join
    samples_allowed = 1'b0;
    read_reg(UNDERFLOW_COUNT, data);
    if (data == 0) fail("no underflow counted for a consumer ready on every clock");
    expect_reg(IRQ_STATUS, 1 << IRQ_UNDERFLOW | 1 << IRQ_EVENT_PENDING, 1 << IRQ_UNDERFLOW | 1 << IRQ_EVENT_PENDING);
    expect_reg(EVENT_STATUS, 1);
    expect_reg(EVENT_DATA, event_word(EVENT_UNDERFLOW, 0));
    write_reg(UNDERFLOW_COUNT, 0);
    write_reg(IRQ_STATUS, 1 << IRQ_UNDERFLOW);
    expect_reg(IRQ_STATUS, 0);
    expect_reg(EVENT_STATUS, 0);
  endtask

  // ===========================================================================
  // Bank flag set as its clear reaches the bank
  // ===========================================================================

  // An underflow in the clock in which the clear reaches the bank wins, the
  // flag stays set and no new event is posted (Transmitter Ports and
  // Registers, section 12, taking over the receiver's section 9). The bit then
  // reads 1 in every read after the write and irq holds. A consumer ready on
  // every clock underflows in most clocks, so the clear meets an underflow or
  // not as the output lines up. The clear was lost if the flag is set 64
  // clocks later and posted no event, since a flag that was cleared posts one
  // when it rises again, and some writes must meet an underflow.

  bit irq_watch = 0;
  int irq_falls = 0;

  always @(posedge clk) begin
    if (irq_watch && irq !== 1'b1) irq_falls++;
  end

  // Pops the event queue empty and counts the events of one kind
  task automatic pop_events(int kind, output int found);
    int unsigned data;
    found = 0;
    for (int i = 0; i <= EVENT_DEPTH; i++) begin
      read_reg(EVENT_STATUS, data);
      if ((data & EVENT_COUNT_MASK) == 0) break;
      read_reg(EVENT_DATA, data);
      if ((data >> 28) == kind) found++;
    end
  endtask

  task automatic flag_meets_clear_test();
    int unsigned underflow = 1 << IRQ_UNDERFLOW;
    int unsigned data;
    int unsigned reads[4];
    int          found;
    int          lost = 0;

    cycle_limit = 64'd400_000;
    irq_allowed = 1'b1;
    write_reg(CTRL, CTRL_RUN);
    repeat (2 * PFB_FRAME_CLOCKS) tick();
    samples_unchecked = 1'b1;
    m_axis_tready     = 1'b1;
    repeat (PFB_FRAME_CLOCKS) tick();
    expect_reg(IRQ_STATUS, underflow, underflow);
    write_reg(IRQ_ENABLE, underflow);

    for (int attempt = 0; attempt < 16; attempt++) begin
      pop_events(EVENT_UNDERFLOW, found);
      repeat (attempt % 3) tick();
      irq_falls = 0;
      irq_watch = 1'b1;
      write_reg(IRQ_STATUS, underflow);
      foreach (reads[i]) read_reg(IRQ_STATUS, reads[i]);
      irq_watch = 1'b0;
      repeat (64) tick();
      read_reg(IRQ_STATUS, data);
      repeat (8) tick();
      pop_events(EVENT_UNDERFLOW, found);
      if (found != 0 || (data & underflow) == 0) continue;
      lost++;
      foreach (reads[i]) begin
        if ((reads[i] & underflow) == 0)
          fail($sformatf("clear of UNDERFLOW lost to an underflow, yet read %0d of IRQ_STATUS gave 0x%08h",
                         i, reads[i]));
      end
      if (irq_falls != 0)
        fail($sformatf("irq fell for %0d clocks after a clear that an underflow met", irq_falls));
    end
    $display("flag_meets_clear: %0d of 16 clears lost to an underflow", lost);
    if (lost == 0) fail("no clear met an underflow");

    // A clear that no underflow meets reads 0 in the first read after the write
    m_axis_tready = 1'b0;
    repeat (8) tick();
    samples_unchecked = 1'b0;
    expect_reg(IRQ_STATUS, underflow, underflow);
    write_reg(IRQ_STATUS, underflow);
    read_reg(IRQ_STATUS, data);
    if ((data & underflow) != 0) fail($sformatf("IRQ_STATUS read 0x%08h after a clear that no underflow met", data));
    if (irq !== 1'b0) fail("irq high after the underflow flag was cleared");
    write_reg(IRQ_ENABLE, 0);
    irq_allowed = 1'b0;
    write_reg(CTRL, 0);
  endtask

  // ===========================================================================
  // Protocol assertions
  // ===========================================================================

  property stable_sample;
    @(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata) && $stable(m_axis_tuser);
  endproperty

  property stable_request;
    @(posedge clk) disable iff (!rst_n)
    m_req_tvalid && !m_req_tready |=> m_req_tvalid && $stable(m_req_tdata);
  endproperty

  property idle_in_reset;
    @(posedge clk) !rst_n |-> !s_axis_tready && !m_req_tvalid && !m_axis_tvalid && !pready;
  endproperty

  property no_interrupt_unless_enabled;
    @(posedge clk) disable iff (!rst_n)
    !irq_allowed |-> !irq;
  endproperty

  // No X or Z on a control output once out of reset
  property known_controls;
    @(posedge clk) disable iff (!rst_n)
    !$isunknown({s_axis_tready, m_req_tvalid, m_axis_tvalid, pready, pslverr, irq});
  endproperty

  property known_sample;
    @(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> !$isunknown({m_axis_tdata, m_axis_tuser});
  endproperty

  property known_request;
    @(posedge clk) disable iff (!rst_n)
    m_req_tvalid |-> !$isunknown(m_req_tdata);
  endproperty

  property known_read_data;
    @(posedge clk) disable iff (!rst_n)
    psel && penable && pready && !pwrite |-> !$isunknown(prdata);
  endproperty

  assert property (stable_sample) else fail("sample changed or withdrawn before its transfer");
  assert property (stable_request) else fail("request changed or withdrawn before its transfer");
  assert property (idle_in_reset) else fail("a port accepts or offers a transfer in reset");
  assert property (no_interrupt_unless_enabled) else fail("irq high with every enable clear");
  assert property (known_controls) else fail($sformatf("unknown control output at clock %0d", cycles));
  assert property (known_sample) else fail($sformatf("unknown sample at clock %0d", cycles));
  assert property (known_request) else fail($sformatf("unknown request at clock %0d", cycles));
  assert property (known_read_data) else fail($sformatf("unknown prdata at clock %0d", cycles));

  // ===========================================================================
  // Scenario cover points
  // ===========================================================================

  // The last request of a full FIFO's backlog taken
  int backlog_drains_seen = 0;
  bit backlog_drained = 0;

  always @(posedge clk) begin
    backlog_drained     <= backlog_drains != backlog_drains_seen;
    backlog_drains_seen <= backlog_drains;
  end

  c_tx_request_backlog : cover property (@(posedge clk) disable iff (!rst_n) backlog_drained);
  c_tx_end_of_burst_record : cover property (@(posedge clk) disable iff (!rst_n)
                                             s_axis_tvalid && s_axis_tready && s_axis_tdata[48]);
  c_tx_held_record : cover property (@(posedge clk) disable iff (!rst_n)
                                     s_axis_tvalid && s_axis_tready && held_offered);
  c_tx_clipped_sample : cover property (@(posedge clk) disable iff (!rst_n)
                                        m_axis_tvalid && m_axis_tready && m_axis_tuser[0]);
  c_tx_underflow_pull : cover property (@(posedge clk) disable iff (!rst_n)
                                        samples_unchecked && m_axis_tready && !m_axis_tvalid);
  c_tx_rejected_running : cover property (@(posedge clk) rejected_running && rst_n);
  c_tx_events_lost_running : cover property (@(posedge clk) events_lost_seen && rst_n);

  // Records taken for a channel of each modulation
  int record_modulation = -1;

  always @(posedge clk) begin
    int channel;
    channel = int'(s_axis_tdata[106:96]);
    if (rst_n && s_axis_tvalid && s_axis_tready && channel_modulation.exists(channel))
      record_modulation <= channel_modulation[channel];
    else
      record_modulation <= -1;
  end

  c_tx_mod_bpsk     : cover property (@(posedge clk) record_modulation == 0);
  c_tx_mod_qpsk     : cover property (@(posedge clk) record_modulation == 1);
  c_tx_mod_8psk     : cover property (@(posedge clk) record_modulation == 2);
  c_tx_mod_pi4qpsk  : cover property (@(posedge clk) record_modulation == 3);
  c_tx_mod_dqpsk    : cover property (@(posedge clk) record_modulation == 4);

  // Events as firmware reads them
  int          event_note_done = 0;
  bit          event_read = 0;
  int unsigned event_read_word = 0;
  bit          restart_request = 0;

  always @(posedge clk) begin
    event_read         <= event_note_count != event_note_done;
    event_read_word    <= event_note_word;
    event_note_done    <= event_note_count;
    restart_request    <= generation_changed;
    generation_changed = 1'b0;
  end

  function automatic bit read_kind(int kind);
    return event_read && event_read_word[31:28] == 4'(kind);
  endfunction

  function automatic bit read_drop(int reason);
    return read_kind(EVENT_RECORD_DROP) && event_read_word[13:12] == 2'(reason);
  endfunction

  c_tx_drop_disabled    : cover property (@(posedge clk) read_drop(0));
  c_tx_drop_generation  : cover property (@(posedge clk) read_drop(1));
  c_tx_drop_window      : cover property (@(posedge clk) read_drop(2));
  c_tx_drop_duplicate   : cover property (@(posedge clk) read_drop(3));
  c_tx_underrun_event   : cover property (@(posedge clk) read_kind(EVENT_UNDERRUN));
  c_tx_burst_end_event  : cover property (@(posedge clk) read_kind(EVENT_BURST_END));
  c_tx_overrun_event    : cover property (@(posedge clk) read_kind(EVENT_OVERRUN));
  c_tx_clip_event       : cover property (@(posedge clk) read_kind(EVENT_CLIP));
  c_tx_underflow_event  : cover property (@(posedge clk) read_kind(EVENT_UNDERFLOW));
  c_tx_restart_request  : cover property (@(posedge clk) restart_request);

  // Resets, each in mid-traffic
  c_tx_reset_in_flow        : cover property (@(posedge clk) !rst_n && reset_in_flow);
  c_tx_reset_commit_pending : cover property (@(posedge clk) !rst_n && reset_commit_pending);
  c_tx_reset_request_full   : cover property (@(posedge clk) !rst_n && reset_request_full);

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  task automatic reset_design();
    rst_n = 1'b0;
    repeat (reset_clocks) tick();
    rst_n = 1'b1;
    tick();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("shown_errors=%d", shown_errors));
    if (test_name == "reset_x_one") reset_clocks = 1;
    void'($value$plusargs("reset_clocks=%d", reset_clocks));
    void'($urandom(seed));

    rst_n         = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    m_req_tready  = 1'b0;
    m_axis_tready = 1'b0;
    if (test_name == "reset_x" || test_name == "reset_x_one") begin
      s_axis_tdata = 'x;
      paddr        = 'x;
      pwdata       = 'x;
      pstrb        = 'x;
      pprot        = 'x;
    end
    reset_design();

    if (test_name == "registers") begin
      registers_test();
    end else if (test_name == "reset_x" || test_name == "reset_x_one") begin
      check_after_reset();
    end else if (test_name == "reset_applied") begin
      reset_applied_test();
    end else if (test_name == "flag_meets_clear") begin
      flag_meets_clear_test();
    end else begin
      read_config();
      for (int phase = 0; phase < cfg("phases"); phase++) begin
        start_phase(phase);
        if (cfg($sformatf("reset_sample_%0d", phase)) >= 0) reset_in_traffic(phase);
        else end_phase(phase);
      end
    end

    if (errors == 0) $display("TEST PASSED %s after %0d clocks", test_name, cycles);
    else $fatal(1, "TEST FAILED %s: %0d errors, %0d sample mismatches", test_name, errors, sample_errors);
    $finish;
  end

endmodule
