// =============================================================================
// tb_tx_scheduler.sv : transmit scheduler testbench with bank and sink stubs
// =============================================================================

module tb_tx_scheduler;

  import gdc_pkg::*;
  import gdc_tx_pkg::*;

  localparam int CHAN_INDEX_W   = CHANNEL_W + 2;
  localparam int STATUS_INDEX_W = CHANNEL_W + 1;
  localparam int PLANS_MAX      = 32;
  localparam int BLOCK_KEYS     = 4 * 256 * SUBBANDS;
  localparam int SLOT_SHIFT     = $clog2(TX_SLOT_PFB_FRAMES);
  localparam longint WATCHDOG   = 64'd40_000_000;

  // A block's last job must be taken this long before the bank's first read
  // of the block: placement (576), the inverse job (1,024), its output (1,088)
  // and the job itself (128). It holds while the stubs report done within 384
  // clocks and release within 1,400.
  localparam int DEADLINE_MARGIN = 576 + 1024 + 1088 + 128;
  localparam int DONE_BOUND      = 384;

  // Longest PFB frame of the bank stub, for the time limits of waits
  localparam int PFB_CLOCKS_LIMIT = 1000;

  // Output FIFO level at which the bank can start a PFB frame
  localparam int LEVEL_FOR_TICK = TX_OUT_FIFO_DEPTH - TX_BANK_OUTPUTS;

  logic clk = 1'b0;
  logic rst_n;
  logic run;

  always #5 clk = !clk;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  gdc_tx_timeline_if                        timeline (.clk(clk));
  gdc_tx_job_if                             job (.clk(clk));
  gdc_tx_inverse_if                         inverse (.clk(clk));
  gdc_tx_done_if                            done (.clk(clk));
  gdc_access_if #(.INDEX_W(CHAN_INDEX_W))   chan_access (.clk(clk));
  gdc_access_if #(.INDEX_W(STATUS_INDEX_W)) status_access (.clk(clk));
  gdc_event_if                              events (.clk(clk));

  logic                       commit_request;
  logic                       commit_pending;
  logic                       commit_applied;
  logic                       commit_rejected;
  logic [3:0]                 reject_reason;
  logic [CHANNEL_FIELD_W-1:0] reject_index;
  logic [CHANNELS-1:0]        channel_enabled;
  logic                       running;

  gdc_tx_scheduler u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (run),
    .timeline        (timeline),
    .job             (job),
    .inverse         (inverse),
    .done            (done),
    .chan_access     (chan_access),
    .status_access   (status_access),
    .commit_request  (commit_request),
    .commit_pending  (commit_pending),
    .commit_applied  (commit_applied),
    .commit_rejected (commit_rejected),
    .reject_reason   (reject_reason),
    .reject_index    (reject_index),
    .channel_enabled (channel_enabled),
    .running         (running),
    .events          (events)
  );

  // ===========================================================================
  // State
  // ===========================================================================

  string   test_name;
  int      reset_clocks;
  int      seed;
  int      errors;
  longint  cycle;
  int      epoch;

  // Stub settings
  int tick_base;
  int consumer_jitter;
  int consumer_fast;
  int done_delay;
  int done_jitter;
  int release_delay;
  int stall_percent;

  // Issue timeline as the bank announces it
  int      issue_epoch;
  int      issue_frame_now;
  int      issue_slot_now;
  longint  slot_clock [BLOCK_KEYS];
  longint  read_clock [BLOCK_KEYS];
  int      pool_waits;

  // Plans applied, keyed by epoch and first frame
  tx_chan_entry_t shadow     [CHANNELS];
  tx_chan_entry_t plan_table [PLANS_MAX][CHANNELS];
  int             plan_epoch [PLANS_MAX];
  int             plan_frame [PLANS_MAX];
  int             plans;

  // Observed blocks
  int      block_jobs     [BLOCK_KEYS][$];
  bit      block_restart  [BLOCK_KEYS][$];
  bit      block_seen     [BLOCK_KEYS];
  bit      block_inverse  [BLOCK_KEYS];
  bit      block_empty    [BLOCK_KEYS];
  int      block_spectrum [BLOCK_KEYS];
  longint  block_last     [BLOCK_KEYS];
  int      late_checked;
  bit      block_matched  [BLOCK_KEYS];
  int      retries_seen;
  int      jobs_seen;
  int      inverse_seen;

  // Job activity before a rise of running
  localparam int DRAIN_CLOCKS = 8192;
  bit      running_seen;
  longint  last_activity;

  // Channel state seen by the stubs
  longint  last_done_clock  [CHANNELS];
  longint  prior_done_clock [BLOCK_KEYS][$];
  int      status_serial;
  tx_status_t status_stored [CHANNELS];
  bit      status_blank     [CHANNELS];
  bit      status_armed     [CHANNELS];

  // Commit results
  int      events_applied;
  int      events_rejected;
  logic [27:0] last_applied_info;
  logic [27:0] last_rejected_info;

  function automatic int block_key(int block_epoch, int frame, int subband);
    return ((block_epoch % 4) * 256 + (frame % 256)) * SUBBANDS + subband;
  endfunction

  function automatic int reverse(int value);
    int result = 0;
    for (int bit_index = 0; bit_index < SUBBAND_W; bit_index++) begin
      if (value & (1 << bit_index)) result |= 1 << (SUBBAND_W - 1 - bit_index);
    end
    return result;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("[%0d] ERROR %s", cycle, message);
  endtask

  // A commit restarts a channel it enables or whose modulation or rate step
  // it changes
  function automatic bit restarts(tx_chan_entry_t old_entry, tx_chan_entry_t new_entry);
    if (!new_entry.enable) return 1'b0;
    if (!old_entry.enable) return 1'b1;
    return (old_entry.mod != new_entry.mod) || (old_entry.rate_step != new_entry.rate_step);
  endfunction

  // Plan of a job of this epoch and frame
  function automatic int plan_of(int job_epoch, int frame);
    int found = -1;
    for (int index = 0; index < plans; index++) begin
      if ((plan_epoch[index] < job_epoch)
          || ((plan_epoch[index] == job_epoch) && (plan_frame[index] <= frame))) begin
        found = index;
      end
    end
    return found;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Bank timeline stub
  // ===========================================================================

  bit     bank_on;
  int     bank_pfb_frame;
  int     bank_frame;
  int     fifo_level;
  longint last_tick;
  longint consumer_start;
  longint consumer_takes;
  longint next_take;
  longint consumer_credit;

  // Fast consumer: a bucket of 8 samples refilled at one sample per 7.485
  // clocks, in thousandths of a clock
  localparam int FAST_TAKE  = 7485;
  localparam int FAST_BURST = 8;

  // The consumer takes one sample per 7.5 clocks, each take up to
  // consumer_jitter clocks late, or as fast as the load check's bound allows,
  // and a take that finds the level at 0 is lost.
  // The bank ticks when tick_base clocks have passed and the level leaves room
  // for a PFB frame.
  always @(posedge clk) begin
    timeline.tick <= 1'b0;
    if (!rst_n || !running) begin
      bank_on          <= 1'b0;
      timeline.running <= 1'b0;
    end else begin
      timeline.running <= 1'b1;
      if (!bank_on) begin
        bank_on        <= 1'b1;
        bank_pfb_frame <= 0;
        bank_frame     <= 0;
        fifo_level      = 0;
        last_tick       = cycle + 2 - tick_base;
        consumer_start  = cycle + 2;
        consumer_takes  = 0;
        next_take       = consumer_start;
        consumer_credit = FAST_BURST * FAST_TAKE;
      end else begin
        if (consumer_fast != 0) begin
          consumer_credit = (consumer_credit + 1000 > FAST_BURST * FAST_TAKE) ? FAST_BURST * FAST_TAKE
                                                                              : consumer_credit + 1000;
          if ((consumer_credit >= FAST_TAKE) && (fifo_level > 0)) begin
            fifo_level--;
            consumer_credit -= FAST_TAKE;
          end
        end else if (cycle >= next_take) begin
          if (fifo_level > 0) fifo_level--;
          consumer_takes++;
          next_take = consumer_start + (consumer_takes * 15) / 2 + $urandom_range(0, consumer_jitter);
        end
        if ((cycle - last_tick >= tick_base) && (fifo_level <= LEVEL_FOR_TICK)) begin
          int bank_slot;
          int lead_slot;
          fifo_level += TX_BANK_OUTPUTS;
          last_tick = cycle;
          timeline.tick      <= 1'b1;
          timeline.pfb_frame <= TX_PFB_FRAME_W'(bank_pfb_frame);
          timeline.frame     <= FRAME_NUMBER_W'(bank_frame);
          if (bank_pfb_frame % TX_SLOT_PFB_FRAMES == 0) begin
            bank_slot = bank_pfb_frame >> SLOT_SHIFT;
            lead_slot = bank_slot + TX_LEAD;
            issue_epoch     <= epoch;
            issue_slot_now  <= lead_slot % SLOTS;
            issue_frame_now <= bank_frame + lead_slot / SLOTS;
            slot_clock[block_key(epoch, bank_frame + lead_slot / SLOTS, reverse(lead_slot % SLOTS))] <= cycle;
            read_clock[block_key(epoch, bank_frame, reverse(bank_slot))] <= cycle;
          end
          if (bank_pfb_frame == TX_FRAME_PFB_FRAMES - 1) begin
            bank_pfb_frame <= 0;
            bank_frame     <= bank_frame + 1;
          end else begin
            bank_pfb_frame <= bank_pfb_frame + 1;
          end
        end
      end
    end
  end

  // Walks that wait for a free spectrum
  always @(posedge clk) begin
    if (rst_n && (u_dut.u_issue.walk_state == u_dut.u_issue.WALK_CLAIM) && running
        && !u_dut.u_issue.pool_free) begin
      pool_waits++;
    end
  end

  // ===========================================================================
  // Downstream stubs
  // ===========================================================================

  typedef struct {
    longint     due;
    int         channel;
    tx_status_t status;
  } done_t;

  typedef struct {
    longint due;
    int     spectrum;
  } release_t;

  done_t    done_queue [$];
  release_t release_queue [$];
  bit       spectrum_open [TX_POOL];
  int       spectrum_jobs [TX_POOL];

  always @(posedge clk) begin
    job.ready     <= rst_n && ($urandom_range(0, 99) >= stall_percent);
    inverse.ready <= rst_n && ($urandom_range(0, 99) >= stall_percent);
  end

  // Channel jobs
  always @(posedge clk) begin
    if (rst_n && job.valid && job.ready) begin
      tx_job_desc_t   desc;
      int             key;
      int             plan;
      tx_chan_entry_t entry;
      done_t          report;
      desc = job.desc;
      key  = block_key(epoch, desc.frame, desc.subband);
      jobs_seen++;

      block_seen[key] = 1'b1;
      block_last[key] = cycle;
      block_jobs[key].push_back(desc.channel);
      block_restart[key].push_back(desc.restart);
      prior_done_clock[key].push_back(last_done_clock[desc.channel]);
      if (block_inverse[key]) fail($sformatf("job of channel %0d after the inverse job of its block", desc.channel));
      if (block_jobs[key].size() == 1) block_spectrum[key] = desc.spectrum;
      else if (block_spectrum[key] != desc.spectrum) fail("jobs of one block in two spectra");
      if (!spectrum_open[desc.spectrum]) begin
        spectrum_open[desc.spectrum] = 1'b1;
        spectrum_jobs[desc.spectrum] = 0;
      end
      spectrum_jobs[desc.spectrum]++;

      // Fields from the plan of the job's frame
      plan = plan_of(epoch, desc.frame);
      if (plan < 0) begin
        fail($sformatf("job of channel %0d with no plan", desc.channel));
      end else begin
        entry = plan_table[plan][desc.channel];
        if (!entry.enable || (entry.subband != SUBBAND_FIELD_W'(desc.subband))
            || (entry.bin_offset != desc.bin_offset) || (entry.profile != desc.profile)
            || (entry.fine_freq != desc.fine_freq) || (entry.gain != desc.gain)
            || (entry.rate_step != desc.rate_step) || (entry.mod != desc.mod)) begin
          fail($sformatf("job of channel %0d frame %0d: descriptor does not match plan %0d",
                         desc.channel, desc.frame, plan));
        end
        if (status_blank[desc.channel] && (plan == plans - 1)) begin
          status_armed[desc.channel] = 1'b1;
        end
      end

      // The status names its job in both words
      status_serial++;
      report.due     = cycle + done_delay + $urandom_range(0, done_jitter);
      report.channel = desc.channel;
      report.status  = '0;
      report.status.running        = 1'b1;
      report.status.level          = 4'(desc.channel);
      report.status.underrun_count = TX_COUNT_W'(status_serial);
      report.status.drop_count     = TX_COUNT_W'(status_serial);
      report.status.start_frame    = desc.frame;
      report.status.generation     = TX_GENERATION_W'(status_serial);
      begin
        int place;
        place = done_queue.size();
        while ((place > 0) && (done_queue[place-1].due > report.due)) place--;
        done_queue.insert(place, report);
      end
    end
  end

  // Done reports, at most one per clock
  always @(posedge clk) begin
    done.valid <= 1'b0;
    if (rst_n && (done_queue.size() != 0) && (done_queue[0].due <= cycle)) begin
      done_t report;
      report = done_queue.pop_front();
      done.valid   <= 1'b1;
      done.channel <= CHANNEL_W'(report.channel);
      done.status  <= report.status;
      last_done_clock[report.channel] = cycle + 1;
      status_stored[report.channel]   = report.status;
      if (status_armed[report.channel]) begin
        status_blank[report.channel] = 1'b0;
        status_armed[report.channel] = 1'b0;
      end
    end
  end

  // Inverse jobs and spectrum releases
  always @(posedge clk) begin
    inverse.release_valid <= 1'b0;
    if (rst_n && inverse.valid && inverse.ready) begin
      tx_inverse_desc_t desc;
      int               key;
      desc = inverse.desc;
      key  = block_key(epoch, desc.frame, desc.subband);
      inverse_seen++;
      if (block_inverse[key]) fail($sformatf("two inverse jobs for sub-band %0d frame %0d", desc.subband, desc.frame));
      block_inverse[key] = 1'b1;
      block_empty[key]   = desc.empty;
      block_seen[key]    = 1'b1;
      if (desc.empty) begin
        if ((inverse.jobs != 0) || (block_jobs[key].size() != 0)) fail("empty inverse job with channel jobs");
      end else begin
        if (int'(inverse.jobs) != block_jobs[key].size()) begin
          fail($sformatf("inverse job of sub-band %0d frame %0d counts %0d jobs, %0d issued",
                         desc.subband, desc.frame, inverse.jobs, block_jobs[key].size()));
        end
        if ((block_jobs[key].size() != 0) && (block_spectrum[key] != desc.spectrum)) fail("inverse job names another spectrum");
        if (!spectrum_open[desc.spectrum] || (spectrum_jobs[desc.spectrum] != int'(inverse.jobs))) begin
          fail($sformatf("spectrum %0d holds %0d jobs for an inverse job of %0d", desc.spectrum,
                         spectrum_jobs[desc.spectrum], inverse.jobs));
        end
        release_queue.push_back('{due: cycle + release_delay, spectrum: desc.spectrum});
      end
    end
    if (rst_n && (release_queue.size() != 0) && (release_queue[0].due <= cycle)) begin
      release_t item;
      item = release_queue.pop_front();
      inverse.release_valid    <= 1'b1;
      inverse.release_spectrum <= TX_POOL_BUF_W'(item.spectrum);
      spectrum_open[item.spectrum] = 1'b0;
    end
  end

  // Events
  always @(posedge clk) begin
    if (rst_n && events.valid) begin
      if (events.entry.kind == event_type_e'(TX_EVENT_COMMIT_APPLIED)) begin
        events_applied++;
        last_applied_info = events.entry.info;
      end else if (events.entry.kind == event_type_e'(TX_EVENT_COMMIT_REJECTED)) begin
        events_rejected++;
        last_rejected_info = events.entry.info;
      end else begin
        fail($sformatf("unexpected event kind %0d", events.entry.kind));
      end
    end
  end

  // ===========================================================================
  // Register-side driver
  // ===========================================================================

  task automatic chan_access_word(bit write, int channel, int word, logic [31:0] wdata,
                                  output logic [31:0] rdata, output bit error);
    chan_access.req   <= 1'b1;
    chan_access.write <= write;
    chan_access.index <= CHAN_INDEX_W'(channel * 4 + word);
    chan_access.wdata <= wdata;
    do @(posedge clk); while (!chan_access.done);
    rdata = chan_access.rdata;
    error = chan_access.error;
    chan_access.req <= 1'b0;
    @(posedge clk);
  endtask

  task automatic status_read(int channel, int word, output logic [31:0] rdata, output bit error);
    status_access.req   <= 1'b1;
    status_access.write <= 1'b0;
    status_access.index <= STATUS_INDEX_W'(channel * 2 + word);
    status_access.wdata <= '0;
    do @(posedge clk); while (!status_access.done);
    rdata = status_access.rdata;
    error = status_access.error;
    status_access.req <= 1'b0;
    @(posedge clk);
  endtask

  task automatic chan_write(int channel, logic [31:0] words [3]);
    logic [31:0] rdata;
    bit          error;
    for (int word = 0; word < 3; word++) begin
      chan_access_word(1'b1, channel, word, words[word], rdata, error);
      if (error) fail($sformatf("CHAN write of channel %0d word %0d refused", channel, word));
    end
    shadow[channel] = tx_chan_entry_t'({words[0][0], words[0][6:4], words[0][15:8], words[0][25:16],
                                        words[0][30:28], words[1][15:0], words[1][31:16], words[2][19:0]});
  endtask

  task automatic chan_check(int channel, logic [31:0] expected [3]);
    logic [31:0] rdata;
    bit          error;
    for (int word = 0; word < 3; word++) begin
      chan_access_word(1'b0, channel, word, '0, rdata, error);
      if (error || (rdata != expected[word])) begin
        fail($sformatf("CHAN read of channel %0d word %0d: %h, expected %h", channel, word, rdata, expected[word]));
      end
    end
  endtask

  // STATUS expected from the stored reports and the blank rule
  function automatic tx_status_t status_expected(int channel);
    int plan;
    plan = plans - 1;
    if ((plan < 0) || !plan_table[plan][channel].enable || status_blank[channel]) return '0;
    return status_stored[channel];
  endfunction

  task automatic status_check(int channel);
    logic [31:0] low;
    logic [31:0] high;
    bit          error;
    tx_status_t  value_before;
    tx_status_t  value_after;
    value_before = status_expected(channel);
    status_read(channel, 0, low, error);
    if (error) fail("STATUS read refused");
    status_read(channel, 1, high, error);
    if (error) fail("STATUS read refused");
    value_after = status_expected(channel);
    if (({high, low} != value_before) && ({high, low} != value_after)) begin
      fail($sformatf("STATUS of channel %0d: %h, expected %h or %h", channel, {high, low}, value_before, value_after));
    end
  endtask

  // Back-to-back snapshots while the channel's jobs store status
  task automatic status_snapshots(int channel, int clocks);
    longint finish;
    int     reads;
    logic [31:0] low;
    logic [31:0] high;
    bit          error;
    tx_status_t  snapshot;
    finish = cycle + clocks;
    reads  = 0;
    while (cycle < finish) begin
      status_read(channel, 0, low, error);
      status_read(channel, 1, high, error);
      snapshot = tx_status_t'({high, low});
      reads++;
      if ((snapshot != '0) && ((snapshot.underrun_count != snapshot.drop_count)
                               || (snapshot.level != 4'(channel)))) begin
        fail($sformatf("STATUS snapshot of channel %0d mixes two jobs: %h", channel, snapshot));
      end
    end
    $display("%0d snapshots of channel %0d", reads, channel);
  endtask

  // ===========================================================================
  // Commit
  // ===========================================================================

  task automatic commit_pulse();
    @(posedge clk);
    commit_request <= 1'b1;
    @(posedge clk);
    commit_request <= 1'b0;
    @(posedge clk);
    if (!commit_pending) fail("commit not pending after the request");
  endtask

  task automatic wait_commit(bit applied, int value0, int value1);
    longint limit;
    int     applied_before;
    int     rejected_before;
    applied_before  = events_applied;
    rejected_before = events_rejected;
    limit = cycle + 4 * SLOTS * TX_SLOT_PFB_FRAMES * PFB_CLOCKS_LIMIT;
    while (commit_pending && (cycle < limit)) @(posedge clk);
    repeat (4) @(posedge clk);
    if (commit_pending) begin
      fail("commit still pending after three frames");
      return;
    end
    if (applied) begin
      if (!commit_applied || commit_rejected) begin
        fail($sformatf("commit rejected with reason %0d channel %0d, expected applied", reject_reason, reject_index));
        return;
      end
      if ((events_applied != applied_before + 1) || (last_applied_info[7:0] != 8'(value0))
          || (last_applied_info[8] != value1[0])) begin
        fail($sformatf("commit-applied event %h, expected frame %0d immediate %0d", last_applied_info, value0, value1));
      end
      plan_table[plans] = shadow;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (!shadow[channel].enable) plan_table[plans][channel] = '0;
      end
      plan_epoch[plans] = value1[0] ? epoch + 1 : epoch;
      plan_frame[plans] = value1[0] ? 0 : issue_frame_now + ((value0 - issue_frame_now) & 8'hFF);
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if ((plans == 0) || restarts(plan_table[plans-1][channel], plan_table[plans][channel])) begin
          status_blank[channel] = 1'b1;
          status_armed[channel] = 1'b0;
        end
        if (channel_enabled[channel] != plan_table[plans][channel].enable) begin
          fail($sformatf("channel_enabled of channel %0d is %0d", channel, channel_enabled[channel]));
        end
      end
      plans++;
    end else begin
      if (commit_applied || !commit_rejected || (reject_reason != 4'(value0)) || (reject_index != 11'(value1))) begin
        fail($sformatf("commit result applied %0d rejected %0d reason %0d channel %0d, expected reason %0d channel %0d",
                       commit_applied, commit_rejected, reject_reason, reject_index, value0, value1));
      end
      if ((events_rejected != rejected_before + 1) || (last_rejected_info[3:0] != 4'(value0))
          || (last_rejected_info[14:4] != 11'(value1))) begin
        fail($sformatf("commit-rejected event %h", last_rejected_info));
      end
    end
  endtask

  // ===========================================================================
  // Reset and RUN
  // ===========================================================================

  task automatic clear_stubs();
    done_queue.delete();
    release_queue.delete();
    last_activity = 0;
    for (int buffer = 0; buffer < TX_POOL; buffer++) begin
      spectrum_open[buffer] = 1'b0;
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      shadow[channel]          = '0;
      status_blank[channel]    = 1'b0;
      status_armed[channel]    = 1'b0;
      status_stored[channel]   = '0;
      last_done_clock[channel] = 0;
    end
    plans = 0;
  endtask

  // An access of each kind starts in the first clock after reset
  task automatic do_reset();
    logic [31:0] chan_data;
    logic [31:0] status_data;
    bit          chan_error;
    bit          status_error;
    @(posedge clk);
    rst_n <= 1'b0;
    run   <= 1'b0;
    repeat (reset_clocks) @(posedge clk);
    clear_stubs();
    rst_n <= 1'b1;
    fork
      chan_access_word(1'b0, 0, 0, '0, chan_data, chan_error);
      status_read(1, 0, status_data, status_error);
    join
    if (chan_error || (chan_data != '0)) fail("CHAN read value_after reset is not zero");
    if (status_error || (status_data != '0)) fail("STATUS read value_after reset is not zero");
  endtask

  task automatic set_run(bit value);
    @(posedge clk);
    run <= value;
    @(posedge clk);
  endtask

  // A run starts when the scheduler grants the rise, and only once the stubs
  // have seen nothing of the run before for the drain time
  always @(posedge clk) begin
    running_seen <= rst_n && running;
    if (rst_n && running && !running_seen) begin
      epoch++;
      if ((done_queue.size() != 0) || (release_queue.size() != 0) || job.valid || inverse.valid) begin
        fail("running rose with work of the earlier run outstanding");
      end
      for (int buffer = 0; buffer < TX_POOL; buffer++) begin
        if (spectrum_open[buffer]) fail($sformatf("running rose with spectrum %0d held", buffer));
      end
      if ((last_activity != 0) && (cycle - last_activity < DRAIN_CLOCKS)) begin
        fail($sformatf("running rose %0d clocks after the last job activity", cycle - last_activity));
      end
    end
    if (rst_n && ((job.valid && job.ready) || done.valid || inverse.release_valid || (inverse.valid && inverse.ready))) begin
      last_activity = cycle;
    end
  end

  task automatic wait_slot(int wait_epoch, int frame, int slot);
    longint limit;
    limit = cycle + longint'(frame + 2) * SLOTS * TX_SLOT_PFB_FRAMES * PFB_CLOCKS_LIMIT;
    while (!((issue_epoch == wait_epoch) && ((issue_frame_now > frame)
             || ((issue_frame_now == frame) && (issue_slot_now >= slot))))) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail($sformatf("issue slot %0d of frame %0d never came", slot, frame));
        return;
      end
    end
  endtask

  // ===========================================================================
  // Block comparison
  // ===========================================================================

  int expect_retries;
  bit expect_pool_wait;
  int check_epoch [$];
  int check_first [$];
  int check_last  [$];

  function automatic bit checked(int block_epoch, int frame);
    for (int index = 0; index < check_epoch.size(); index++) begin
      if ((check_epoch[index] == block_epoch) && (frame >= check_first[index]) && (frame <= check_last[index])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Passed-over channels follow the rest of the list, each of them in flight
  // when the issue slot of its block began
  task automatic compare_block(int block_epoch, int frame, int subband, bit empty, int channels [$],
                               bit restarts [$]);
    int  key;
    int  position;
    int  last_index;
    int  index;
    bit  in_order;
    key = block_key(block_epoch, frame, subband);
    block_matched[key] = 1'b1;
    if (!block_seen[key] || !block_inverse[key]) begin
      fail($sformatf("epoch %0d frame %0d sub-band %0d: block missing (jobs %0d, inverse %0d)", block_epoch, frame,
                     subband, block_jobs[key].size(), block_inverse[key]));
      return;
    end
    if (block_empty[key] != empty) fail($sformatf("epoch %0d frame %0d sub-band %0d: empty %0d, expected %0d",
                                                  block_epoch, frame, subband, block_empty[key], empty));
    if (block_jobs[key].size() != channels.size()) begin
      fail($sformatf("epoch %0d frame %0d sub-band %0d: %0d jobs, expected %0d", block_epoch, frame, subband,
                     block_jobs[key].size(), channels.size()));
      return;
    end
    last_index = -1;
    in_order   = 1'b1;
    for (position = 0; position < channels.size(); position++) begin
      int found[$];
      found = channels.find_first_index(item) with (item == block_jobs[key][position]);
      if (found.size() == 0) begin
        fail($sformatf("epoch %0d frame %0d sub-band %0d: channel %0d not in the list", block_epoch, frame, subband,
                       block_jobs[key][position]));
        return;
      end
      index = found[0];
      if (block_restart[key][position] != restarts[index]) begin
        fail($sformatf("epoch %0d frame %0d sub-band %0d: channel %0d restart %0d, expected %0d", block_epoch, frame,
                       subband, channels[index], block_restart[key][position], restarts[index]));
      end
      if (in_order && (index < last_index)) in_order = 1'b0;
      if (in_order) begin
        last_index = index;
      end else if (prior_done_clock[key][position] <= slot_clock[key]) begin
        fail($sformatf("epoch %0d frame %0d sub-band %0d: channel %0d out of order but idle at the slot",
                       block_epoch, frame, subband, channels[index]));
      end
    end
    if (!in_order) retries_seen++;

    if ((channels.size() != 0) && (done_delay + done_jitter <= DONE_BOUND) && (release_delay <= 1400)) begin
      late_checked++;
      if (read_clock[key] <= slot_clock[key]) begin
        fail($sformatf("epoch %0d frame %0d sub-band %0d: the bank never reached the block", block_epoch, frame,
                       subband));
      end else if (block_last[key] + DEADLINE_MARGIN > read_clock[key]) begin
        fail($sformatf("epoch %0d frame %0d sub-band %0d: last job %0d clocks after its issue slot, %0d before the first read",
                       block_epoch, frame, subband, block_last[key] - slot_clock[key],
                       read_clock[key] - block_last[key]));
      end
    end
  endtask

  // ===========================================================================
  // Script
  // ===========================================================================

  task automatic run_script(string name);
    string       directory;
    string       command;
    int          fd;
    int          value [4];
    logic [31:0] words [3];
    bit          expect_applied;
    int          expect_value [2];
    int          blocks;

    if (!$value$plusargs("vectors=%s", directory)) directory = "build/tx_scheduler/vectors";
    fd = $fopen({directory, "/", name, ".txt"}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s/%s.txt", directory, name));
      return;
    end
    expect_retries   = 0;
    expect_pool_wait = 1'b0;
    blocks           = 0;

    // Commands up to "end"
    while ($fscanf(fd, "%s", command) == 1) begin
      if (command == "end") break;
      case (command)
        "config": begin
          void'($fscanf(fd, "%d %d %d %d %d %d %d", tick_base, consumer_jitter, consumer_fast, done_delay,
                        done_jitter, release_delay, stall_percent));
        end
        "chan": begin
          void'($fscanf(fd, "%d %d %d %d", value[0], words[0], words[1], words[2]));
          chan_write(value[0], words);
        end
        "chanread": begin
          void'($fscanf(fd, "%d %d %d %d", value[0], words[0], words[1], words[2]));
          chan_check(value[0], words);
        end
        "commit": commit_pulse();
        "expect_applied": begin
          void'($fscanf(fd, "%d %d", expect_value[0], expect_value[1]));
          expect_applied = 1'b1;
        end
        "expect_rejected": begin
          void'($fscanf(fd, "%d %d", expect_value[0], expect_value[1]));
          expect_applied = 1'b0;
        end
        "wait_commit": wait_commit(expect_applied, expect_value[0], expect_value[1]);
        "run": begin
          void'($fscanf(fd, "%d", value[0]));
          set_run(value[0] != 0);
        end
        "wait_slot": begin
          void'($fscanf(fd, "%d %d %d", value[0], value[1], value[2]));
          wait_slot(value[0], value[1], value[2]);
        end
        "wait_clocks": begin
          void'($fscanf(fd, "%d", value[0]));
          repeat (value[0]) @(posedge clk);
        end
        "check": begin
          void'($fscanf(fd, "%d %d %d", value[0], value[1], value[2]));
          check_epoch.push_back(value[0]);
          check_first.push_back(value[1]);
          check_last.push_back(value[2]);
        end
        "status": begin
          void'($fscanf(fd, "%d", value[0]));
          status_check(value[0]);
        end
        "snapshot": begin
          void'($fscanf(fd, "%d %d", value[0], value[1]));
          status_snapshots(value[0], value[1]);
        end
        "expect_retries": void'($fscanf(fd, "%d", expect_retries));
        "expect_pool_wait": expect_pool_wait = 1'b1;
        "receiver": begin
          void'($fscanf(fd, "%d %d %d", value[0], value[1], value[2]));
          $display("%s: %0d bounded plans and switches that the receiver admits, %0d rejected by the reference, latest completion %0d clocks",
                   name, value[0], value[1], value[2]);
          if (value[1] != 0) fail($sformatf("the reference rejects %0d plans that the receiver admits", value[1]));
        end
        "reset": do_reset();
        default: $fatal(1, "%s: unknown command %s", name, command);
      endcase
    end
    set_run(1'b0);
    repeat (20000) @(posedge clk);

    // Expected blocks
    while ($fscanf(fd, "%s", command) == 1) begin
      int channels [$];
      bit restarts [$];
      if (command != "block") $fatal(1, "%s: unknown line %s", name, command);
      void'($fscanf(fd, "%d %d %d %d %d", value[0], value[1], value[2], value[3], expect_value[0]));
      for (int index = 0; index < expect_value[0]; index++) begin
        int channel;
        int restart;
        void'($fscanf(fd, "%d:%d", channel, restart));
        channels.push_back(channel);
        restarts.push_back(restart != 0);
      end
      compare_block(value[0], value[1], value[2], value[3] != 0, channels, restarts);
      blocks++;
    end
    $fclose(fd);

    // Nothing beyond the expected blocks in the checked frames
    for (int key = 0; key < BLOCK_KEYS; key++) begin
      int block_epoch;
      int frame;
      block_epoch = key / (256 * SUBBANDS);
      frame       = (key / SUBBANDS) % 256;
      if (block_seen[key] && !block_matched[key] && checked(block_epoch, frame)) begin
        fail($sformatf("epoch %0d frame %0d sub-band %0d: unexpected block of %0d jobs", block_epoch, frame,
                       key % SUBBANDS, block_jobs[key].size()));
      end
    end
    if (retries_seen < expect_retries) fail($sformatf("%0d blocks with a retry, expected %0d", retries_seen, expect_retries));
    if (expect_pool_wait && (pool_waits == 0)) fail("no walk waited for a spectrum");
    if (blocks == 0) fail("no block was checked");
    $display("%s: %0d blocks compared, %0d jobs, %0d inverse jobs, %0d blocks with a retry", name, blocks,
             jobs_seen, inverse_seen, retries_seen);
    $display("%s: %0d blocks checked against the bank's first read, %0d clocks of walks waiting for a spectrum",
             name, late_checked, pool_waits);
  endtask

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "full_load";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = 4;
    void'($urandom(seed));
    errors          = 0;
    cycle           = 0;
    epoch           = 0;
    issue_epoch     = -1;
    issue_frame_now = 0;
    issue_slot_now  = 0;
    retries_seen    = 0;
    late_checked    = 0;
    jobs_seen       = 0;
    inverse_seen    = 0;
    status_serial   = 0;
    events_applied  = 0;
    events_rejected = 0;
    tick_base       = 768;
    consumer_jitter = 0;
    consumer_fast   = 0;
    pool_waits      = 0;
    last_activity   = 0;
    stall_percent   = 0;
    commit_request  = 1'b0;
    chan_access.req     = 1'b0;
    chan_access.write   = 1'b0;
    chan_access.index   = '0;
    chan_access.wdata   = '0;
    status_access.req   = 1'b0;
    status_access.write = 1'b0;
    status_access.index = '0;
    status_access.wdata = '0;
    rst_n = 1'b0;
    run   = 1'b0;
    do_reset();
    run_script(test_name);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED %s with %0d errors", test_name, errors);
    end
  end

  initial begin
    #(WATCHDOG * 10);
    $fatal(1, "watchdog: %s did not finish in %0d clocks", test_name, WATCHDOG);
  end

endmodule
