// =============================================================================
// tb_tx_modulator.sv : transmit modulator testbench
// =============================================================================

module tb_tx_modulator;

  import gdc_pkg::*;
  import gdc_tx_pkg::*;

  localparam int WATCHDOG_CLOCKS  = 200000;
  localparam int POINTS           = TX_JOB_POINTS;
  localparam int JOB_CLOCKS       = TX_JOB_SAMPLES * TX_PULSE_SPAN / TX_MOD_LANES;
  localparam int ACCESS_CLOCKS    = 8;
  localparam int RETIRE_LATENCY   = 26;
  localparam int POINT_LATENCY    = 84;
  localparam int SYMBOLS_W        = $clog2(TX_JOB_SAMPLES + 1);

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  gdc_tx_fetch_if fetch (.clk(clk));
  gdc_stream_if #(.W(TX_MOD_W), .INDEX_W(7), .TAG_W(TX_CHAN_TAG_W)) out (.clk(clk));
  gdc_tx_retire_if retire (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PULSE_INDEX_W), .DATA_W(32)) pulse (.clk(clk));
  gdc_event_if event_out (.clk(clk));

  logic                 underrun_valid;
  logic [SYMBOLS_W-1:0] underrun_symbols;

  gdc_tx_modulator dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .fetch            (fetch.sink),
    .out              (out.source),
    .retire           (retire.source),
    .pulse            (pulse.completer),
    .event_out        (event_out.source),
    .underrun_valid   (underrun_valid),
    .underrun_symbols (underrun_symbols)
  );

  // ===========================================================================
  // Vectors
  // ===========================================================================

  typedef struct {
    tx_job_desc_t              desc;
    int                        base;
    int                        present;
    int                        ends;
    logic [TX_BLOCK_BITS-1:0]  words [TX_FETCH_BLOCKS];
    int                        gap;
    int                        truncate;
  } job_t;

  typedef struct {
    int channel;
    int advance;
    int running;
    int underruns;
    int start_frame;
  } retire_t;

  typedef struct {
    int kind;
    int info;
  } event_entry_t;

  typedef struct {
    tx_chan_tag_t tag;
    int           re [POINTS];
    int           im [POINTS];
  } block_t;

  string        test_name;
  int           reset_clocks;
  string        vector_dir;
  int           seed;
  int           access_mode;
  int           reset_job;
  int           reset_delay;
  int           pulse_table [TX_PULSE_TAPS];
  job_t         jobs [$];
  block_t       blocks [$];
  retire_t      retires [$];
  event_entry_t events [$];
  int           symbol_counts [$];

  task automatic read_vectors();
    int file;
    int count;
    int fields [14];
    file = $fopen({vector_dir, "/", test_name, ".stim"}, "r");
    if (file == 0) $fatal(1, "cannot open stimulus for %s", test_name);
    void'($fscanf(file, "%d %d %d", access_mode, reset_job, reset_delay));
    for (int entry = 0; entry < TX_PULSE_TAPS; entry++) begin
      void'($fscanf(file, "%d", pulse_table[entry]));
    end
    void'($fscanf(file, "%d", count));
    for (int number = 0; number < count; number++) begin
      job_t job;
      for (int field = 0; field < 14; field++) begin
        void'($fscanf(file, "%d", fields[field]));
      end
      for (int entry = 0; entry < TX_FETCH_BLOCKS; entry++) begin
        void'($fscanf(file, "%h", job.words[entry]));
      end
      void'($fscanf(file, "%d %d", job.gap, job.truncate));
      job.desc            = '0;
      job.desc.channel    = CHANNEL_W'(fields[0]);
      job.desc.frame      = FRAME_NUMBER_W'(fields[1]);
      job.desc.subband    = SUBBAND_W'(fields[2]);
      job.desc.spectrum   = TX_POOL_BUF_W'(fields[3]);
      job.desc.bin_offset = BIN_OFFSET_W'(fields[4]);
      job.desc.profile    = PROFILE_W'(fields[5]);
      job.desc.fine_freq  = FINE_FREQ_W'(fields[6]);
      job.desc.gain       = TX_GAIN_W'(fields[7]);
      job.desc.rate_step  = RATE_STEP_W'(fields[8]);
      job.desc.mod        = mod_e'(fields[9]);
      job.desc.restart    = fields[10][0];
      job.base            = fields[11];
      job.present         = fields[12];
      job.ends            = fields[13];
      jobs.push_back(job);
    end
    $fclose(file);

    file = $fopen({vector_dir, "/", test_name, ".exp"}, "r");
    if (file == 0) $fatal(1, "cannot open expected values for %s", test_name);
    void'($fscanf(file, "%d", count));
    foreach (jobs[number]) begin
      retire_t      report;
      block_t       block;
      event_entry_t entry;
      int           symbols;
      int           event_count;
      if (jobs[number].truncate != 0) continue;
      void'($fscanf(file, "%d %d %d %d %d %d %d", report.channel, report.advance, report.running,
                    report.underruns, report.start_frame, symbols, event_count));
      repeat (event_count) begin
        void'($fscanf(file, "%d %d", entry.kind, entry.info));
        events.push_back(entry);
      end
      for (int point = 0; point < POINTS; point++) begin
        void'($fscanf(file, "%d %d", block.re[point], block.im[point]));
      end
      block.tag = '{spectrum:   jobs[number].desc.spectrum,
                    bin_offset: jobs[number].desc.bin_offset,
                    profile:    jobs[number].desc.profile,
                    frame:      jobs[number].desc.frame,
                    channel:    jobs[number].desc.channel};
      retires.push_back(report);
      blocks.push_back(block);
      if (symbols != 0) symbol_counts.push_back(symbols);
    end
    $fclose(file);
  endtask

  // ===========================================================================
  // Pulse access
  // ===========================================================================

  int errors = 0;

  task automatic pulse_access(input logic write, input int index, input int value,
                              output int rdata);
    int clocks;
    pulse.req   <= 1'b1;
    pulse.write <= write;
    pulse.index <= TX_PULSE_INDEX_W'(index);
    pulse.wdata <= 32'(value);
    clocks = 0;
    do begin
      @(posedge clk);
      clocks++;
    end while (!pulse.done);
    rdata = int'(pulse.rdata);
    pulse.req <= 1'b0;
    if (pulse.error) begin
      $error("pulse access to %0d answered with an error", index);
      errors++;
    end
    if (clocks > ACCESS_CLOCKS) begin
      $error("pulse access to %0d took %0d clocks", index, clocks);
      errors++;
    end
    @(posedge clk);
  endtask

  task automatic load_table();
    int rdata;
    for (int entry = 0; entry < TX_PULSE_TAPS; entry++) begin
      pulse_access(1'b1, entry, pulse_table[entry] & 32'h3FFFF, rdata);
    end
    for (int entry = 0; entry < TX_PULSE_TAPS; entry++) begin
      pulse_access(1'b0, entry, 0, rdata);
      if (rdata != pulse_table[entry]) begin
        $error("PULSE[%0d] reads %0d, written %0d", entry, rdata, pulse_table[entry]);
        errors++;
      end
    end
  endtask

  // Reads and same-value writes while jobs run
  logic jobs_running = 1'b0;

  initial begin
    int rdata;
    int index;
    wait (rst_n === 1'b1);
    wait (jobs_running);
    while (jobs_running && access_mode != 0) begin
      repeat ($urandom_range(6)) @(posedge clk);
      index = $urandom_range(TX_PULSE_TAPS - 1);
      if ($urandom_range(1) == 0) begin
        pulse_access(1'b0, index, 0, rdata);
        if (rdata != pulse_table[index]) begin
          $error("PULSE[%0d] reads %0d during jobs, expected %0d", index, rdata, pulse_table[index]);
          errors++;
        end
      end else begin
        pulse_access(1'b1, index, pulse_table[index] + 32'h40000, rdata);
      end
    end
  end

  // ===========================================================================
  // Output checks
  // ===========================================================================

  int   checked_blocks = 0;
  int   point_count = 0;
  logic ignore_output = 1'b0;
  int   accept_times [$];
  int   accepted = 0;
  int   clock_count = 0;
  int   first_point_latency [$];
  int   retire_latency [$];
  int   pending_accepts [$];
  int   retire_accepts [$];

  always @(negedge clk) clock_count++;

  always @(posedge clk) begin
    if (rst_n && out.valid && !ignore_output) begin
      if (blocks.size() == 0) begin
        $error("unexpected point %0d", out.index);
        errors++;
      end else begin
        if (int'(out.index) != point_count || out.first != (point_count == 0)
            || out.last != (point_count == POINTS - 1)) begin
          $error("block %0d: point %0d has index %0d, first %0b, last %0b", checked_blocks,
                 point_count, out.index, out.first, out.last);
          errors++;
        end
        if (tx_chan_tag_t'(out.tag) != blocks[0].tag) begin
          $error("block %0d: tag %h, expected %h", checked_blocks, out.tag, blocks[0].tag);
          errors++;
        end
        if (int'(out.re) != blocks[0].re[point_count] || int'(out.im) != blocks[0].im[point_count]) begin
          $error("block %0d (channel %0d) point %0d: (%0d, %0d), expected (%0d, %0d)",
                 checked_blocks, blocks[0].tag.channel, point_count, out.re, out.im,
                 blocks[0].re[point_count], blocks[0].im[point_count]);
          errors++;
        end
        if (point_count == 0 && pending_accepts.size() != 0) begin
          first_point_latency.push_back(clock_count - pending_accepts.pop_front());
        end
        point_count++;
        if (point_count == POINTS) begin
          point_count = 0;
          void'(blocks.pop_front());
          checked_blocks++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && retire.valid && !ignore_output) begin
      retire_t want;
      if (retires.size() == 0) begin
        $error("unexpected retire report for channel %0d", retire.channel);
        errors++;
      end else begin
        want = retires.pop_front();
        if (int'(retire.channel) != want.channel || int'(retire.advance) != want.advance
            || int'(retire.running) != want.running || int'(retire.underrun_count) != want.underruns
            || int'(retire.start_frame) != want.start_frame) begin
          $error("retire: channel %0d advance %0d running %0d underruns %0d start %0d, expected %0d %0d %0d %0d %0d",
                 retire.channel, retire.advance, retire.running, retire.underrun_count,
                 retire.start_frame, want.channel, want.advance, want.running, want.underruns,
                 want.start_frame);
          errors++;
        end
        if (retire_accepts.size() != 0) begin
          retire_latency.push_back(clock_count - retire_accepts.pop_front());
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && event_out.valid && !ignore_output) begin
      event_entry_t want;
      if (events.size() == 0) begin
        $error("unexpected event %0d info %h", event_out.entry.kind, event_out.entry.info);
        errors++;
      end else begin
        want = events.pop_front();
        if (int'(event_out.entry.kind) != want.kind || int'(event_out.entry.info) != want.info) begin
          $error("event kind %0d info %h, expected kind %0d info %h", event_out.entry.kind,
                 event_out.entry.info, want.kind, want.info);
          errors++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && underrun_valid && !ignore_output) begin
      if (symbol_counts.size() == 0) begin
        $error("unexpected underrun report of %0d symbols", underrun_symbols);
        errors++;
      end else if (int'(underrun_symbols) != symbol_counts.pop_front()) begin
        $error("underrun report of %0d symbols is wrong", underrun_symbols);
        errors++;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic offer(job_t job);
    fetch.valid         <= 1'b1;
    fetch.desc          <= job.desc;
    fetch.base_sequence <= TX_SEQUENCE_W'(job.base);
    fetch.present       <= TX_FETCH_BLOCKS'(job.present);
    for (int entry = 0; entry < TX_FETCH_BLOCKS; entry++) begin
      fetch.blocks[entry].end_of_burst <= job.ends[entry];
      fetch.blocks[entry].symbols      <= job.words[entry];
    end
    do @(posedge clk); while (!fetch.ready);
    accept_times.push_back(clock_count);
    if (job.truncate == 0) begin
      pending_accepts.push_back(clock_count);
      retire_accepts.push_back(clock_count);
    end
  endtask

  task automatic check_throughput();
    int back_to_back;
    back_to_back = 0;
    for (int number = 2; number < accept_times.size(); number++) begin
      if (jobs[number].gap == 0 && jobs[number-1].gap == 0 && number - 1 != reset_job
          && number != reset_job && number - 2 != reset_job) begin
        back_to_back++;
        if (accept_times[number] - accept_times[number-1] != JOB_CLOCKS) begin
          $error("job %0d accepted %0d clocks after the previous one", number,
                 accept_times[number] - accept_times[number-1]);
          errors++;
        end
      end
    end
    $display("%0d back-to-back accepts checked at %0d clocks", back_to_back, JOB_CLOCKS);
  endtask

  // Jobs offered alone see the unloaded latencies
  task automatic check_latency();
    foreach (retire_latency[number]) begin
      if (retire_latency[number] != RETIRE_LATENCY) begin
        $error("retire report %0d came %0d clocks after the accept", number,
               retire_latency[number]);
        errors++;
      end
    end
    if (first_point_latency.size() != 0) begin
      int low;
      int high;
      low  = first_point_latency[0];
      high = first_point_latency[0];
      foreach (first_point_latency[number]) begin
        low  = (first_point_latency[number] < low) ? first_point_latency[number] : low;
        high = (first_point_latency[number] > high) ? first_point_latency[number] : high;
      end
      $display("first point %0d to %0d clocks after the accept", low, high);
      if (low != POINT_LATENCY) begin
        $error("first point came %0d clocks after the accept", low);
        errors++;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test");
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/tx_modulator/vectors";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = 4;
    void'($urandom(seed));
    read_vectors();

    rst_n       = 1'b0;
    fetch.valid = 1'b0;
    pulse.req   = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    load_table();
    jobs_running = 1'b1;

    foreach (jobs[number]) begin
      if (jobs[number].gap > 0) begin
        fetch.valid <= 1'b0;
        repeat (jobs[number].gap) @(posedge clk);
      end
      if (number == reset_job) begin
        ignore_output <= 1'b1;
        offer(jobs[number]);
        fetch.valid <= 1'b0;
        repeat (reset_delay) @(posedge clk);
        rst_n <= 1'b0;
        repeat (reset_clocks) @(posedge clk);
        rst_n <= 1'b1;
        ignore_output <= 1'b0;
        @(posedge clk);
        point_count = 0;
      end else begin
        offer(jobs[number]);
      end
    end
    fetch.valid <= 1'b0;
    jobs_running = 1'b0;
    repeat (2 * JOB_CLOCKS + 200) @(posedge clk);

    check_throughput();
    if (reset_job < 0) check_latency();
    if (blocks.size() != 0 || retires.size() != 0 || events.size() != 0
        || symbol_counts.size() != 0) begin
      $error("missing outputs: %0d blocks, %0d retire reports, %0d events, %0d underrun reports",
             blocks.size(), retires.size(), events.size(), symbol_counts.size());
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED %s (%0d blocks)", test_name, checked_blocks);
    $finish;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin
    wait (jobs_running);
    repeat (WATCHDOG_CLOCKS + 2 * JOB_CLOCKS * jobs.size()) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
