// =============================================================================
// tb_tx_input.sv : unit testbench of the transmitter symbol input
// =============================================================================

module tb_tx_input;

  import gdc_pkg::*;
  import gdc_tx_pkg::*;

  localparam int WATCHDOG      = 2_000_000;
  localparam int FIFO_DEPTH    = TX_REQUEST_FIFO_DEPTH;
  localparam int BLOCKS        = TX_QUEUE_BLOCKS;
  localparam int RUN_LIMIT     = 8;
  localparam int WINDOW        = 128;
  localparam int WINDOW_LIMIT  = 16;
  localparam int ONE           = 1 << TX_TIMING_FRAC_W;

  // Record transfer to its drop event (symbol input, section 8)
  localparam longint RECORD_DROP_CLOCKS = 5;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                    s_axis_tvalid;
  logic                    s_axis_tready;
  logic [TX_RECORD_W-1:0]  s_axis_tdata;
  logic                    m_req_tvalid;
  logic                    m_req_tready;
  logic [TX_REQUEST_W-1:0] m_req_tdata;
  logic [CHANNELS-1:0]     channel_enabled;
  logic                    drop_pulse;

  gdc_tx_job_if    job_port    (.clk(clk));
  gdc_tx_fetch_if  fetch_port  (.clk(clk));
  gdc_tx_retire_if retire_port (.clk(clk));
  gdc_tx_done_if   done_port   (.clk(clk));
  gdc_event_if     event_port  (.clk(clk));

  gdc_tx_input dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tdata    (s_axis_tdata),
    .m_req_tvalid    (m_req_tvalid),
    .m_req_tready    (m_req_tready),
    .m_req_tdata     (m_req_tdata),
    .job             (job_port.sink),
    .fetch           (fetch_port.source),
    .retire          (retire_port.sink),
    .done            (done_port.source),
    .channel_enabled (channel_enabled),
    .drop_pulse      (drop_pulse),
    .events          (event_port.source)
  );

  // ===========================================================================
  // Test knobs
  // ===========================================================================

  string test_name;
  int    reset_clocks;
  string vectors;
  int    seed;
  int    errors;

  int    active_count;         // channels the scheduler serves
  int    cycles;               // traffic clocks before the drain
  int    job_gap;              // mean clocks between job issues
  int    restart_one_in;       // restart chance of a job
  int    host_delay;           // longest ordinary answer delay
  int    late_percent;         // answers delayed past the window
  int    bad_percent;          // answers with a fault added
  int    junk_percent;         // unrequested records per clock, per mille
  int    request_ready_percent;
  int    fetch_ready_percent;
  int    stall_period;         // clocks of m_req_tready held low, 0 for none
  int    enable_toggle;        // clocks between enable changes, 0 for none
  int    reset_count;          // resets in mid-traffic
  int    eob_one_in;
  logic  meet;                 // records not held back around jobs and job ends
  int    job_period;           // fixed clocks between job issues, 0 for random
  int    late_hold_percent;    // answers held until a fetch of their channel

  int    active [$];

  // ===========================================================================
  // Reference model of the window state
  // ===========================================================================

  logic [TX_SEQUENCE_W-1:0]   model_base       [CHANNELS];
  logic [TX_SEQUENCE_W-1:0]   model_next       [CHANNELS];
  logic [TX_GENERATION_W-1:0] model_generation [CHANNELS];
  logic [BLOCKS-1:0]          model_present    [CHANNELS];
  tx_block_t                  model_block      [CHANNELS][BLOCKS];
  logic [TX_COUNT_W-1:0]      model_drops      [CHANNELS];
  logic                       model_enabled    [CHANNELS];
  logic                       model_busy       [CHANNELS];
  logic [BLOCKS-1:0]          model_late       [CHANNELS];
  int                         late_owed        [CHANNELS];
  int                         count_late_written;
  int                         count_late_dropped;
  int                         count_late_kept;

  function automatic void model_reset();
    for (int c = 0; c < CHANNELS; c++) begin
      model_base[c]       = '0;
      model_next[c]       = '0;
      model_generation[c] = '0;
      model_present[c]    = '0;
      model_drops[c]      = '0;
      model_busy[c]       = 1'b0;
      model_late[c]       = '0;
      late_owed[c]        = 0;
    end
  endfunction

  // Checks in the order of their reasons, -1 for a written record
  function automatic int model_record(tx_record_t record);
    int                       channel;
    logic [TX_SEQUENCE_W-1:0] offset;
    int                       slot;
    int                       reason;
    channel = int'(record.channel);
    slot    = int'(record.sequence_number) % BLOCKS;
    if (channel >= CHANNELS || !model_enabled[channel]) begin
      reason = 0;
    end else begin
      offset = record.sequence_number - model_base[channel];
      if (record.generation != model_generation[channel]) reason = 1;
      else if (offset >= TX_SEQUENCE_W'(BLOCKS)) reason = 2;
      else if (model_present[channel][slot]) reason = 3;
      else reason = -1;
    end
    if (reason < 0) begin
      model_present[channel][slot] = 1'b1;
      model_block[channel][slot]   = '{end_of_burst: record.end_of_burst, symbols: record.symbols};
      if (model_busy[channel] && offset < TX_SEQUENCE_W'(TX_FETCH_BLOCKS)) begin
        model_late[channel][slot] = 1'b1;
        count_late_written++;
      end
    end else if (channel < CHANNELS && model_drops[channel] != '1) begin
      model_drops[channel] = model_drops[channel] + 1'b1;
    end
    return reason;
  endfunction

  function automatic int ones(logic [BLOCKS-1:0] bits);
    int total;
    total = 0;
    for (int i = 0; i < BLOCKS; i++) total += int'(bits[i]);
    return total;
  endfunction

  // ===========================================================================
  // Modulator window advance (datapath arithmetic, sections 2.4 to 2.6)
  // ===========================================================================

  function automatic void advance_job(
    inout  logic                   running,
    inout  logic [TX_TIMING_W-1:0] timing,
    input  logic                   restart,
    input  logic [TX_SEQUENCE_W-1:0] base,
    input  logic [RATE_STEP_W-1:0] rate,
    input  logic [3:0]             present,
    input  logic [3:0]             end_of_burst,
    output int                     advance
  );
    logic [TX_TIMING_W-1:0] base_units;
    logic [TX_TIMING_W-1:0] relative;
    longint                 start;
    longint                 finish;
    int                     last;
    base_units = {base, 4'd0, {TX_TIMING_FRAC_W{1'b0}}};
    if (restart) begin
      running = 1'b0;
      timing  = '0;
    end
    advance = 0;
    if (!running) begin
      if (!present[0]) return;
      running = 1'b1;
      timing  = base_units - TX_TIMING_W'(4 * ONE);
    end
    relative = timing - base_units;
    start    = longint'(signed'({relative[TX_TIMING_W-1], relative}));
    finish   = start + 64 * longint'(rate);
    last     = -1;
    for (int e = 3; e >= 0; e--) begin
      if (present[e] && end_of_burst[e]) last = 16 * e + 15;
    end
    if (last >= 0 && finish >= longint'(last + 4) * ONE) begin
      running = 1'b0;
      advance = last / 16 + 1;
    end else begin
      advance = int'(((finish >>> TX_TIMING_FRAC_W) - 3) >>> 4);
    end
    timing = base_units + TX_TIMING_W'(finish);
  endfunction

  // ===========================================================================
  // Testbench state
  // ===========================================================================

  typedef struct {
    longint     due;
    tx_record_t record;
  } host_record_t;

  typedef struct {
    tx_job_desc_t               desc;
    logic [TX_SEQUENCE_W-1:0]   base;
    logic [TX_FETCH_BLOCKS-1:0] present;
    tx_block_t                  blocks [TX_FETCH_BLOCKS];
    longint                     accepted;
  } fetch_expect_t;

  typedef struct {
    longint                    due;
    int                        channel;
    logic [TX_QUEUE_BLOCK_W:0] advance;
    logic                      running;
    logic [TX_COUNT_W-1:0]     underrun_count;
    logic [FRAME_NUMBER_W-1:0] start_frame;
    int                        level;
    logic [TX_COUNT_W-1:0]     drops;
    logic [TX_GENERATION_W-1:0] generation;
  } retire_plan_t;

  typedef struct {
    tx_job_desc_t desc;
    longint       accepted;
  } job_entry_t;

  typedef struct {
    int     channel;
    int     reason;
    longint due;
  } drop_expect_t;

  longint         now;
  host_record_t   host_list [$];
  host_record_t   late_list [$];
  logic           presenting;
  int             present_channel;
  logic           job_busy      [CHANNELS];
  logic           retire_busy   [CHANNELS];
  logic           in_flight     [CHANNELS];
  logic           restart_due   [CHANNELS];
  logic           mod_running   [CHANNELS];
  logic [TX_TIMING_W-1:0] mod_timing [CHANNELS];
  fetch_expect_t  fetch_expect [$];
  retire_plan_t   retire_plans [$];
  retire_plan_t   retire_open  [CHANNELS];
  int             retire_order [$];
  int             retire_entering [$];
  job_entry_t     job_waiting [$];
  logic [TX_REQUEST_W-1:0] request_expect [$];
  drop_expect_t   drop_expect [$];
  longint         promised;
  longint         pops_now;
  longint         pops_last;
  int             job_channel;
  int             stall_left;
  int             low_run;
  int             low_history [$];
  int             low_in_window;
  logic           traffic;
  logic           in_reset;
  logic           first_after_reset;

  // Counts that show each feature was exercised
  int count_written;
  int count_drops [4];
  int count_fetches;
  int count_restarts;
  int count_dones;
  int count_requests;
  int count_waits;
  int count_first_records;
  int count_resets;
  int count_meet_jobs;
  int count_behind;
  int count_meet_retires;

  // Shortest latencies seen, in clocks
  logic   fetch_seen;
  longint retire_at [CHANNELS];
  longint request_at [$];
  logic   request_seen;
  longint fetch_latency;
  longint fetch_latency_max;
  int     record_clocks;
  int     low_clocks;
  longint done_latency;
  longint request_latency;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at %0d: %s", now, message);
  endtask

  function automatic int pick_active();
    return active[$urandom_range(active.size() - 1)];
  endfunction

  function automatic logic [TX_GENERATION_W-1:0] random_bits4();
    return 4'($urandom);
  endfunction

  // ===========================================================================
  // Jobs and job ends in the reference
  // ===========================================================================

  function automatic void apply_job(job_entry_t entry);
    fetch_expect_t expected;
    int            channel;
    channel = int'(entry.desc.channel);
    if (entry.desc.restart) begin
      model_base[channel]       = model_next[channel];
      model_generation[channel] = model_generation[channel] + 1'b1;
      model_present[channel]    = '0;
      model_drops[channel]      = '0;
      count_restarts++;
    end
    model_busy[channel] = 1'b1;
    model_late[channel] = '0;
    expected.desc = entry.desc;
    expected.base = model_base[channel];
    for (int i = 0; i < TX_FETCH_BLOCKS; i++) begin
      int slot;
      slot = int'(model_base[channel] + 16'(i)) % BLOCKS;
      expected.present[i] = model_present[channel][slot];
      expected.blocks[i]  = expected.present[i] ? model_block[channel][slot] : '0;
    end
    expected.accepted = entry.accepted;
    fetch_expect.push_back(expected);
  endfunction

  // Window advance, and the status that the update reports
  function automatic void enter_retire(int channel);
    retire_plan_t             plan;
    logic [TX_SEQUENCE_W-1:0] gap;
    plan = retire_open[channel];
    for (int i = 0; i < int'(plan.advance); i++) begin
      int slot;
      slot = int'(model_base[channel] + 16'(i)) % BLOCKS;
      if (model_present[channel][slot] && model_late[channel][slot]) begin
        late_owed[channel]++;
        count_late_dropped++;
        if (model_drops[channel] != '1) model_drops[channel] = model_drops[channel] + 1'b1;
      end
      model_present[channel][slot] = 1'b0;
    end
    for (int slot = 0; slot < BLOCKS; slot++) begin
      if (model_present[channel][slot] && model_late[channel][slot]) count_late_kept++;
    end
    model_busy[channel] = 1'b0;
    model_late[channel] = '0;
    model_base[channel] = model_base[channel] + 16'(plan.advance);
    gap = model_next[channel] - model_base[channel];
    if (gap[15]) count_behind++;
    plan.level      = ones(model_present[channel]);
    plan.drops      = model_drops[channel];
    plan.generation = model_generation[channel];
    retire_open[channel] = plan;
  endfunction

  // Requests from the next-request number to base + 7, as many as fit. The
  // room is the one at the start of the clock before the done report.
  task automatic finish_retire(int channel);
    retire_plan_t             plan;
    tx_request_t              request;
    logic [TX_SEQUENCE_W-1:0] gap;
    logic [TX_SEQUENCE_W-1:0] first;
    int                       due;
    int                       room;
    int                       posted;
    plan   = retire_open[channel];
    gap    = model_next[channel] - model_base[channel];
    first  = gap[15] ? model_base[channel] : model_next[channel];
    due    = BLOCKS - int'(first - model_base[channel]);
    room   = FIFO_DEPTH - int'(promised - pops_last);
    posted = (due < room) ? due : room;
    if (posted < due) count_waits++;
    for (int i = 0; i < posted; i++) begin
      request                 = '0;
      request.channel         = 11'(channel);
      request.generation      = model_generation[channel];
      request.sequence_number = first + 16'(i);
      request_expect.push_back(request);
      request_at.push_back(now);
    end
    promised += posted;
    model_next[channel] = first + 16'(posted);

    if (done_port.status.running != plan.running
        || int'(done_port.status.level) != plan.level
        || done_port.status.underrun_count != plan.underrun_count
        || done_port.status.drop_count != plan.drops
        || done_port.status.start_frame != plan.start_frame
        || done_port.status.generation != plan.generation
        || done_port.status.reserved_63 != '0 || done_port.status.reserved_15 != '0
        || done_port.status.reserved_7 != '0) begin
      fail($sformatf("channel %0d status %h, expected level %0d drops %0d gen %0d",
                     channel, done_port.status, plan.level, plan.drops, plan.generation));
    end
  endtask

  // ===========================================================================
  // Host
  // ===========================================================================

  function automatic tx_record_t answer(tx_request_t request);
    tx_record_t record;
    record                 = '0;
    record.channel         = request.channel;
    record.generation      = request.generation;
    record.sequence_number = request.sequence_number;
    record.symbols         = {$urandom, $urandom};
    record.end_of_burst    = ($urandom_range(eob_one_in - 1) == 0);
    record.reserved_127    = 21'($urandom);
    record.reserved_95     = 12'($urandom);
    record.reserved_63     = 15'($urandom);
    return record;
  endfunction

  task automatic host_take(tx_request_t request);
    host_record_t entry;
    int           fault;
    entry.record = answer(request);
    entry.due    = now + longint'($urandom_range(host_delay));
    if ($urandom_range(99) < late_percent) begin
      entry.due += longint'($urandom_range(6000, 2000));
    end
    if ($urandom_range(99) < late_hold_percent) begin
      entry.due = longint'($urandom_range(TX_FETCH_BLOCKS - 1));
      late_list.push_back(entry);
    end else begin
      host_list.push_back(entry);
    end

    // Faults: a second copy, an old generation or a block past the window
    if ($urandom_range(99) < bad_percent) begin
      fault = $urandom_range(2);
      case (fault)
        0: entry.record.symbols = {$urandom, $urandom};
        1: entry.record.generation = entry.record.generation - 4'($urandom_range(3, 1));
        default: entry.record.sequence_number = entry.record.sequence_number
                                              + 16'($urandom_range(40, 8));
      endcase
      entry.due = now + longint'($urandom_range(host_delay));
      host_list.push_back(entry);
    end
  endtask

  // A held answer goes to the host when a job of its channel is fetched that
  // reads its block at or below the entry's chosen offset, which its due
  // field holds, so that it meets the job in flight. All of them go once
  // traffic ends.
  function automatic void release_late(int channel, logic [TX_SEQUENCE_W-1:0] base);
    host_record_t             entry;
    logic [TX_SEQUENCE_W-1:0] offset;
    for (int i = late_list.size() - 1; i >= 0; i--) begin
      offset = late_list[i].record.sequence_number - base;
      if (channel < 0 || (int'(late_list[i].record.channel) == channel
                          && offset <= TX_SEQUENCE_W'(late_list[i].due))) begin
        entry     = late_list[i];
        entry.due = now;
        late_list.delete(i);
        host_list.push_front(entry);
      end
    end
  endfunction

  // Unrequested record, for any channel of the field
  task automatic host_junk();
    host_record_t entry;
    entry.record                 = '0;
    entry.record.channel         = ($urandom_range(1) == 0) ? 11'(pick_active()) : 11'($urandom);
    entry.record.generation      = random_bits4();
    entry.record.sequence_number = ($urandom_range(1) == 0)
                                 ? model_base[int'(entry.record.channel) % CHANNELS]
                                   + 16'($urandom_range(9))
                                 : 16'($urandom);
    entry.record.symbols         = {$urandom, $urandom};
    entry.due                    = now;
    host_list.push_back(entry);
  endtask

  // ===========================================================================
  // Clock step
  // ===========================================================================

  // Every handshake of the clock just ended is taken into the model before
  // the stubs choose their outputs for the next clock. Outside the meet test,
  // records of a channel are held back while its job waits for its fetch and
  // while its retire waits for its done, so the model sees the channel's
  // operations in the order the unit applies them without looking inside.

  task automatic step();
    tx_record_t    record;
    tx_request_t   request;
    fetch_expect_t expected;
    retire_plan_t  plan;
    drop_expect_t  drop;
    int            reason;
    int            channel;
    int            advance;
    int            pending;
    logic [3:0]    end_flags;

    // Reset: ports closed and every in-flight item lost
    if (!rst_n) begin
      if (s_axis_tready) fail("s_axis_tready high in reset");
      if (m_req_tvalid) fail("m_req_tvalid high in reset");
      if (!in_reset) count_resets++;
      in_reset = 1'b1;
      return;
    end
    if (in_reset) begin
      in_reset = 1'b0;
      if (!s_axis_tready) fail("s_axis_tready low in the first clock after reset");
      if (s_axis_tvalid && s_axis_tready) count_first_records++;
    end

    // Record ready limits
    low_clocks += int'(!s_axis_tready);
    low_history.push_back(int'(!s_axis_tready));
    low_in_window += int'(!s_axis_tready);
    if (low_history.size() > WINDOW) low_in_window -= low_history.pop_front();
    low_run = s_axis_tready ? 0 : low_run + 1;
    if (low_run > RUN_LIMIT) fail($sformatf("s_axis_tready low for %0d clocks", low_run));
    if (low_in_window > WINDOW_LIMIT) fail($sformatf("s_axis_tready low %0d in %0d clocks",
                                                     low_in_window, WINDOW));

    // Record transfer
    if (s_axis_tvalid && s_axis_tready) record_clocks++;
    if (s_axis_tvalid && s_axis_tready) begin
      record = tx_record_t'(s_axis_tdata);
      channel = int'(record.channel);
      if (channel < CHANNELS && job_busy[channel]) count_meet_jobs++;
      if (channel < CHANNELS && retire_busy[channel]) count_meet_retires++;
      reason = model_record(record);
      if (reason < 0) begin
        count_written++;
      end else begin
        count_drops[reason]++;
        drop.channel = int'(record.channel);
        drop.reason  = reason;
        drop.due     = now + RECORD_DROP_CLOCKS;
        drop_expect.push_back(drop);
      end
      presenting = 1'b0;
    end

    // Drop events. A record's drop leaves a fixed time after its transfer,
    // and any other drop must be a late block that a job end passed.
    if (drop_pulse != event_port.valid) fail("drop_pulse differs from the event");
    if (event_port.valid && (drop_expect.size() == 0 || drop_expect[0].due != now)) begin
      channel = int'(event_port.entry.info[10:0]);
      if (event_port.entry.kind != event_type_e'(TX_EVENT_RECORD_DROP)
          || event_port.entry.info[13:11] != {2'(TX_DROP_WINDOW), 1'b0}
          || event_port.entry.info[27:14] != '0 || channel >= CHANNELS
          || late_owed[channel] == 0) begin
        fail($sformatf("drop event %h matches no dropped record or late block",
                       event_port.entry));
      end else begin
        late_owed[channel]--;
      end
    end else if (event_port.valid) begin
      if (drop_expect.size() == 0) begin
        fail("drop event without a dropped record");
      end else begin
        drop = drop_expect.pop_front();
        if (event_port.entry.kind != event_type_e'(TX_EVENT_RECORD_DROP)
            || event_port.entry.info != 28'({drop.reason[1:0], 1'b0, 11'(drop.channel)})) begin
          fail($sformatf("drop event %h, expected channel %0d reason %0d",
                         event_port.entry, drop.channel, drop.reason));
        end
      end
    end

    // Job accept. In the meet test the order of a job and the records of its
    // channel is free, so the job is applied in the clock in which the unit
    // gives it its first pipeline slot.
    if (job_port.valid && job_port.ready) begin
      job_waiting.push_back('{desc: job_port.desc, accepted: now});
      job_port.valid <= 1'b0;
    end
    if (meet ? (dut.job_slot && dut.job_index == '0) : (job_waiting.size() != 0)) begin
      if (job_waiting.size() == 0) fail("job slot without a job");
      else apply_job(job_waiting.pop_front());
    end
    if (meet && dut.retire_take) begin
      if (retire_entering.size() == 0) fail("job-end slot without a job end");
      else enter_retire(retire_entering.pop_front());
    end

    // Fetch, and the modulator's answer
    if (fetch_port.valid && !fetch_seen && fetch_expect.size() != 0) begin
      fetch_seen = 1'b1;
      if (now - fetch_expect[0].accepted < fetch_latency) begin
        fetch_latency = now - fetch_expect[0].accepted;
      end
      if (now - fetch_expect[0].accepted > fetch_latency_max) begin
        fetch_latency_max = now - fetch_expect[0].accepted;
      end
    end
    if (fetch_port.valid && fetch_port.ready) begin
      count_fetches++;
      if (fetch_expect.size() == 0) begin
        fail("fetch without a job");
      end else begin
        expected = fetch_expect.pop_front();
        channel  = int'(expected.desc.channel);
        if (fetch_port.desc != expected.desc) fail("fetch descriptor differs");
        if (fetch_port.base_sequence != expected.base) begin
          fail($sformatf("channel %0d fetch base %h, expected %h", channel,
                         fetch_port.base_sequence, expected.base));
        end
        if (fetch_port.present != expected.present) begin
          fail($sformatf("channel %0d present %b, expected %b", channel,
                         fetch_port.present, expected.present));
        end
        for (int i = 0; i < TX_FETCH_BLOCKS; i++) begin
          if (fetch_port.blocks[i] != expected.blocks[i]) begin
            fail($sformatf("channel %0d block %0d differs", channel, i));
          end
          end_flags[i] = expected.blocks[i].end_of_burst;
        end
        job_busy[channel] = 1'b0;
        fetch_seen        = 1'b0;
        release_late(channel, expected.base);
        advance_job(mod_running[channel], mod_timing[channel], expected.desc.restart,
                    expected.base, expected.desc.rate_step, expected.present, end_flags,
                    advance);
        plan.due            = now + longint'($urandom_range(60, 4));
        plan.channel        = channel;
        plan.advance        = 4'(advance);
        plan.running        = mod_running[channel];
        plan.underrun_count = 16'($urandom);
        plan.start_frame    = 8'($urandom);
        retire_plans.push_back(plan);
      end
    end

    // Done: apply the retire, then compare the status word
    if (done_port.valid) begin
      count_dones++;
      if (retire_order.size() == 0) begin
        fail("done without a retire");
      end else begin
        channel = retire_order.pop_front();
        plan    = retire_open[channel];
        if (now - retire_at[channel] < done_latency) done_latency = now - retire_at[channel];
        if (int'(done_port.channel) != channel) begin
          fail($sformatf("done for channel %0d, expected %0d", done_port.channel, channel));
        end
        if (!meet) enter_retire(channel);
        finish_retire(channel);
        retire_busy[channel] = 1'b0;
        in_flight[channel]   = 1'b0;
      end
    end

    // Request transfer, answered by the host
    if (m_req_tvalid && !request_seen && request_at.size() != 0) begin
      request_seen = 1'b1;
      if (now - request_at[0] < request_latency) request_latency = now - request_at[0];
    end
    if (m_req_tvalid && m_req_tready) begin
      count_requests++;
      request = tx_request_t'(m_req_tdata);
      if (request_expect.size() == 0) begin
        fail($sformatf("request %h not expected", m_req_tdata));
      end else if (request_expect[0] != request) begin
        fail($sformatf("request %h, expected %h", m_req_tdata, request_expect[0]));
        void'(request_expect.pop_front());
      end else begin
        void'(request_expect.pop_front());
      end
      if (request_at.size() != 0) void'(request_at.pop_front());
      request_seen = 1'b0;
      host_take(request);
    end
    pops_last = pops_now;
    pops_now += longint'(m_req_tvalid && m_req_tready);

    // ===========================================================================
    // Next clock
    // ===========================================================================

    now++;

    // Retire of a planned job, outside the meet test never while a record of
    // the channel is offered
    retire_port.valid <= 1'b0;
    for (int i = 0; i < retire_plans.size(); i++) begin
      plan = retire_plans[i];
      if (plan.due <= now && (meet || !(presenting && present_channel == plan.channel))) begin
        retire_plans.delete(i);
        retire_open[plan.channel]  = plan;
        retire_busy[plan.channel]  = 1'b1;
        retire_order.push_back(plan.channel);
        retire_entering.push_back(plan.channel);
        retire_at[plan.channel]    = now;
        retire_port.valid          <= 1'b1;
        retire_port.channel        <= CHANNEL_W'(plan.channel);
        retire_port.advance        <= plan.advance;
        retire_port.running        <= plan.running;
        retire_port.underrun_count <= plan.underrun_count;
        retire_port.start_frame    <= plan.start_frame;
        break;
      end
    end

    // Scheduler: one job in flight per channel
    if (traffic && !job_port.valid
        && (job_period != 0 ? (now % job_period == 0) : ($urandom_range(job_gap - 1) == 0))) begin
      // A fixed period takes the first free channel from a random start
      channel = pick_active();
      if (job_period != 0) begin
        int start;
        start = $urandom_range(active.size() - 1);
        for (int i = 0; i < active.size(); i++) begin
          channel = active[(start + i) % active.size()];
          if (!in_flight[channel] && model_enabled[channel]
              && !(presenting && present_channel == channel)) break;
        end
      end
      if (!in_flight[channel] && model_enabled[channel]
          && (meet || !(presenting && present_channel == channel))) begin
        tx_job_desc_t desc;
        desc           = TX_JOB_DESC_W'({$urandom, $urandom, $urandom, $urandom});
        desc.channel   = CHANNEL_W'(channel);
        desc.rate_step = RATE_STEP_W'($urandom_range(int'(TX_RATE_STEP_MAX),
                                                     int'(TX_RATE_STEP_MIN)));
        desc.restart   = restart_due[channel] || ($urandom_range(restart_one_in - 1) == 0);
        restart_due[channel] = 1'b0;
        in_flight[channel]   = 1'b1;
        job_busy[channel]    = 1'b1;
        job_port.valid <= 1'b1;
        job_port.desc  <= desc;
      end
    end

    // Channel enables change only when no record of the channel is near
    if (enable_toggle != 0 && traffic && $urandom_range(enable_toggle - 1) == 0) begin
      channel = pick_active();
      record = tx_record_t'(s_axis_tdata);
      if (!(presenting && present_channel == channel)
          && !(s_axis_tvalid && int'(record.channel) == channel)) begin
        model_enabled[channel] = !model_enabled[channel];
        if (model_enabled[channel]) restart_due[channel] = 1'b1;
        channel_enabled[channel] <= model_enabled[channel];
      end
    end

    // Host: the oldest due record of a channel that is not held back
    if (!traffic) release_late(-1, '0);
    if (traffic && junk_percent != 0 && host_list.size() < 64
        && $urandom_range(999) < junk_percent) begin
      host_junk();
    end
    if (!presenting) begin
      s_axis_tvalid <= 1'b0;
      for (int i = 0; i < host_list.size(); i++) begin
        channel = int'(host_list[i].record.channel);
        if (host_list[i].due <= now
            && (meet || !(channel < CHANNELS && (job_busy[channel] || retire_busy[channel])))) begin
          presenting      = 1'b1;
          present_channel = channel;
          s_axis_tvalid   <= 1'b1;
          s_axis_tdata    <= host_list[i].record;
          host_list.delete(i);
          break;
        end
      end
      if (!presenting) s_axis_tdata <= TX_RECORD_W'({$urandom, $urandom, $urandom, $urandom});
    end

    // Request and fetch readiness
    if (stall_period != 0) begin
      if (stall_left == 0) stall_left = 2 * stall_period;
      stall_left--;
      m_req_tready <= (stall_left < stall_period) || !traffic;
    end else begin
      m_req_tready <= !traffic || ($urandom_range(99) < request_ready_percent);
    end
    fetch_port.ready <= ($urandom_range(99) < fetch_ready_percent);
  endtask

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================

  // Reset loses every item in flight. The host keeps its list, so stale
  // records meet the cleared windows, and a record is offered in the first
  // clock after reset.
  task automatic reset_in_traffic();
    int            channel;
    host_record_t  entry;
    rst_n <= 1'b0;
    @(posedge clk);
    step();
    model_reset();
    fetch_expect.delete();
    retire_plans.delete();
    retire_order.delete();
    retire_entering.delete();
    job_waiting.delete();
    request_expect.delete();
    request_at.delete();
    request_seen = 1'b0;
    fetch_seen = 1'b0;
    drop_expect.delete();
    promised  = 0;
    pops_now  = 0;
    pops_last = 0;
    low_run   = 0;
    low_history.delete();
    low_in_window = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      job_busy[c]    = 1'b0;
      retire_busy[c] = 1'b0;
      in_flight[c]   = 1'b0;
      mod_running[c] = 1'b0;
      mod_timing[c]  = '0;
    end
    job_port.valid    <= 1'b0;
    retire_port.valid <= 1'b0;
    presenting = 1'b0;
    s_axis_tvalid <= 1'b0;
    repeat (reset_clocks > 0 ? reset_clocks - 1 : $urandom_range(6, 2)) begin
      @(posedge clk);
      step();
    end

    // First record after reset: a block of an enabled channel's reset window
    channel = pick_active();
    while (!model_enabled[channel]) channel = pick_active();
    entry.record                 = '0;
    entry.record.channel         = 11'(channel);
    entry.record.sequence_number = 16'($urandom_range(BLOCKS - 1));
    entry.record.symbols         = {$urandom, $urandom};
    presenting      = 1'b1;
    present_channel = channel;
    s_axis_tvalid <= 1'b1;
    s_axis_tdata  <= entry.record;
    rst_n         <= 1'b1;
  endtask

  // ===========================================================================
  // Advance reference against the model
  // ===========================================================================

  task automatic check_advance_vectors();
    int                     file;
    int                     cases;
    int                     restart;
    int                     running;
    longint                 timing;
    int                     base;
    int                     rate;
    int                     present;
    int                     end_flags;
    int                     advance;
    int                     running_after;
    longint                 timing_after;
    logic                   state_running;
    logic [TX_TIMING_W-1:0] state_timing;
    int                     result;
    file = $fopen({vectors, "/advance.txt"}, "r");
    if (file == 0) begin
      fail("advance vectors missing");
      return;
    end
    cases = 0;
    while ($fscanf(file, "%d %d %h %h %h %h %h %h %d %h\n", restart, running, timing, base,
                   rate, present, end_flags, advance, running_after, timing_after) == 10) begin
      state_running = running[0];
      state_timing  = TX_TIMING_W'(timing);
      advance_job(state_running, state_timing, restart[0], 16'(base), RATE_STEP_W'(rate),
                  4'(present), 4'(end_flags), result);
      if (result != advance || state_running != running_after[0]
          || state_timing != TX_TIMING_W'(timing_after)) begin
        fail($sformatf("advance case %0d: %0d %0d %h, model %0d %0d %h", cases, result,
                       state_running, state_timing, advance, running_after, timing_after));
      end
      cases++;
    end
    $fclose(file);
    if (cases < 100) fail($sformatf("only %0d advance cases read", cases));
    $display("advance cases checked: %0d", cases);
  endtask

  // ===========================================================================
  // Test selection
  // ===========================================================================

  task automatic configure();
    active_count          = 24;
    cycles                = 60_000;
    job_gap               = 24;
    restart_one_in        = 16;
    host_delay            = 300;
    late_percent          = 0;
    bad_percent           = 0;
    junk_percent          = 0;
    request_ready_percent = 90;
    fetch_ready_percent   = 70;
    stall_period          = 0;
    enable_toggle         = 0;
    reset_count           = 0;
    eob_one_in            = 12;
    meet                  = 1'b0;
    job_period            = 0;
    late_hold_percent     = 0;
    case (test_name)
      "advance_reference": begin
        cycles = 2_000;
      end
      "steady": begin
      end
      "misbehave": begin
        late_percent  = 5;
        bad_percent   = 25;
        junk_percent  = 20;
        enable_toggle = 3000;
      end
      "forwarding": begin
        active_count   = 2;
        host_delay     = 3;
        bad_percent    = 40;
        job_gap        = 12;
        restart_one_in = 8;
      end
      "fifo_full": begin
        active_count   = CHANNELS;
        job_gap        = 4;
        restart_one_in = 3;
        stall_period   = 4000;
        host_delay     = 100;
        cycles         = 40_000;
      end
      "full_rate": begin
        job_period          = 128;
        junk_percent        = 1000;
        fetch_ready_percent = 100;
        host_delay          = 20;
      end
      "starved_retire": begin
        job_gap             = 600;
        junk_percent        = 1000;
        fetch_ready_percent = 100;
        host_delay          = 20;
        cycles              = 80_000;
      end
      "meet": begin
        meet           = 1'b1;
        active_count   = 4;
        host_delay     = 40;
        bad_percent    = 20;
        job_gap        = 8;
        restart_one_in = 3;
        enable_toggle  = 5000;
      end
      "reset_traffic", "reset_traffic_one": begin
        bad_percent = 10;
        junk_percent = 10;
        reset_count = 3;
      end
      "late_record": begin
        active_count      = 6;
        host_delay        = 40;
        bad_percent       = 10;
        job_gap           = 16;
        late_hold_percent = 30;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  task automatic require(int count, int least, string what);
    if (count < least) fail($sformatf("%s seen %0d times, fewer than %0d", what, count, least));
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  int reset_at [$];

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "steady";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/tx_input/vectors";
    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = 0;
    void'($urandom(seed));
    configure();

    // Active channels, spread over the whole range
    for (int i = 0; i < active_count; i++) begin
      int channel;
      channel = (active_count >= CHANNELS) ? i : int'($urandom_range(CHANNELS - 1));
      if (!(channel inside {active})) active.push_back(channel);
    end
    for (int c = 0; c < CHANNELS; c++) begin
      model_enabled[c] = (c inside {active});
      channel_enabled[c] = model_enabled[c];
      restart_due[c] = 1'b0;
      job_busy[c] = 1'b0;
      retire_busy[c] = 1'b0;
      in_flight[c] = 1'b0;
      mod_running[c] = 1'b0;
      mod_timing[c] = '0;
    end
    model_reset();
    errors = 0;
    now = 0;
    promised = 0;
    pops_now = 0;
    pops_last = 0;
    stall_left = 0;
    low_run = 0;
    low_in_window = 0;
    presenting = 1'b0;
    in_reset = 1'b0;
    fetch_seen = 1'b0;
    request_seen = 1'b0;
    fetch_latency = 1_000_000;
    fetch_latency_max = 0;
    record_clocks = 0;
    low_clocks = 0;
    done_latency = 1_000_000;
    request_latency = 1_000_000;
    traffic = 1'b1;
    for (int i = 0; i < reset_count; i++) reset_at.push_back((i + 1) * cycles / (reset_count + 1)
                                                             + int'($urandom_range(500)));

    rst_n            = 1'b0;
    s_axis_tvalid    = 1'b0;
    s_axis_tdata     = '0;
    m_req_tready     = 1'b0;
    job_port.valid   = 1'b0;
    job_port.desc    = '0;
    fetch_port.ready = 1'b0;
    retire_port.valid = 1'b0;
    retire_port.channel = '0;
    retire_port.advance = '0;
    retire_port.running = 1'b0;
    retire_port.underrun_count = '0;
    retire_port.start_frame = '0;

    if (test_name == "advance_reference") check_advance_vectors();

    // The first jobs of every channel post its first requests
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      step();
      if (reset_at.size() != 0 && i == reset_at[0]) begin
        void'(reset_at.pop_front());
        reset_in_traffic();
      end
    end

    // Drain: no new jobs, the host answers everything
    traffic = 1'b0;
    begin
      int quiet;
      quiet = 0;
      for (int i = 0; i < WATCHDOG && quiet < 2000; i++) begin
        @(posedge clk);
        step();
        if (host_list.size() == 0 && retire_plans.size() == 0 && fetch_expect.size() == 0
            && job_waiting.size() == 0
            && retire_order.size() == 0 && request_expect.size() == 0 && !presenting
            && !job_port.valid) begin
          quiet++;
        end else begin
          quiet = 0;
        end
      end
      if (quiet < 2000) fail("traffic did not drain");
    end
    if (drop_expect.size() != 0) fail($sformatf("%0d drop events missing", drop_expect.size()));
    for (int c = 0; c < CHANNELS; c++) begin
      if (late_owed[c] != 0) fail($sformatf("channel %0d: %0d late drops not posted", c, late_owed[c]));
    end

    // Every feature of the test was exercised
    $display("written %0d, drops %0d %0d %0d %0d, fetches %0d, restarts %0d, dones %0d,",
             count_written, count_drops[0], count_drops[1], count_drops[2], count_drops[3],
             count_fetches, count_restarts, count_dones);
    $display("requests %0d, waits %0d, base past next request %0d, resets %0d, first records %0d",
             count_requests, count_waits, count_behind, count_resets, count_first_records);
    $display("shortest latencies: job to fetch %0d, retire to done %0d, done to request %0d",
             fetch_latency, done_latency, request_latency);
    $display("longest job to fetch %0d, records %0d and ready low %0d in %0d clocks",
             fetch_latency_max, record_clocks, low_clocks, now);
    $display("records meeting a job %0d, a job end %0d", count_meet_jobs, count_meet_retires);
    $display("late blocks written %0d, dropped at the job end %0d, kept %0d",
             count_late_written, count_late_dropped, count_late_kept);
    if (test_name != "advance_reference") begin
      require(count_written, 100, "written records");
      require(count_fetches, 50, "fetches");
      require(count_restarts, 1, "restarts");
      require(count_requests, 100, "requests");
    end
    case (test_name)
      "misbehave": begin
        require(count_drops[0], 10, "disabled drops");
        require(count_drops[1], 10, "generation drops");
        require(count_drops[2], 10, "window drops");
        require(count_drops[3], 10, "duplicate drops");
      end
      "forwarding": require(count_drops[3], 10, "duplicate drops");
      "full_rate": begin
        if (fetch_latency_max > 20) fail($sformatf("a job waited %0d clocks for its fetch",
                                                   fetch_latency_max));
        require(record_clocks, cycles * 118 / 128, "record clocks");
        if (low_clocks != TX_FETCH_BLOCKS * count_fetches) begin
          fail($sformatf("s_axis_tready low %0d clocks for %0d jobs", low_clocks, count_fetches));
        end
      end
      "starved_retire": require(low_clocks - TX_FETCH_BLOCKS * count_fetches, 20,
                                "job-end clocks taken from the records");
      "meet": begin
        require(count_meet_jobs, 20, "records in the clocks of a channel's job");
        require(count_meet_retires, 20, "records in the clocks of a channel's job end");
      end
      "fifo_full": require(count_waits, 10, "requests waiting for a later job");
      "late_record": begin
        require(count_late_dropped, 20, "late blocks dropped at their job end");
        require(count_late_kept, 20, "late blocks kept for the next job");
      end
      "reset_traffic", "reset_traffic_one": begin
        require(count_resets, reset_count, "resets");
        require(count_first_records, reset_count, "records in the first clock after reset");
      end
      default: begin
      end
    endcase

    if (errors != 0) begin
      $fatal(1, "TEST FAILED %s with %0d errors", test_name, errors);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
