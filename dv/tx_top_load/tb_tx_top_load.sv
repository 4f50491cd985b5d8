// =============================================================================
// tb_tx_top_load.sv : full-load and signal-target testbench of the transmitter
// =============================================================================

module tb_tx_top_load;

  import tb_tx_top_pkg::*;

  import "DPI-C" function void measure_reset(input int samples);
  import "DPI-C" function void measure_sample(input int index, input int re, input int im,
                                             input int wanted_re, input int wanted_im);
  import "DPI-C" function int measure_alone(input string path, input int channels);
  import "DPI-C" function int measure_reference(input string path);
  import "DPI-C" function real measure_purity(input int own, input real centre, input real band_edge, input real guard,
                                              output real worst_offset, output int windows,
                                              output real level_dbfs);
  import "DPI-C" function real measure_error(input real centre, input real band_edge, output real level_dbfs);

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
  string           test_kind;
  int              seed;
  longint unsigned cycles;
  longint unsigned cycle_limit = 64'd20_000_000;
  int              errors;
  int              shown_errors = 40;
  int              samples_wanted;
  int              samples_received;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > cycle_limit)
      $fatal(1, "TEST FAILED %s: watchdog after %0d clocks", test_name, cycles);
  end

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

  function automatic int cfg(string key);
    if (!config_value.exists(key)) $fatal(1, "config.txt lacks %s", key);
    return config_value[key];
  endfunction

  function automatic int phase_cfg(string key, int phase);
    return cfg($sformatf("%s_%0d", key, phase));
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

  typedef struct {
    int generation;
    int sequence_number;
    int issue;
  } request_t;

  typedef struct {
    int  channel;
    real centre;
    real band_edge;
    real level;
  } measured_t;

  int unsigned expected_data[$];
  bit          expected_clip[$];
  request_t    expected_requests[int][$];
  measured_t   measured[$];

  task automatic read_phase(int phase);
    int          fd;
    int unsigned word;
    int          clip;
    int          channel;
    request_t    request;
    entry_t      item;
    measured_t   point;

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
    if (expected_data.size() != phase_cfg("samples", phase))
      $fatal(1, "samples_%0d.txt holds %0d samples", phase, expected_data.size());

    expected_requests.delete();
    fd = open_vector($sformatf("requests_%0d.txt", phase));
    while ($fscanf(fd, "%d %d %d %d", channel, request.generation, request.sequence_number,
                   request.issue) == 4) expected_requests[channel].push_back(request);
    $fclose(fd);

    measured.delete();
    if (test_kind != "load") begin
      fd = open_vector($sformatf("measure_%0d.txt", phase));
      while ($fscanf(fd, "%d %f %f %f", point.channel, point.centre, point.band_edge, point.level) == 4)
        measured.push_back(point);
      $fclose(fd);
      if (measured.size() != entries.size())
        $fatal(1, "measure_%0d.txt holds %0d channels, the phase %0d", phase, measured.size(), entries.size());
    end
  endtask

  function automatic entry_t entry_of(int channel);
    foreach (entries[i]) if (entries[i].channel == channel) return entries[i];
    return entries[0];
  endfunction

  // ===========================================================================
  // Host model: requests in, records out
  // ===========================================================================

  typedef struct {
    int              channel;
    int              generation;
    int              sequence_number;
    longint unsigned due;
  } pending_t;

  bit              host_on;
  bit              host_flush;
  bit              requests_allowed;
  int              record_gap_percent;
  int              host_delay;
  int              host_delay_fill;
  int              fill_samples;
  int unsigned     symbol_seed;
  pending_t        pending[$];
  bit              record_taken;
  int              requests_taken;
  int              records_offered;
  int              records_taken;
  longint unsigned longest_delay;

  // Requests per channel while the load window of the output plays
  int              load_first;
  int              load_last;
  int              load_requests[int];

  // Kept in order of due clock, so the record to offer is always at the front
  function automatic void add_pending(pending_t entry);
    int low  = 0;
    int high = pending.size();

    while (low < high) begin
      int middle = (low + high) / 2;
      if (pending[middle].due <= entry.due) low = middle + 1;
      else high = middle;
    end
    pending.insert(low, entry);
  endfunction

  function automatic void take_request(logic [31:0] word);
    int       channel = request_channel(word);
    int       delay;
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
    wanted = expected_requests[channel].pop_front();
    if (request_generation(word) != wanted.generation || request_sequence(word) != wanted.sequence_number)
      fail($sformatf("channel %0d request expected generation %0d sequence %0d, observed generation %0d sequence %0d",
                     channel, wanted.generation, wanted.sequence_number, request_generation(word),
                     request_sequence(word)));
    if (samples_received >= load_first && samples_received < load_last) load_requests[channel]++;

    // The restart jobs' requests are answered within the short delay, so that
    // every burst starts at the job that the model has it start at
    delay = samples_received < fill_samples ? host_delay_fill : host_delay;
    entry.channel         = channel;
    entry.generation      = request_generation(word);
    entry.sequence_number = request_sequence(word);
    entry.due             = cycles + 64'($urandom_range(delay));
    if (entry.due - cycles > longest_delay) longest_delay = entry.due - cycles;
    add_pending(entry);
  endfunction

  always @(posedge clk) begin
    if (rst_n && m_req_tvalid && m_req_tready) take_request(m_req_tdata);
    if (rst_n && s_axis_tvalid && s_axis_tready) begin
      records_taken++;
      record_taken = 1'b1;
    end
  end

  // Inputs change on the falling edge, so the design samples them cleanly
  always @(negedge clk) begin
    if (host_on) begin
      m_req_tready <= 1'b1;
      if (!s_axis_tvalid || record_taken) begin
        record_taken = 1'b0;
        s_axis_tvalid <= 1'b0;
        if (pending.size() != 0 && (host_flush || pending[0].due <= cycles)
            && (host_flush || $urandom_range(99) >= record_gap_percent)) begin
          s_axis_tvalid <= 1'b1;
          s_axis_tdata  <= record_word(pending[0].channel, pending[0].generation,
                                       pending[0].sequence_number,
                                       block_symbols(symbol_seed, pending[0].channel,
                                                     pending[0].sequence_number), 1'b0);
          void'(pending.pop_front());
          records_offered++;
        end
      end
    end
  end

  // Record ready may drop for at most 8 clocks in a row and 16 in any 128
  int           ready_low_run;
  logic [127:0] ready_low_history;
  int           ready_low_window;
  bit           ready_checks_on;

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
        fail($sformatf("s_axis_tready low for %0d clocks in a row", ready_low_run + 1));
      if (ready_low_window + int'(!s_axis_tready) - int'(ready_low_history[127]) > 16)
        fail("s_axis_tready low for more than 16 of 128 clocks");
    end
  end

  // ===========================================================================
  // DAC model, output check and capture
  // ===========================================================================

  bit              dac_on;
  bit              dac_jitter;
  bit              samples_allowed;
  int              dac_gap;
  bit              dac_long;
  int              dac_excess;
  int              sample_errors;
  int              missed_pulls;
  int              measure_first;
  int              measure_length;
  longint unsigned first_sample_clock;
  longint unsigned last_sample_clock;

  // One pull every 7 or 8 clocks in turn, or a random gap of 5 to 10 clocks
  // that keeps the sum within 16 clocks of the nominal 7.5 per sample
  always @(negedge clk) begin
    if (dac_on) begin
      m_axis_tready <= 1'b0;
      if (dac_gap > 1) begin
        dac_gap <= dac_gap - 1;
      end else if (samples_received < samples_wanted) begin
        m_axis_tready <= 1'b1;
        if (!dac_jitter) begin
          dac_gap  <= dac_long ? 8 : 7;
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
    if (index % (256 * PFB_FRAME_SAMPLES) == 0) begin
      $display("PFB frame %0d at clock %0d, %0d errors", index / PFB_FRAME_SAMPLES, cycles, errors);
      $fflush();
    end
    if (index >= measure_first && index < measure_first + measure_length)
    if (index >= expected_data.size()) begin
      fail($sformatf("sample %0d beyond the %0d expected", index, expected_data.size()));
      return;
    end
    if (index >= measure_first && index < measure_first + measure_length)
      measure_sample(index - measure_first, int'($signed(data[15:0])), int'($signed(data[31:16])),
                     int'($signed(expected_data[index][15:0])), int'($signed(expected_data[index][31:16])));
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
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      if (!samples_allowed) fail($sformatf("sample 0x%08h with no run in progress", m_axis_tdata));
      else check_sample(m_axis_tdata, m_axis_tuser[0]);
    end else if (rst_n && dac_on && m_axis_tready && samples_received > 0) begin
      missed_pulls++;
      fail($sformatf("no sample for the pull after sample %0d", samples_received - 1));
    end
  end

  task automatic dac_start(int wanted, bit jitter);
    samples_wanted   = wanted;
    samples_received = 0;
    missed_pulls     = 0;
    sample_errors    = 0;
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

  task automatic apb(input bit write, input int unsigned address, input int unsigned data,
                     output int unsigned rdata, output bit error);
    int waited = 0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 16'(address);
    pwdata  = data;
    pstrb   = 4'hF;
    pprot   = 3'b000;
    tick();
    penable = 1'b1;
    while (!pready) begin
      tick();
      waited++;
      if (waited > APB_TIMEOUT) $fatal(1, "TEST FAILED %s: APB transfer to 0x%04h not completed in %0d clocks",
                                       test_name, address, APB_TIMEOUT);
    end
    rdata = prdata;
    error = pslverr;
    tick();
    psel    = 1'b0;
    penable = 1'b0;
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

  function automatic int unsigned field(int value, int bits);
    return 32'(value) & ((32'd1 << bits) - 1);
  endfunction

  function automatic int unsigned sign_extend(int value, int bits);
    return 32'(int'(value << (32 - bits)) >>> (32 - bits));
  endfunction

  // ===========================================================================
  // Firmware
  // ===========================================================================

  localparam int unsigned LOSS_IRQS = 1 << IRQ_UNDERRUN | 1 << IRQ_RECORD_DROP
                                    | 1 << IRQ_SUBBAND_OVERRUN | 1 << IRQ_UNDERFLOW;

  bit irq_watch;

  task automatic load_tables(int phase);
    expect_reg(ID, ID_VALUE);

    write_reg(PROFILE_INDEX, 0);
    foreach (profile_table[i]) write_reg(PROFILE_DATA, field(profile_table[i], cfg("profile_bits")));
    write_reg(PULSE_INDEX, 0);
    foreach (pulse_table[i]) write_reg(PULSE_DATA, field(pulse_table[i], cfg("pulse_bits")));
    write_reg(PFB_COEF_INDEX, 0);
    foreach (prototype[i]) write_reg(PFB_COEF_DATA, field(prototype[i], cfg("coef_bits")));

    write_reg(PULSE_INDEX, 255);
    expect_reg(PULSE_DATA, sign_extend(pulse_table[255], cfg("pulse_bits")));
    write_reg(PFB_COEF_INDEX, 1537);
    expect_reg(PFB_COEF_DATA, sign_extend(prototype[1537], cfg("coef_bits")));

    write_reg(OUT_SCALE, phase_cfg("out_scale", phase));
    expect_reg(OUT_SCALE, phase_cfg("out_scale", phase));
  endtask

  task automatic write_channels();
    foreach (entries[i]) begin
      write_reg(CHAN_INDEX, entries[i].channel);
      write_reg(CHAN_DATA0, chan_word(entries[i], 0));
      write_reg(CHAN_DATA1, chan_word(entries[i], 1));
      write_reg(CHAN_DATA2, chan_word(entries[i], 2));
    end
  endtask

  // A commit with RUN at 0 is applied at once
  task automatic commit_at_once();
    int unsigned result;
    int          reads = 0;
    write_reg(COMMIT, COMMIT_START);
    do begin
      read_reg(COMMIT, result);
      reads++;
    end while ((result & COMMIT_PENDING) != 0 && reads < 100_000);
    if (result != COMMIT_APPLIED) fail($sformatf("COMMIT read 0x%08h after the commit", result));
    expect_reg(COMMIT_STATUS, 0);
    expect_reg(EVENT_DATA, event_word(EVENT_COMMIT_APPLIED, APPLIED_AT_ONCE));
    write_reg(IRQ_STATUS, IRQ_ALL);
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  localparam int RESET_CLOCKS = 16;
  localparam int QUIET_CLOCKS = 20_000;

  task automatic reset_design();
    rst_n = 1'b0;
    repeat (RESET_CLOCKS) tick();
    rst_n = 1'b1;
    tick();
  endtask

  task automatic start_phase(int phase);
    read_phase(phase);
    symbol_seed        = phase_cfg("seed", phase);
    record_gap_percent = cfg("record_gap");
    host_delay         = cfg("host_delay");
    host_delay_fill    = cfg("host_delay_fill");
    fill_samples       = cfg("fill_samples");
    longest_delay      = 0;
    load_requests.delete();
    if (test_kind == "load") begin
      load_first     = phase_cfg("load_first", phase);
      load_last      = phase_cfg("load_last", phase);
      measure_first  = 0;
      measure_length = 0;
    end else begin
      load_first     = 0;
      load_last      = 0;
      measure_first  = phase_cfg("measure_first", phase);
      measure_length = phase_cfg("measure_length", phase);
    end
    measure_reset(measure_length);
    cycle_limit = cycles + 64'd400_000 + 64'(expected_data.size()) * 8 + 64'(FRAME_CLOCKS) * 3 / 2;

    reset_design();
    load_tables(phase);
    write_channels();
    commit_at_once();

    requests_taken   = 0;
    records_offered  = 0;
    records_taken    = 0;
    pending.delete();
    host_flush       = 1'b0;
    requests_allowed = 1'b1;
    host_on          = 1'b1;
    ready_checks_on  = 1'b1;
    write_reg(IRQ_ENABLE, LOSS_IRQS);
    irq_watch = 1'b1;
    write_reg(CTRL, CTRL_RUN);
    dac_start(expected_data.size(), cfg("consumer") != 0);
  endtask

  // Every record still held goes out at once, which the design takes because
  // each one answers a request of the current window
  task automatic flush_host();
    int waited = 0;
    host_flush = 1'b1;
    while ((pending.size() != 0 || s_axis_tvalid) && waited < 200_000) begin
      tick();
      waited++;
    end
    repeat (QUIET_CLOCKS) tick();
    if (pending.size() != 0 || s_axis_tvalid)
      fail($sformatf("%0d records not taken after the flush", pending.size() + int'(s_axis_tvalid)));
    host_flush = 1'b0;
  endtask

  task automatic check_losses(int phase);
    int unsigned data;
    int unsigned status;
    int          issued_before;
    int          missing = 0;
    int          underruns;
    int          drops;
    int          overruns;
    int          underflows;

    // Samples and requests
    if (samples_received != expected_data.size())
      fail($sformatf("%0d samples of %0d", samples_received, expected_data.size()));
    $display("samples %0d in %0d clocks, %0.3f clocks per sample, %0d missed pulls", samples_received,
             last_sample_clock - first_sample_clock,
             real'(last_sample_clock - first_sample_clock) / real'(samples_received - 1), missed_pulls);
    issued_before = samples_received / PFB_FRAME_SAMPLES;
    foreach (expected_requests[channel, i]) begin
      if (expected_requests[channel][i].issue < issued_before) begin
        if (missing < 10)
          fail($sformatf("channel %0d lacks the request of sequence %0d from the job at PFB frame %0d",
                         channel, expected_requests[channel][i].sequence_number,
                         expected_requests[channel][i].issue));
        missing++;
      end
    end
    if (missing != 0) fail($sformatf("%0d requests missing in all", missing));
    $display("requests %0d, records offered %0d, taken %0d, longest host delay %0d clocks",
             requests_taken, records_offered, records_taken, longest_delay);

    // Counters and interrupt status
    read_reg(UNDERRUN_COUNT, data);
    underruns = int'(data);
    if (underruns < phase_cfg("underruns_low", phase) || underruns > phase_cfg("underruns_high", phase))
      fail($sformatf("UNDERRUN_COUNT %0d, the model has %0d to %0d", underruns,
                     phase_cfg("underruns_low", phase), phase_cfg("underruns_high", phase)));
    read_reg(RECORD_DROP_COUNT, data);
    drops = int'(data);
    if (drops != 0) fail($sformatf("RECORD_DROP_COUNT %0d", drops));
    read_reg(SUBBAND_OVERRUN_COUNT, data);
    overruns = int'(data);
    if (overruns != 0) fail($sformatf("SUBBAND_OVERRUN_COUNT %0d", overruns));
    read_reg(UNDERFLOW_COUNT, data);
    underflows = int'(data);
    if (underflows != 0) fail($sformatf("UNDERFLOW_COUNT %0d", underflows));
    read_reg(CLIP_COUNT, data);
    if (data < phase_cfg("clips_low", phase) || data > phase_cfg("clips_high", phase))
      fail($sformatf("CLIP_COUNT %0d outside %0d to %0d", data, phase_cfg("clips_low", phase),
                     phase_cfg("clips_high", phase)));
    read_reg(IRQ_STATUS, status);
    if ((status & (LOSS_IRQS & ~(phase_cfg("underruns_high", phase) > 0 ? 1 << IRQ_UNDERRUN : 0))) != 0)
      fail($sformatf("IRQ_STATUS 0x%08h has a loss bit set", status));
    if ((status & 1 << IRQ_BURST) == 0) fail($sformatf("IRQ_STATUS 0x%08h without BURST", status));
    if (phase_cfg("clips_low", phase) > 0 && (status & 1 << IRQ_CLIP) == 0)
      fail($sformatf("IRQ_STATUS 0x%08h without CLIP", status));
    if (phase_cfg("clips_high", phase) == 0 && (status & 1 << IRQ_CLIP) != 0)
      fail($sformatf("IRQ_STATUS 0x%08h with CLIP and no clipped sample", status));
    $display("FIGURE %s_losses phase=%0d underruns=%0d drops=%0d overruns=%0d underflows=%0d irq_status=0x%03h",
             test_name, phase, underruns, drops, overruns, underflows, status);
  endtask

  // ===========================================================================
  // Figures
  // ===========================================================================

  function automatic string milli(int value);
    return $sformatf("%0.3f", real'(value) / 1000.0);
  endfunction

  task automatic report_load(int phase);
    string consumer       = "nominal";
    int    wanted         = phase_cfg("load_blocks", phase);
    int    fewest         = 1 << 30;
    int    most           = 0;
    int    fewest_channel = -1;
    int    most_channel   = -1;

    if (cfg("consumer") != 0) consumer = "jitter";

    // Symbols sent against time, from the model's jobs, which the output
    // matched bit for bit
    if (phase_cfg("symbols_missing", phase) != 0)
      fail($sformatf("%0d channels not running through the whole load window", phase_cfg("symbols_missing", phase)));
    if (phase_cfg("symbols_worst_milli", phase) > 1000)
      fail($sformatf("channel %0d sent %s symbols, %s expected", phase_cfg("symbols_worst_channel", phase),
                     milli(phase_cfg("symbols_sent_milli", phase)), milli(phase_cfg("symbols_expected_milli", phase))));

    // Blocks that each channel consumed, seen as its requests
    foreach (entries[i]) begin
      int count = load_requests.exists(entries[i].channel) ? load_requests[entries[i].channel] : 0;
      if (count < fewest) begin
        fewest = count;
        fewest_channel = entries[i].channel;
      end
      if (count > most) begin
        most = count;
        most_channel = entries[i].channel;
      end
    end
    if (fewest < wanted - 1 || most > wanted + 1)
      fail($sformatf("blocks consumed per channel %0d (channel %0d) to %0d (channel %0d), expected %0d within one",
                     fewest, fewest_channel, most, most_channel, wanted));
    $display("FIGURE %s phase=%0d channels=%0d consumer=%s symbol_error_max=%s channel=%0d sent=%s expected=%s blocks_min=%0d blocks_max=%0d blocks_expected=%0d",
             test_name, phase, entries.size(), consumer,
             milli(phase_cfg("symbols_worst_milli", phase)), phase_cfg("symbols_worst_channel", phase),
             milli(phase_cfg("symbols_sent_milli", phase)), milli(phase_cfg("symbols_expected_milli", phase)),
             fewest, most, wanted);
  endtask

  real worst_figure;
  int  worst_channel;
  int  worst_subband;
  int  worst_bin_offset;
  real worst_offset_hz;
  real worst_level;

  task automatic report_purity(int phase);
    real target = -real'(cfg("purity_target_milli")) / 1000.0;
    real guard  = real'(cfg("guard_hz"));
    int  count  = measure_alone(vector_path($sformatf("alone_%0d.txt", phase)), measured.size());
    if (count != measure_length)
      fail($sformatf("alone_%0d.txt gave %0d samples, %0d wanted", phase, count, measure_length));
    foreach (measured[i]) begin
      entry_t item = entry_of(measured[i].channel);
      real    figure;
      real    offset;
      int     windows;
      real    level;
      figure = measure_purity(i, measured[i].centre, measured[i].band_edge, guard, offset, windows, level);
      if (windows == 0 || figure > 999.0)
        fail($sformatf("purity of channel %0d could not be measured", measured[i].channel));
      $display("FIGURE purity_position phase=%0d channel=%0d subband=%0d bin_offset=%0d centre_hz=%0.1f level_dbfs=%0.1f worst_db=%0.1f worst_offset_hz=%0.1f windows=%0d",
               phase, measured[i].channel, item.subband, item.bin_offset, measured[i].centre, level, figure,
               offset, windows);
      if (figure > target)
        fail($sformatf("purity of channel %0d (sub-band %0d, bin offset %0d) %0.1f dB at %0.1f Hz, target %0.1f dB",
                       measured[i].channel, item.subband, item.bin_offset, figure, offset, target));
      if (figure > worst_figure) begin
        worst_figure     = figure;
        worst_channel    = measured[i].channel;
        worst_subband    = item.subband;
        worst_bin_offset = item.bin_offset;
        worst_offset_hz  = offset;
      end
    end
  endtask

  task automatic report_accuracy(int phase);
    real target = -real'(cfg("error_target_milli")) / 1000.0;
    int  count  = measure_reference(vector_path($sformatf("reference_%0d.txt", phase)));
    if (count != measure_length)
      fail($sformatf("reference_%0d.txt gave %0d samples, %0d wanted", phase, count, measure_length));
    foreach (measured[i]) begin
      real figure;
      real level;
      figure = measure_error(measured[i].centre, measured[i].band_edge, level);
      if (figure > 999.0) fail($sformatf("error of channel %0d could not be measured", measured[i].channel));
      $display("FIGURE accuracy_level phase=%0d channel=%0d out_scale=0x%04h gain=0x%04h level_dbfs=%0.1f nominal_dbfs=%0.1f error_db=%0.1f",
               phase, measured[i].channel, phase_cfg("out_scale", phase), entry_of(measured[i].channel).gain,
               level, measured[i].level, figure);
      if (figure > target)
        fail($sformatf("error of channel %0d at %0.1f dBFS is %0.1f dB, target %0.1f dB", measured[i].channel,
                       level, figure, target));
      if (figure > worst_figure) begin
        worst_figure  = figure;
        worst_channel = measured[i].channel;
        worst_level   = level;
      end
    end
  endtask

  task automatic end_phase(int phase);
    wait (samples_received >= samples_wanted);
    dac_stop();
    irq_watch = 1'b0;
    flush_host();
    check_losses(phase);
    if (test_kind == "load") report_load(phase);
    else if (test_kind == "purity") report_purity(phase);
    else report_accuracy(phase);
    requests_allowed = 1'b0;
    host_on          = 1'b0;
    ready_checks_on  = 1'b0;
    samples_allowed  = 1'b0;
    s_axis_tvalid    = 1'b0;
    m_req_tready     = 1'b0;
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

  // A loss of any kind raises irq through the enables set for the run
  property no_loss_interrupt;
    @(posedge clk) disable iff (!rst_n)
    irq_watch |-> !irq;
  endproperty

  property known_controls;
    @(posedge clk) disable iff (!rst_n)
    !$isunknown({s_axis_tready, m_req_tvalid, m_axis_tvalid, pready, pslverr, irq});
  endproperty

  property known_sample;
    @(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> !$isunknown({m_axis_tdata, m_axis_tuser});
  endproperty

  assert property (stable_sample) else fail("sample changed or withdrawn before its transfer");
  assert property (stable_request) else fail("request changed or withdrawn before its transfer");
  assert property (idle_in_reset) else fail("a port accepts or offers a transfer in reset");
  assert property (no_loss_interrupt) else fail("irq rose during the run: a loss interrupt");
  assert property (known_controls) else fail("unknown control output");
  assert property (known_sample) else fail("unknown sample");

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int positions;

    positions = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "throughput";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("shown_errors=%d", shown_errors));
    void'($urandom(seed));

    if (test_name == "purity") test_kind = "purity";
    else if (test_name == "accuracy") test_kind = "accuracy";
    else test_kind = "load";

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
    tick();

    read_config();
    worst_figure = -1000.0;
    for (int phase = 0; phase < cfg("phases"); phase++) begin
      start_phase(phase);
      $display("phase %0d of %0d running with %0d channels at clock %0d, %0d samples", phase, cfg("phases"),
               entries.size(), cycles, samples_wanted);
      end_phase(phase);
      positions += measured.size();
    end

    if (test_kind == "purity") begin
      $display("FIGURE purity worst_db=%0.1f target_db=%0.1f channel=%0d subband=%0d bin_offset=%0d worst_offset_hz=%0.1f positions=%0d",
               worst_figure, -real'(cfg("purity_target_milli")) / 1000.0, worst_channel, worst_subband,
               worst_bin_offset, worst_offset_hz, positions);
    end else if (test_kind == "accuracy") begin
      $display("FIGURE accuracy worst_db=%0.1f target_db=%0.1f channel=%0d level_dbfs=%0.1f",
               worst_figure, -real'(cfg("error_target_milli")) / 1000.0, worst_channel, worst_level);
    end

    if (errors == 0) $display("TEST PASSED %s after %0d clocks", test_name, cycles);
    else $fatal(1, "TEST FAILED %s: %0d errors, %0d sample mismatches", test_name, errors, sample_errors);
    $finish;
  end

endmodule
