// =============================================================================
// tb_output.sv : output formatter and event queue testbench
// =============================================================================

module tb_output;

  import gdc_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int JOBS_IN_FLIGHT  = ENGINE_SLOTS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  gdc_record_if record_link (.clk(clk));
  gdc_event_if  front_event (.clk(clk));
  gdc_event_if  scheduler_event (.clk(clk));
  gdc_event_if  engine_event (.clk(clk));
  gdc_event_if  drop_event (.clk(clk));
  gdc_access_if #(
    .INDEX_W (EVENT_INDEX_W),
    .DATA_W  (REG_W)
  ) event_access (.clk(clk));

  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [63:0] m_axis_tdata;
  logic        event_pending;
  logic        event_lost;

  gdc_output u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .record_in       (record_link),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .front_event     (front_event),
    .scheduler_event (scheduler_event),
    .engine_event    (engine_event),
    .drop_event      (drop_event),
    .event_access    (event_access),
    .event_pending   (event_pending),
    .event_lost      (event_lost)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================

  string test_name;
  int    seed;
  int    errors = 0;
  int    cycle = 0;
  int    ready_percent = 100;
  int    record_percent = 0;
  bit    record_enable = 1'b0;

  // Reference of the record path
  logic [63:0] expected_records [$];
  int          model_held = 0;
  int          model_drops [CHANNELS];
  int          dut_drops [CHANNELS];
  int          total_sent = 0;
  int          total_dropped = 0;
  int          total_received = 0;
  bit          job_lost [CHANNELS];
  int          expected_drop_events [$];
  int          seen_drop_events [$];

  // Reference of the event queue
  event_t      model_events [$];
  bit          model_lost = 1'b0;

  task automatic fail(input string message);
    errors++;
    $error("%s: cycle %0d: %s", test_name, cycle, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "%s: watchdog expired", test_name);
    end
  end

  // ===========================================================================
  // Interleaved jobs of the engine slots
  // ===========================================================================

  int          slot_channel [JOBS_IN_FLIGHT];
  int          slot_left [JOBS_IN_FLIGHT];
  int          channel_sequence [CHANNELS];
  bit          channel_busy [CHANNELS];

  function automatic int pick_channel();
    int channel;
    do begin
      channel = $urandom_range(CHANNELS - 1);
    end while (channel_busy[channel]);
    channel_busy[channel] = 1'b1;
    return channel;
  endfunction

  function automatic void start_jobs();
    for (int slot = 0; slot < JOBS_IN_FLIGHT; slot++) begin
      slot_channel[slot] = pick_channel();
      slot_left[slot]    = $urandom_range(40, 4);
    end
  endfunction

  task automatic drive_record();
    int      slot;
    record_t record;
    slot = $urandom_range(JOBS_IN_FLIGHT - 1);
    record = '0;
    record.channel         = CHANNEL_FIELD_W'(slot_channel[slot]);
    record.sequence_number = SEQUENCE_W'(channel_sequence[slot_channel[slot]]);
    record.soft_i          = SOFT_W'($urandom);
    record.soft_q          = SOFT_W'($urandom);
    record.flags           = 8'($urandom) & 8'hFC;
    channel_sequence[slot_channel[slot]]++;
    record_link.valid   <= 1'b1;
    record_link.record  <= record;
    record_link.job_end <= (slot_left[slot] == 1);
    slot_left[slot]--;
    if (slot_left[slot] == 0) begin
      channel_busy[slot_channel[slot]] = 1'b0;
      slot_channel[slot] = pick_channel();
      slot_left[slot]    = $urandom_range(40, 4);
    end
  endtask

  always @(negedge clk) begin
    record_link.valid   <= 1'b0;
    record_link.job_end <= 1'b0;
    if (record_enable && ($urandom_range(99) < record_percent)) begin
      drive_record();
    end
    m_axis_tready <= ($urandom_range(99) < ready_percent);
  end

  // ===========================================================================
  // Record checks
  // ===========================================================================

  int reset_cycles_after = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (m_axis_tvalid) begin
        fail("m_axis_tvalid high in reset");
      end
      reset_cycles_after = 0;
    end else begin
      reset_cycles_after++;
      if (reset_cycles_after == 1 && m_axis_tvalid) begin
        fail("m_axis_tvalid high in the first clock after reset");
      end

      if (record_link.valid) begin
        int channel;
        bit drop;
        channel = int'(record_link.record.channel);
        drop    = (model_held == RECORD_FIFO_DEPTH);
        total_sent++;
        if (record_link.dropped !== drop) begin
          fail($sformatf("record of channel %0d: dropped %0b, expected %0b",
                         channel, record_link.dropped, drop));
        end
        if (record_link.dropped) begin
          dut_drops[channel]++;
        end
        if (drop) begin
          model_drops[channel]++;
          total_dropped++;
          job_lost[channel] = 1'b1;
        end else begin
          expected_records.push_back(record_link.record);
        end
        if (record_link.job_end) begin
          if (job_lost[channel]) begin
            expected_drop_events.push_back(channel);
          end
          job_lost[channel] = 1'b0;
        end
      end

      if (m_axis_tvalid && m_axis_tready) begin
        total_received++;
        if (expected_records.size() == 0) begin
          fail("record out with none expected");
        end else begin
          logic [63:0] expected;
          expected = expected_records.pop_front();
          if (m_axis_tdata !== expected) begin
            fail($sformatf("record %h, expected %h", m_axis_tdata, expected));
          end
        end
      end

      model_held = expected_records.size();

      if (drop_event.valid) begin
        if (drop_event.entry.kind != EVENT_RECORD_DROP) begin
          fail("drop event of the wrong kind");
        end
        seen_drop_events.push_back(int'(drop_event.entry.info));
      end
    end
  end

  // ===========================================================================
  // Event sources and queue reference
  // ===========================================================================

  int event_percent = 0;
  int next_info = 1;
  bit pop_now = 1'b0;
  bit status_now = 1'b0;
  logic [31:0] status_expected;
  event_t popped_expected;

  always @(negedge clk) begin
    front_event.valid     <= 1'b0;
    scheduler_event.valid <= 1'b0;
    engine_event.valid    <= 1'b0;
    if (rst_n && event_percent > 0) begin
      if ($urandom_range(99) < event_percent) begin
        front_event.valid <= 1'b1;
        front_event.entry <= '{kind: EVENT_INPUT_OVERFLOW, info: 28'(next_info)};
        next_info++;
      end
      if ($urandom_range(99) < event_percent) begin
        scheduler_event.valid <= 1'b1;
        scheduler_event.entry <= '{kind: EVENT_COMMIT_APPLIED, info: 28'(next_info)};
        next_info++;
      end
      if ($urandom_range(99) < event_percent) begin
        engine_event.valid <= 1'b1;
        engine_event.entry <= '{kind: EVENT_LOCK_CHANGE, info: 28'(next_info)};
        next_info++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      int held_before;
      bit lost_now;
      held_before = model_events.size();
      lost_now = 1'b0;
      if (status_now) begin
        status_expected = {model_lost, 31'(held_before)};
      end
      if (pop_now) begin
        popped_expected = (held_before != 0) ? model_events.pop_front() : '0;
      end
      if (front_event.valid) begin
        if (held_before + 0 < EVENT_QUEUE_DEPTH) model_events.push_back(front_event.entry);
        else lost_now = 1'b1;
      end
      if (scheduler_event.valid) begin
        if (held_before + int'(front_event.valid) < EVENT_QUEUE_DEPTH) begin
          model_events.push_back(scheduler_event.entry);
        end else begin
          lost_now = 1'b1;
        end
      end
      if (engine_event.valid) begin
        if (held_before + int'(front_event.valid) + int'(scheduler_event.valid) < EVENT_QUEUE_DEPTH) begin
          model_events.push_back(engine_event.entry);
        end else begin
          lost_now = 1'b1;
        end
      end
      if (drop_event.valid) begin
        if (held_before + int'(front_event.valid) + int'(scheduler_event.valid)
            + int'(engine_event.valid) < EVENT_QUEUE_DEPTH) begin
          model_events.push_back(drop_event.entry);
        end else begin
          lost_now = 1'b1;
        end
      end
      if (event_lost !== lost_now) begin
        fail($sformatf("event_lost %0b, expected %0b", event_lost, lost_now));
      end
      if (lost_now) begin
        model_lost = 1'b1;
      end
      if (event_pending !== (held_before != 0)) begin
        fail("event_pending does not match the queue");
      end
    end
  end

  // ===========================================================================
  // Event access
  // ===========================================================================

  task automatic event_transfer(input bit write, input bit index, input logic [31:0] wdata,
                                output logic [31:0] rdata, output bit error);
    @(negedge clk);
    event_access.req   <= 1'b1;
    event_access.write <= write;
    event_access.index <= index;
    event_access.wdata <= wdata;
    pop_now    = !write && (index == 1'b0);
    status_now = !write && (index == 1'b1);
    @(negedge clk);
    pop_now    = 1'b0;
    status_now = 1'b0;
    while (!event_access.done) begin
      @(negedge clk);
    end
    rdata = event_access.rdata;
    error = event_access.error;
    event_access.req <= 1'b0;
  endtask

  task automatic pop_and_check();
    logic [31:0] rdata;
    bit          error;
    event_transfer(1'b0, 1'b0, '0, rdata, error);
    if (error) begin
      fail("EVENT_DATA read returned an error");
    end
    if (rdata !== popped_expected) begin
      fail($sformatf("event %h, expected %h", rdata, popped_expected));
    end
  endtask

  task automatic check_status();
    logic [31:0] rdata;
    bit          error;
    event_transfer(1'b0, 1'b1, '0, rdata, error);
    if (error || rdata !== status_expected) begin
      fail($sformatf("event status %h, expected %h", rdata, status_expected));
    end
  endtask

  // ===========================================================================
  // Sequences
  // ===========================================================================

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    expected_records.delete();
    model_events.delete();
    model_lost = 1'b0;
    model_held = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      job_lost[channel] = 1'b0;
    end
    expected_drop_events.delete();
    seen_drop_events.delete();
    rst_n <= 1'b1;
  endtask

  task automatic drain(input int limit);
    int waited = 0;
    while (expected_records.size() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (expected_records.size() != 0) begin
      fail($sformatf("%0d records never left", expected_records.size()));
    end
  endtask

  task automatic check_drop_accounting();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (dut_drops[channel] != model_drops[channel]) begin
        fail($sformatf("channel %0d: %0d drops, expected %0d", channel, dut_drops[channel],
                       model_drops[channel]));
      end
    end
    if (seen_drop_events.size() != expected_drop_events.size()) begin
      fail($sformatf("%0d drop events, expected %0d", seen_drop_events.size(),
                     expected_drop_events.size()));
    end else begin
      foreach (expected_drop_events[index]) begin
        if (seen_drop_events[index] != expected_drop_events[index]) begin
          fail($sformatf("drop event %0d for channel %0d, expected %0d", index,
                         seen_drop_events[index], expected_drop_events[index]));
        end
      end
    end
  endtask

  task automatic stop_records();
    record_enable = 1'b0;
    @(negedge clk);
    @(negedge clk);
  endtask

  // Full FIFO with drops, then a clean drain
  task automatic test_fill_drop();
    ready_percent  = 0;
    record_percent = 90;
    record_enable  = 1'b1;
    wait (total_sent >= RECORD_FIFO_DEPTH + 600);
    ready_percent = 5;
    repeat (3000) @(posedge clk);
    ready_percent = 0;
    repeat (500) @(posedge clk);
    stop_records();
    if (total_dropped < 600) begin
      fail($sformatf("only %0d records dropped", total_dropped));
    end
    ready_percent = 100;
    drain(20_000);
    check_drop_accounting();
    if (seen_drop_events.size() == 0) begin
      fail("no record-drop event");
    end
  endtask

  // Random ready against random and burst input
  task automatic test_backpressure();
    for (int phase = 0; phase < 8; phase++) begin
      ready_percent  = $urandom_range(100, 20);
      record_percent = $urandom_range(100, 10);
      record_enable  = 1'b1;
      repeat (3000) @(posedge clk);
    end
    stop_records();
    ready_percent = 100;
    drain(20_000);
    check_drop_accounting();
  endtask

  // One record per clock in and out with no drop and no gap
  task automatic count_gaps(input int clocks, output int gaps);
    gaps = 0;
    repeat (clocks) begin
      @(posedge clk);
      if (!m_axis_tvalid) begin
        gaps++;
      end
    end
  endtask

  task automatic test_throughput();
    int gaps;
    ready_percent  = 100;
    record_percent = 100;
    record_enable  = 1'b1;
    repeat (200) @(posedge clk);
    count_gaps(20_000, gaps);
    stop_records();
    drain(1000);
    if (gaps != 0 || total_dropped != 0) begin
      fail($sformatf("%0d output gaps and %0d drops at full rate", gaps, total_dropped));
    end
    // Stall, then release at full input rate so that the RAM path stays in use
    ready_percent  = 0;
    record_enable  = 1'b1;
    repeat (2000) @(posedge clk);
    ready_percent = 100;
    count_gaps(20_000, gaps);
    stop_records();
    drain(5000);
    if (gaps != 0 || total_dropped != 0) begin
      fail($sformatf("%0d output gaps and %0d drops from the RAM path", gaps, total_dropped));
    end
  endtask

  // Reset in mid-traffic with a part-full FIFO and events queued
  task automatic test_reset_mid();
    ready_percent  = 30;
    record_percent = 80;
    event_percent  = 5;
    record_enable  = 1'b1;
    repeat (5000) @(posedge clk);
    reset_dut(5);
    for (int slot = 0; slot < JOBS_IN_FLIGHT; slot++) begin
      slot_left[slot] = 1;
    end
    repeat (3000) @(posedge clk);
    reset_dut(1);
    repeat (3000) @(posedge clk);
    event_percent = 0;
    stop_records();
    ready_percent = 100;
    drain(20_000);
    while (model_events.size() != 0) begin
      pop_and_check();
    end
    check_status();
  endtask

  // Full event queue, lost flag, then read back in order
  task automatic test_event_full();
    logic [31:0] rdata;
    bit          error;
    event_percent = 60;
    repeat (200) @(posedge clk);
    event_percent = 0;
    repeat (2) @(posedge clk);
    if (model_events.size() != EVENT_QUEUE_DEPTH || !model_lost) begin
      fail("queue did not fill");
    end
    check_status();
    event_transfer(1'b1, 1'b0, '0, rdata, error);
    if (!error) begin
      fail("write to EVENT_DATA accepted");
    end
    while (model_events.size() != 0) begin
      pop_and_check();
    end
    pop_and_check();
    check_status();
    event_transfer(1'b1, 1'b1, 32'h8000_0000, rdata, error);
    model_lost = 1'b0;
    check_status();
  endtask

  // Pops interleaved with posts from every source at once
  task automatic test_event_mixed();
    event_percent  = 30;
    ready_percent  = 0;
    record_percent = 60;
    record_enable  = 1'b1;
    for (int read = 0; read < 400; read++) begin
      pop_and_check();
      if (read % 50 == 0) begin
        check_status();
      end
    end
    event_percent = 0;
    stop_records();
    repeat (4) @(posedge clk);
    while (model_events.size() != 0) begin
      pop_and_check();
    end
    check_status();
    ready_percent = 100;
    drain(20_000);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "backpressure";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    record_link.valid   = 1'b0;
    record_link.job_end = 1'b0;
    record_link.record  = '0;
    front_event.valid     = 1'b0;
    scheduler_event.valid = 1'b0;
    engine_event.valid    = 1'b0;
    event_access.req   = 1'b0;
    event_access.write = 1'b0;
    event_access.index = '0;
    event_access.wdata = '0;
    m_axis_tready = 1'b0;
    start_jobs();
    reset_dut(4);

    case (test_name)
      "fill_drop":    test_fill_drop();
      "backpressure": test_backpressure();
      "throughput":   test_throughput();
      "reset_mid":    test_reset_mid();
      "event_full":   test_event_full();
      "event_mixed":  test_event_mixed();
      default:        $fatal(1, "unknown test %s", test_name);
    endcase

    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
