// =============================================================================
// tb_tx_loopback.sv : transmitter looped back into the receiver
// =============================================================================

module tb_tx_loopback;

  // ===========================================================================
  // Build
  // ===========================================================================

`ifdef GDC_REDUCED
  localparam int CHANNELS = 256;
  localparam int SUBBANDS = 32;
`else
  localparam int CHANNELS = 2048;
  localparam int SUBBANDS = 256;
`endif

  localparam int PFB_FRAME_CLOCKS = 960;
  localparam int FRAME_CLOCKS     = 512 * PFB_FRAME_CLOCKS;
  localparam int PFB_TAPS         = 3072;
  localparam int PROFILE_ENTRIES  = 1024;
  localparam int PULSE_ENTRIES    = 512;
  localparam int SEQUENCE_MODULO  = 4096;

  // ===========================================================================
  // Register headers through DPI-C
  // ===========================================================================

  import "DPI-C" function int unsigned tb_rx_reg(input string name);
  import "DPI-C" function int unsigned tb_tx_reg(input string name);
  import "DPI-C" function int unsigned tb_rx_chan_word(
    input int word,
    input int enable,
    input int modulation,
    input int subband,
    input int bin_offset,
    input int fine_freq,
    input int profile,
    input int halfbands,
    input int rate_step
  );
  import "DPI-C" function int unsigned tb_tx_chan_word(
    input int word,
    input int enable,
    input int modulation,
    input int subband,
    input int bin_offset,
    input int fine_freq,
    input int profile,
    input int gain,
    input int rate_step
  );
  import "DPI-C" function int unsigned tb_rx_record_field(input longint unsigned record, input string name);
  import "DPI-C" function longint unsigned tb_tx_record_word(
    input int              word,
    input longint unsigned symbols,
    input int              end_of_burst,
    input int              sequence_number,
    input int              generation,
    input int              channel
  );
  import "DPI-C" function int unsigned tb_tx_request_field(input int unsigned request, input string name);

  typedef enum int {
    RX,
    TX
  } block_e;

  function automatic int unsigned reg_of(block_e block, string name);
    int unsigned value = block == RX ? tb_rx_reg(name) : tb_tx_reg(name);
    if (value == 32'hFFFF_FFFF) $fatal(1, "%s register header lacks %s", block.name(), name);
    return value;
  endfunction

  // ===========================================================================
  // Clock, reset and the two designs
  // ===========================================================================

  localparam realtime PERIOD = 2.604;

  logic         clk = 1'b0;
  logic         rst_n;

  // Shared APB4 bus, one select per block
  logic         psel_rx;
  logic         psel_tx;
  logic         penable;
  logic         pwrite;
  logic [15:0]  paddr;
  logic [31:0]  pwdata;
  logic [3:0]   pstrb;
  logic [2:0]   pprot;
  logic [31:0]  prdata_rx;
  logic [31:0]  prdata_tx;
  logic         pready_rx;
  logic         pready_tx;
  logic         pslverr_rx;
  logic         pslverr_tx;
  logic         irq_rx;
  logic         irq_tx;

  // Transmitter streams
  logic         record_tvalid;
  logic         record_tready;
  logic [127:0] record_tdata;
  logic         request_tvalid;
  logic         request_tready;
  logic [31:0]  request_tdata;
  logic         dac_tvalid;
  logic         dac_tready;
  logic [31:0]  dac_tdata;
  logic [0:0]   dac_tuser;

  // Receiver streams
  logic         adc_tvalid;
  logic         adc_tready;
  logic [31:0]  adc_tdata;
  logic [0:0]   adc_tuser;
  logic         soft_tvalid;
  logic         soft_tready;
  logic [63:0]  soft_tdata;

  always #(PERIOD / 2) clk = ~clk;

  gdc_tx_top u_tx (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(record_tvalid),
    .s_axis_tready(record_tready),
    .s_axis_tdata (record_tdata),
    .m_req_tvalid (request_tvalid),
    .m_req_tready (request_tready),
    .m_req_tdata  (request_tdata),
    .m_axis_tvalid(dac_tvalid),
    .m_axis_tready(dac_tready),
    .m_axis_tdata (dac_tdata),
    .m_axis_tuser (dac_tuser),
    .psel         (psel_tx),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .prdata       (prdata_tx),
    .pready       (pready_tx),
    .pslverr      (pslverr_tx),
    .irq          (irq_tx)
  );

  gdc_top u_rx (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(adc_tvalid),
    .s_axis_tready(adc_tready),
    .s_axis_tdata (adc_tdata),
    .s_axis_tuser (adc_tuser),
    .m_axis_tvalid(soft_tvalid),
    .m_axis_tready(soft_tready),
    .m_axis_tdata (soft_tdata),
    .psel         (psel_rx),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .prdata       (prdata_rx),
    .pready       (pready_rx),
    .pslverr      (pslverr_rx),
    .irq          (irq_rx)
  );

  // ===========================================================================
  // Watchdog and errors
  // ===========================================================================

  string           test_name;
  int              seed;
  longint unsigned cycles;
  longint unsigned cycle_limit = 64'd2_000_000;
  int              errors;
  int              shown_errors = 40;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > cycle_limit) $fatal(1, "TEST FAILED %s: watchdog after %0d clocks", test_name, cycles);
  end

  // Errors are counted and the run goes on, so that one run shows every kind
  function automatic void fail(string message);
    if (errors < shown_errors) $display("ERROR at clock %0d: %s", cycles, message);
    errors++;
  endfunction

  // ===========================================================================
  // Vectors
  // ===========================================================================

  typedef struct {
    int channel;
    int modulation;
    int subband;
    int bin_offset;
    int fine_freq;
    int baud;
    int profile;
    int halfbands;
    int tx_rate_step;
    int rx_rate_step;
    int gain;
  } channel_t;

  int       config_value[string];
  int       tx_pulse[$];
  int       tx_profiles[$];
  int       tx_coef[$];
  int       rx_coef[$];
  int       rx_profiles[$];
  channel_t plan[$];

  // Records of the receiver model fed with the transmitter model's output
  longint unsigned modelled[int][$];

  function automatic string vector_path(string file);
    string directory;
    if (!$value$plusargs("vectors=%s", directory)) directory = "build/tx_loopback/vectors";
    return {directory, "/", test_name, "/", file};
  endfunction

  function automatic int cfg(string key);
    if (!config_value.exists(key)) $fatal(1, "config.txt lacks %s", key);
    return config_value[key];
  endfunction

  task automatic read_list(string file, ref int values[$], input int size);
    int fd;
    int value;
    values.delete();
    fd = $fopen(vector_path(file), "r");
    if (fd == 0) $fatal(1, "cannot open %s", vector_path(file));
    while ($fscanf(fd, "%d", value) == 1) values.push_back(value);
    $fclose(fd);
    if (values.size() != size) $fatal(1, "%s holds %0d values, not %0d", file, values.size(), size);
  endtask

  task automatic read_vectors();
    int       fd;
    string    key;
    int       value;
    channel_t item;

    fd = $fopen(vector_path("config.txt"), "r");
    if (fd == 0) $fatal(1, "cannot open %s", vector_path("config.txt"));
    while ($fscanf(fd, "%s %d", key, value) == 2) config_value[key] = value;
    $fclose(fd);
    if (cfg("subbands") != SUBBANDS || cfg("channels") != CHANNELS)
      $fatal(1, "vectors are for %0d sub-bands and %0d channels, the build has %0d and %0d",
             cfg("subbands"), cfg("channels"), SUBBANDS, CHANNELS);

    read_list("tx_pulse.txt", tx_pulse, PULSE_ENTRIES);
    read_list("tx_profiles.txt", tx_profiles, PROFILE_ENTRIES);
    read_list("tx_coef.txt", tx_coef, PFB_TAPS);
    read_list("rx_coef.txt", rx_coef, PFB_TAPS);
    read_list("rx_profiles.txt", rx_profiles, PROFILE_ENTRIES);

    fd = $fopen(vector_path("channels.txt"), "r");
    if (fd == 0) $fatal(1, "cannot open %s", vector_path("channels.txt"));
    while ($fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d", item.channel, item.modulation, item.subband,
                   item.bin_offset, item.fine_freq, item.baud, item.profile, item.halfbands,
                   item.tx_rate_step, item.rx_rate_step, item.gain) == 11) plan.push_back(item);
    $fclose(fd);
    if (plan.size() == 0) $fatal(1, "channels.txt holds no channel");

    fd = $fopen(vector_path("records.txt"), "r");
    if (fd == 0) $fatal(1, "cannot open %s", vector_path("records.txt"));
    begin
      int              channel;
      int              index;
      longint unsigned word;
      while ($fscanf(fd, "%d %d %h", channel, index, word) == 3) modelled[channel].push_back(word);
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Symbols
  // ===========================================================================

  // The hash of the transmitter testbench, so that every block follows from
  // the seed, the channel and the sequence number alone
  function automatic int unsigned mix32(int unsigned value);
    int unsigned h = value;
    h = h ^ (h >> 16);
    h = h * 32'h85EB_CA6B;
    h = h ^ (h >> 13);
    h = h * 32'hC2B2_AE35;
    h = h ^ (h >> 16);
    return h;
  endfunction

  function automatic int unsigned block_part(int unsigned key_seed, int channel, int sequence_number,
                                             int part);
    int unsigned key = 32'(channel) * 32'h9E37_79B1 + 32'(sequence_number) * 32'h7FEB_352D + 32'(part);
    return mix32(key_seed ^ mix32(key));
  endfunction

  function automatic logic [47:0] block_symbols(int channel, int sequence_number);
    logic [31:0] low  = block_part(cfg("seed"), channel, sequence_number, 1);
    logic [31:0] high = block_part(cfg("seed"), channel, sequence_number, 2);
    return {high[15:0], low};
  endfunction

  // Symbol k of the burst, in block k / 16 as the symbol records carry it
  function automatic int symbol_value(int channel, int k);
    logic [47:0] block = block_symbols(channel, k / 16);
    return int'(block[3 * (k % 16) +: 3]);
  endfunction

  // ===========================================================================
  // Host: requests in, symbol records out
  // ===========================================================================

  typedef struct {
    int              channel;
    int              generation;
    int              sequence_number;
    longint unsigned due;
  } pending_t;

  bit          host_on;
  bit          record_taken;
  pending_t    pending[$];
  int          requests_taken;
  int          records_taken;
  int          next_request[int];

  function automatic void take_request(logic [31:0] word);
    pending_t entry;
    entry.channel         = int'(tb_tx_request_field(word, "CHANNEL"));
    entry.generation      = int'(tb_tx_request_field(word, "GENERATION"));
    entry.sequence_number = int'(tb_tx_request_field(word, "SEQUENCE"));
    entry.due             = cycles + 64'($urandom_range(cfg("host_delay")));
    requests_taken++;

    // One burst per channel, so the requests of a channel count up from 0
    if (!next_request.exists(entry.channel)) begin
      fail($sformatf("request of channel %0d, which the plan does not hold", entry.channel));
      return;
    end
    if (entry.sequence_number != next_request[entry.channel])
      fail($sformatf("channel %0d requested block %0d, expected %0d", entry.channel, entry.sequence_number,
                     next_request[entry.channel]));
    next_request[entry.channel] = entry.sequence_number + 1;
    pending.push_back(entry);
  endfunction

  always @(posedge clk) begin
    if (rst_n && request_tvalid && request_tready) take_request(request_tdata);
    if (rst_n && record_tvalid && record_tready) begin
      records_taken++;
      record_taken = 1'b1;
    end
  end

  // Inputs change on the falling edge. A record leaves once its delay has
  // passed, oldest due first, and is held until the transmitter takes it.
  always @(negedge clk) begin
    if (host_on) begin
      request_tready <= 1'b1;
      if (!record_tvalid || record_taken) begin
        int pick;
        pick = -1;
        record_taken = 1'b0;
        record_tvalid <= 1'b0;
        foreach (pending[i]) begin
          if (pending[i].due <= cycles && (pick < 0 || pending[i].due < pending[pick].due)) pick = i;
        end
        if (pick >= 0) begin
          record_tvalid <= 1'b1;
          record_tdata  <= {tb_tx_record_word(1, 0, 0, pending[pick].sequence_number, pending[pick].generation,
                                              pending[pick].channel),
                            tb_tx_record_word(0, 64'(block_symbols(pending[pick].channel,
                                                                   pending[pick].sequence_number)),
                                              0, pending[pick].sequence_number, pending[pick].generation,
                                              pending[pick].channel)};
          pending.delete(pick);
        end
      end
    end
  end

  // ===========================================================================
  // DAC and ADC
  // ===========================================================================

  // The DAC takes one sample 7 and 8 clocks apart in turn, and the ADC hands
  // it to the receiver one clock later
  bit          dac_on;
  int          dac_gap;
  bit          dac_long;
  bit          dac_started;
  int          samples_passed;
  int          missed_pulls;
  int          clipped_samples;
  logic        adc_load;
  logic [31:0] adc_word;
  logic        adc_clip;

  always @(negedge clk) begin
    dac_tready <= 1'b0;
    if (dac_on) begin
      if (dac_gap > 1) begin
        dac_gap <= dac_gap - 1;
      end else begin
        dac_tready <= 1'b1;
        dac_gap    <= dac_long ? 8 : 7;
        dac_long   <= !dac_long;
      end
    end
  end

  // A pull that finds no sample once the stream has begun is an error, and
  // the ADC then sends zero so that the receiver keeps its time base
  always @(posedge clk) begin
    adc_load <= 1'b0;
    if (rst_n && dac_on && dac_tready) begin
      if (dac_tvalid) begin
        adc_load    <= 1'b1;
        adc_word    <= dac_tdata;
        adc_clip    <= dac_tuser[0];
        dac_started <= 1'b1;
        samples_passed++;
        if (dac_tuser[0]) clipped_samples++;
      end else if (dac_started) begin
        adc_load <= 1'b1;
        adc_word <= '0;
        adc_clip <= 1'b0;
        missed_pulls++;
        fail($sformatf("no sample for the pull after sample %0d", samples_passed - 1));
      end
    end
  end

  always @(negedge clk) begin
    adc_tvalid <= adc_load;
    adc_tdata  <= adc_word;
    adc_tuser  <= adc_clip;
  end

  // ===========================================================================
  // Record consumer
  // ===========================================================================

  typedef struct {
    int  soft_i;
    int  soft_q;
    bit  timing_lock;
    bit  carrier_lock;
  } soft_t;

  soft_t           received[int][$];
  int              lock_index[int];
  longint unsigned lock_clock[int];
  int              flag_drops[int];
  int              model_errors[int];
  int              overloaded[int];
  bit              consumer_on;
  int              dump_file;

  function automatic int signed16(int unsigned value);
    return int'(value << 16) >>> 16;
  endfunction

  function automatic void take_record(longint unsigned word);
    int    channel  = int'(tb_rx_record_field(word, "CHANNEL"));
    int    sequence_number = int'(tb_rx_record_field(word, "SEQUENCE"));
    int    count;
    soft_t item;

    if (!received.exists(channel)) begin
      fail($sformatf("record of channel %0d, which the plan does not hold", channel));
      return;
    end
    count = received[channel].size();

    // Records of a channel leave in sequence order from 0 at the restart
    if (sequence_number != count % SEQUENCE_MODULO)
      fail($sformatf("channel %0d record %0d carries sequence %0d", channel, count, sequence_number));
    if (tb_rx_record_field(word, "RESTART") != (count == 0 ? 1 : 0))
      fail($sformatf("channel %0d record %0d has restart %0d", channel, count,
                     tb_rx_record_field(word, "RESTART")));
    if (tb_rx_record_field(word, "OVERLOAD") != 0) overloaded[channel]++;

    // Bit for bit against the models in a chain
    if (!modelled.exists(channel) || count >= modelled[channel].size()) begin
      if (model_errors[channel]++ == 0)
        fail($sformatf("channel %0d record %0d lies beyond the modelled records", channel, count));
    end else if (word != modelled[channel][count]) begin
      if (model_errors[channel]++ < 4)
        fail($sformatf("channel %0d record %0d is 0x%016h, the models give 0x%016h", channel, count, word,
                       modelled[channel][count]));
    end

    item.soft_i       = signed16(tb_rx_record_field(word, "SOFT_I"));
    item.soft_q       = signed16(tb_rx_record_field(word, "SOFT_Q"));
    item.timing_lock  = tb_rx_record_field(word, "TIMING_LOCK") != 0;
    item.carrier_lock = tb_rx_record_field(word, "CARRIER_LOCK") != 0;
    received[channel].push_back(item);
    if (dump_file != 0)
      $fwrite(dump_file, "%0d %0d %0d %0d %0d %0d\n", channel, count, item.soft_i, item.soft_q, item.timing_lock,
              item.carrier_lock);

    if (lock_index[channel] < 0 && item.timing_lock && item.carrier_lock) begin
      lock_index[channel] = count;
      lock_clock[channel] = cycles;
    end else if (lock_index[channel] >= 0 && !(item.timing_lock && item.carrier_lock)) begin
      if (flag_drops[channel] == 0)
        fail($sformatf("channel %0d record %0d lost lock (timing %0d carrier %0d) after locking at record %0d",
                       channel, count, item.timing_lock, item.carrier_lock, lock_index[channel]));
      flag_drops[channel]++;
    end
  endfunction

  always @(negedge clk) soft_tready <= consumer_on;

  always @(posedge clk) begin
    if (rst_n && soft_tvalid && soft_tready) take_record(soft_tdata);
  end

  // First record from which both flags stay set to the last record
  function automatic int settled_lock(int channel);
    int settled = -1;
    for (int n = 0; n < received[channel].size(); n++) begin
      if (!(received[channel][n].timing_lock && received[channel][n].carrier_lock)) settled = -1;
      else if (settled < 0) settled = n;
    end
    return settled;
  endfunction

  function automatic int symbols_after_lock(int channel);
    return lock_index[channel] < 0 ? 0 : received[channel].size() - lock_index[channel];
  endfunction

  // ===========================================================================
  // APB4 driver
  // ===========================================================================

  localparam int APB_TIMEOUT  = 4096 + 16;
  localparam int RESET_CLOCKS = 16;

  // Every sequence step runs just after a falling edge, once the free-running
  // drivers of that edge have updated, so the two never race
  task automatic tick();
    @(negedge clk);
    #(PERIOD / 8);
  endtask

  task automatic apb(block_e block, bit write, int unsigned address, int unsigned data,
                     output int unsigned rdata, output bit error);
    int waited = 0;
    psel_rx = block == RX;
    psel_tx = block == TX;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 16'(address);
    pwdata  = data;
    pstrb   = 4'hF;
    pprot   = 3'b000;
    tick();
    penable = 1'b1;
    while (!(block == RX ? pready_rx : pready_tx)) begin
      tick();
      waited++;
      if (waited > APB_TIMEOUT)
        $fatal(1, "TEST FAILED %s: %s APB transfer to 0x%04h not completed", test_name, block.name(), address);
    end
    rdata = block == RX ? prdata_rx : prdata_tx;
    error = block == RX ? pslverr_rx : pslverr_tx;
    tick();
    psel_rx = 1'b0;
    psel_tx = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(block_e block, string name, int unsigned data);
    int unsigned rdata;
    bit          error;
    apb(block, 1'b1, reg_of(block, name), data, rdata, error);
    if (error) fail($sformatf("%s write of 0x%08h to %s completed with PSLVERR", block.name(), data, name));
  endtask

  task automatic read_reg(block_e block, string name, output int unsigned data);
    bit error;
    apb(block, 1'b0, reg_of(block, name), 0, data, error);
    if (error) fail($sformatf("%s read of %s completed with PSLVERR", block.name(), name));
  endtask

  task automatic expect_reg(block_e block, string name, int unsigned expected, int unsigned mask = '1);
    int unsigned data;
    read_reg(block, name, data);
    if ((data & mask) != (expected & mask))
      fail($sformatf("%s %s read 0x%08h, expected 0x%08h (mask 0x%08h)", block.name(), name, data, expected,
                     mask));
  endtask

  // ===========================================================================
  // Firmware
  // ===========================================================================

  // The transmitter reads a table entry back sign-extended, the receiver
  // with 0 in the bits above the field
  task automatic load_table(block_e block, string index, string data, int values[$], int probe);
    int unsigned mask = reg_of(block, {data, "_MASK"});
    int unsigned sign = (mask + 1) >> 1;
    int unsigned field = values[probe] & mask;
    write_reg(block, index, 0);
    foreach (values[i]) write_reg(block, data, values[i] & mask);
    write_reg(block, index, probe);
    expect_reg(block, data, block == TX ? (field ^ sign) - sign : field);
  endtask

  task automatic load_tables();
    expect_reg(RX, "ID", reg_of(RX, "ID_VALUE"));
    expect_reg(TX, "ID", reg_of(TX, "ID_VALUE"));

    load_table(RX, "PFB_COEF_INDEX", "PFB_COEF_DATA", rx_coef, 1537);
    load_table(RX, "PROFILE_INDEX", "PROFILE_DATA", rx_profiles, 3 * 128 + 64);
    load_table(TX, "PFB_COEF_INDEX", "PFB_COEF_DATA", tx_coef, 1537);
    load_table(TX, "PROFILE_INDEX", "PROFILE_DATA", tx_profiles, 3 * 128 + 64);
    load_table(TX, "PULSE_INDEX", "PULSE_DATA", tx_pulse, 256);

    write_reg(TX, "OUT_SCALE", cfg("out_scale"));
    expect_reg(TX, "OUT_SCALE", cfg("out_scale"));
  endtask

  function automatic int unsigned rx_word(channel_t item, int word);
    return tb_rx_chan_word(word, 1, item.modulation, item.subband, item.bin_offset, item.fine_freq,
                           item.profile, item.halfbands, item.rx_rate_step);
  endfunction

  function automatic int unsigned tx_word(channel_t item, int word);
    return tb_tx_chan_word(word, 1, item.modulation, item.subband, item.bin_offset, item.fine_freq,
                           item.profile, item.gain, item.tx_rate_step);
  endfunction

  task automatic write_plan();
    foreach (plan[i]) begin
      write_reg(RX, "CHAN_INDEX", plan[i].channel);
      write_reg(TX, "CHAN_INDEX", plan[i].channel);
      for (int word = 0; word < 3; word++) begin
        write_reg(RX, $sformatf("CHAN_DATA%0d", word), rx_word(plan[i], word));
        write_reg(TX, $sformatf("CHAN_DATA%0d", word), tx_word(plan[i], word));
      end
    end
    foreach (plan[i]) begin
      write_reg(RX, "CHAN_INDEX", plan[i].channel);
      write_reg(TX, "CHAN_INDEX", plan[i].channel);
      for (int word = 0; word < 3; word++) begin
        expect_reg(RX, $sformatf("CHAN_DATA%0d", word), rx_word(plan[i], word));
        expect_reg(TX, $sformatf("CHAN_DATA%0d", word), tx_word(plan[i], word));
      end
    end
  endtask

  // With RUN at 0 a commit is applied as soon as its build completes
  task automatic commit(block_e block);
    int unsigned data;
    int          reads = 0;
    write_reg(block, "COMMIT", reg_of(block, "COMMIT_START_MASK"));
    do begin
      read_reg(block, "COMMIT", data);
      reads++;
    end while ((data & reg_of(block, "COMMIT_PENDING_MASK")) != 0 && reads < 10_000);
    if (data != reg_of(block, "COMMIT_APPLIED_MASK")) begin
      int unsigned status;
      read_reg(block, "COMMIT_STATUS", status);
      $fatal(1, "TEST FAILED %s: %s COMMIT 0x%08h COMMIT_STATUS 0x%08h after the commit", test_name,
             block.name(), data, status);
    end
    read_reg(block, "EVENT_DATA", data);
    if (data >> reg_of(block, "EVENT_KIND_SHIFT") != reg_of(block, "EVENT_COMMIT_APPLIED"))
      fail($sformatf("%s event 0x%08h after the commit is not commit applied", block.name(), data));
    write_reg(block, "IRQ_STATUS", '1);
  endtask

  // ===========================================================================
  // Decisions
  // ===========================================================================

  localparam int MOD_BPSK    = 0;
  localparam int MOD_QPSK    = 1;
  localparam int MOD_8PSK    = 2;
  localparam int MOD_PI4QPSK = 3;
  localparam int MOD_DQPSK   = 4;

  // Point of octant o on a circle of radius 32767
  localparam int POINT_RE[8] = '{32767, 23170, 0, -23170, -32767, -23170, 0, 23170};
  localparam int POINT_IM[8] = '{0, 23170, 32767, 23170, 0, -23170, -32767, -23170};

  // Symbol value to octant (absolute modes) or octant step (differential modes)
  localparam int QPSK_OCTANT[4] = '{1, 3, 7, 5};
  localparam int PI4_STEP[4]    = '{1, 3, 7, 5};
  localparam int DQPSK_STEP[4]  = '{0, 2, 6, 4};

  function automatic string mod_name(int modulation);
    case (modulation)
      MOD_BPSK:    return "BPSK";
      MOD_QPSK:    return "QPSK";
      MOD_8PSK:    return "8PSK";
      MOD_PI4QPSK: return "pi/4-QPSK";
      MOD_DQPSK:   return "DQPSK";
      default:     return "unknown";
    endcase
  endfunction

  function automatic bit differential(int modulation);
    return modulation == MOD_PI4QPSK || modulation == MOD_DQPSK;
  endfunction

  // Octants a decision may take: 0 and 4 for BPSK, the odd ones for the
  // QPSK modes (the differential products lie there too), all for 8PSK
  function automatic int nearest_octant(int modulation, int re, int im);
    int     best = -1;
    longint best_score;
    for (int o = 0; o < 8; o++) begin
      longint score;
      if (modulation == MOD_BPSK && o % 4 != 0) continue;
      if (modulation != MOD_BPSK && modulation != MOD_8PSK && o % 2 == 0) continue;
      score = longint'(re) * POINT_RE[o] + longint'(im) * POINT_IM[o];
      if (best < 0 || score > best_score) begin
        best       = o;
        best_score = score;
      end
    end
    return best;
  endfunction

  // Octant or step that the transmitter makes of a symbol value
  function automatic int tx_octant(int modulation, int value);
    case (modulation)
      MOD_BPSK:    return 4 * (value & 1);
      MOD_QPSK:    return QPSK_OCTANT[value & 3];
      MOD_8PSK: begin
        // o ^ (o >> 1) == v
        for (int o = 0; o < 8; o++) if ((o ^ (o >> 1)) == (value & 7)) return o;
        return -1;
      end
      MOD_PI4QPSK: return PI4_STEP[value & 3];
      default:     return DQPSK_STEP[value & 3];
    endcase
  endfunction

  // Symbol value of a received octant, the inverse of tx_octant. The DQPSK
  // product is the step turned by 45 degrees.
  function automatic int rx_value(int modulation, int octant);
    int step = modulation == MOD_DQPSK ? (octant + 7) % 8 : octant;
    for (int value = 0; value < 8; value++) begin
      if (modulation == MOD_BPSK && value > 1) break;
      if (modulation != MOD_8PSK && value > 3) break;
      if (tx_octant(modulation, value) == step) return value;
    end
    return -1;
  endfunction

  function automatic int value_bits(int modulation);
    return modulation == MOD_BPSK ? 1 : modulation == MOD_8PSK ? 3 : 2;
  endfunction

  function automatic int rotations(int modulation);
    return differential(modulation) ? 1 : 1 << value_bits(modulation);
  endfunction

  // ===========================================================================
  // Alignment and symbol errors
  // ===========================================================================

  localparam int ALIGN_SYMBOLS = 64;
  localparam int OFFSET_RANGE  = 4096;

  typedef struct {
    int  lock_time;
    int  offset;
    int  rotation;
    int  compared;
    int  symbol_errors;
    int  bit_errors;
    int  agreed;
    int  second_best;
    real evm;
  } result_t;

  // Record n of the channel carries symbol n + offset of the burst, turned by
  // rotation point spacings
  function automatic result_t analyse(channel_t item);
    result_t result;
    int      channel = item.channel;
    int      first = lock_index[channel];
    int      last = received[channel].size();
    int      spacing = 8 / rotations(item.modulation);
    int      bits = value_bits(item.modulation);
    int      octant[$];
    int      sent[$];
    int      decode[8][8];
    int      window;

    result.lock_time     = first;
    result.offset        = 0;
    result.rotation      = 0;
    result.compared      = 0;
    result.symbol_errors = 0;
    result.bit_errors    = 0;
    result.agreed       = -1;
    result.second_best   = -1;
    result.evm           = 0.0;
    if (first < 0) return result;

    for (int n = first; n < last; n++)
      octant.push_back(nearest_octant(item.modulation, received[channel][n].soft_i, received[channel][n].soft_q));
    for (int k = 0; k < last + OFFSET_RANGE; k++) sent.push_back(symbol_value(channel, k) & ((1 << bits) - 1));

    for (int rotation = 0; rotation < 8; rotation++)
      for (int o = 0; o < 8; o++) decode[rotation][o] = rx_value(item.modulation, (o + 8 - rotation * spacing) % 8);

    // Every offset that keeps the first records on symbols of the burst, and
    // every rotation, over the first records after the lock
    window = octant.size() < ALIGN_SYMBOLS ? octant.size() : ALIGN_SYMBOLS;
    for (int offset = -first; offset < OFFSET_RANGE; offset++) begin
      for (int rotation = 0; rotation < rotations(item.modulation); rotation++) begin
        int agreed = 0;
        for (int n = 0; n < window; n++) begin
          if (decode[rotation][octant[n]] == sent[first + n + offset]) agreed++;
        end
        if (agreed > result.agreed) begin
          result.second_best = result.agreed;
          result.agreed     = agreed;
          result.offset      = offset;
          result.rotation    = rotation;
        end else if (agreed > result.second_best) begin
          result.second_best = agreed;
        end
      end
    end

    // Error vector against the decided point at the mean magnitude
    begin
      real magnitude = 0.0;
      real power = 0.0;
      foreach (octant[n]) magnitude += $sqrt(real'(received[channel][first + n].soft_i) ** 2
                                             + real'(received[channel][first + n].soft_q) ** 2);
      magnitude /= octant.size();
      foreach (octant[n]) begin
        real re = received[channel][first + n].soft_i - magnitude * POINT_RE[octant[n]] / 32767.0;
        real im = received[channel][first + n].soft_q - magnitude * POINT_IM[octant[n]] / 32767.0;
        power += re * re + im * im;
      end
      if (magnitude > 0.0) result.evm = 100.0 * $sqrt(power / octant.size()) / magnitude;
    end

    // Every symbol from the lock on, with that one alignment
    foreach (octant[n]) begin
      int value = decode[result.rotation][octant[n]];
      int wanted = sent[first + n + result.offset];
      result.compared++;
      if (value != wanted) begin
        result.symbol_errors++;
        result.bit_errors += $countones(value ^ wanted);
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  function automatic bit all_done();
    foreach (plan[i]) if (symbols_after_lock(plan[i].channel) < cfg("min_symbols")) return 1'b0;
    return 1'b1;
  endfunction

  task automatic start_run();
    foreach (plan[i]) begin
      received[plan[i].channel]     = {};
      lock_index[plan[i].channel]   = -1;
      lock_clock[plan[i].channel]   = 0;
      flag_drops[plan[i].channel]   = 0;
      model_errors[plan[i].channel] = 0;
      overloaded[plan[i].channel]   = 0;
      next_request[plan[i].channel] = 0;
    end
    consumer_on = 1'b1;
    host_on     = 1'b1;

    // The receiver runs first, so that its sample 0 is the transmitter's sample 0
    write_reg(RX, "CTRL", reg_of(RX, "CTRL_RUN_MASK"));
    write_reg(TX, "CTRL", reg_of(TX, "CTRL_RUN_MASK"));
    dac_on = 1'b1;
  endtask

  task automatic wait_for_symbols();
    longint unsigned frame_clocks = 0;
    int              frame = 0;
    while (!all_done() && frame < cfg("max_frames")) begin
      tick();
      if (++frame_clocks == FRAME_CLOCKS) begin
        string line = "";
        frame_clocks = 0;
        frame++;
        foreach (plan[i])
          line = {line, $sformatf(" %0d:%0d/%0d", plan[i].channel, received[plan[i].channel].size(),
                                  symbols_after_lock(plan[i].channel))};
        $display("frame %0d at clock %0d, records/after lock%s", frame, cycles, line);
        $fflush();
      end
    end
  endtask

  task automatic final_checks();
    int unsigned data;
    string       rx_counters[$] = '{"INPUT_OVERFLOW_COUNT", "RECORD_DROP_COUNT", "SUBBAND_OVERRUN_COUNT"};
    string       tx_counters[$] = '{"RECORD_DROP_COUNT", "UNDERRUN_COUNT", "SUBBAND_OVERRUN_COUNT", "CLIP_COUNT",
                                    "UNDERFLOW_COUNT"};

    // Counters that a clean loopback leaves at 0
    foreach (rx_counters[i]) expect_reg(RX, rx_counters[i], 0);
    foreach (tx_counters[i]) expect_reg(TX, tx_counters[i], 0);
    if (missed_pulls != 0) fail($sformatf("%0d DAC pulls found no sample", missed_pulls));
    $display("samples %0d through the DAC, %0d clipped, requests %0d, records %0d", samples_passed,
             clipped_samples, requests_taken, records_taken);

    // Both lock bits in STATUS, and the transmitter's burst running
    foreach (plan[i]) begin
      int unsigned wanted = reg_of(RX, "STATUS_DATA0_TIMING_LOCK_MASK") | reg_of(RX, "STATUS_DATA0_CARRIER_LOCK_MASK");
      write_reg(RX, "STATUS_INDEX", plan[i].channel);
      read_reg(RX, "STATUS_DATA0", data);
      if ((data & wanted) != wanted)
        fail($sformatf("receiver channel %0d STATUS_DATA0 0x%08h lacks a lock bit", plan[i].channel, data));
      write_reg(TX, "STATUS_INDEX", plan[i].channel);
      read_reg(TX, "STATUS_DATA0", data);
      if ((data & reg_of(TX, "STATUS_DATA0_RUNNING_MASK")) == 0)
        fail($sformatf("transmitter channel %0d STATUS_DATA0 0x%08h shows no burst running", plan[i].channel,
                       data));
    end
  endtask

  // One line per channel, in key=value pairs for scripts
  task automatic report();
    foreach (plan[i]) begin
      channel_t item = plan[i];
      result_t  result = analyse(item);
      $display("LOOPBACK channel=%0d mod=%s baud=%0d subband=%0d bin_offset=%0d halfbands=%0d records=%0d model_errors=%0d lock=%0d lock_burst=%0d settled=%0d lock_clock=%0d offset=%0d rotation=%0d symbols=%0d symbol_errors=%0d bit_errors=%0d evm=%0.2f align=%0d/%0d second=%0d drops=%0d overload=%0d",
               item.channel, mod_name(item.modulation), item.baud, item.subband, item.bin_offset,
               item.halfbands, received[item.channel].size(), model_errors[item.channel], result.lock_time,
               result.lock_time + result.offset, settled_lock(item.channel), lock_clock[item.channel],
               result.offset, result.rotation, result.compared, result.symbol_errors, result.bit_errors,
               result.evm, result.agreed, ALIGN_SYMBOLS, result.second_best, flag_drops[item.channel],
               overloaded[item.channel]);
      if (result.lock_time < 0)
        fail($sformatf("channel %0d (%s) never set both lock flags in %0d records", item.channel,
                       mod_name(item.modulation), received[item.channel].size()));
      else if (result.compared < cfg("min_symbols"))
        fail($sformatf("channel %0d (%s) has %0d symbols after lock, %0d wanted", item.channel,
                       mod_name(item.modulation), result.compared, cfg("min_symbols")));
      if (result.symbol_errors != 0)
        fail($sformatf("channel %0d (%s) %0d symbol errors in %0d symbols after lock (offset %0d rotation %0d)",
                       item.channel, mod_name(item.modulation), result.symbol_errors, result.compared,
                       result.offset, result.rotation));
    end
  endtask

  // ===========================================================================
  // Protocol assertions
  // ===========================================================================

  property every_sample_taken;
    @(posedge clk) disable iff (!rst_n)
    adc_tvalid |-> adc_tready;
  endproperty

  property stable_sample;
    @(posedge clk) disable iff (!rst_n)
    dac_tvalid && !dac_tready |=> dac_tvalid && $stable(dac_tdata) && $stable(dac_tuser);
  endproperty

  property stable_request;
    @(posedge clk) disable iff (!rst_n)
    request_tvalid && !request_tready |=> request_tvalid && $stable(request_tdata);
  endproperty

  property stable_soft;
    @(posedge clk) disable iff (!rst_n)
    soft_tvalid && !soft_tready |=> soft_tvalid && $stable(soft_tdata);
  endproperty

  assert property (every_sample_taken) else fail("the receiver refused an input sample");
  assert property (stable_sample) else fail("sample changed or withdrawn before its transfer");
  assert property (stable_request) else fail("request changed or withdrawn before its transfer");
  assert property (stable_soft) else fail("record changed or withdrawn before its transfer");

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "loopback_all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("shown_errors=%d", shown_errors));
    void'($urandom(seed));

    rst_n          = 1'b0;
    psel_rx        = 1'b0;
    psel_tx        = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    pprot          = '0;
    record_tvalid  = 1'b0;
    record_tdata   = '0;
    request_tready = 1'b0;
    dac_tready     = 1'b0;
    adc_tvalid     = 1'b0;
    adc_tdata      = '0;
    adc_tuser      = '0;
    soft_tready    = 1'b0;
    adc_load       = 1'b0;

    read_vectors();
    begin
      string dump_path;
      if ($value$plusargs("dump=%s", dump_path)) dump_file = $fopen(dump_path, "w");
    end
    $display("%s build, %0d channels, at least %0d symbols after lock in at most %0d frames",
             cfg("reduced") != 0 ? "reduced" : "full", plan.size(), cfg("min_symbols"), cfg("max_frames"));
    cycle_limit = 64'd4_000_000 + 64'(cfg("max_frames")) * FRAME_CLOCKS;

    tick();
    repeat (RESET_CLOCKS) tick();
    rst_n = 1'b1;
    tick();

    load_tables();
    write_plan();
    commit(RX);
    commit(TX);
    $display("tables and plan loaded at clock %0d", cycles);
    $fflush();

    start_run();
    wait_for_symbols();
    final_checks();
    report();

    if (errors == 0) $display("TEST PASSED %s after %0d clocks", test_name, cycles);
    else $fatal(1, "TEST FAILED %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
