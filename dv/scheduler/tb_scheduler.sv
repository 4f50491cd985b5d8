// =============================================================================
// tb_scheduler.sv : scheduler testbench with slot, pool and engine stubs
// =============================================================================

module tb_scheduler
  import gdc_pkg::*;
#(
  parameter int ADMIT_POOL   = SPEC_POOL,
  parameter int ADMIT_MARGIN = RETRY_MARGIN_H
);

  // The formal time base is stretched so that full-size context traffic fits
  localparam int TIME_STRETCH   = TIME_SCALED ? 8 : 1;
  localparam int TB_SLOT_CLOCKS = SLOT_CLOCKS * TIME_STRETCH;
  localparam int TB_SPECTRUM_CLOCKS = FWD_SPECTRUM_CLOCKS * TIME_STRETCH;
  localparam int PLANS_MAX      = 64;
  localparam int STARTS_MAX     = 4096;
  localparam int RELEASE_DELAY  = 3;
  localparam int FRAME_CLOCKS   = SLOTS * TB_SLOT_CLOCKS;
  localparam longint WATCHDOG   = 400 * longint'(FRAME_CLOCKS);
  localparam int COMMIT_BOUND   = 3 * FRAME_CLOCKS + 64 * CHANNELS + 200;
  // Build of the description with its read latency and pipeline, and the
  // request and event registers around it
  localparam int BUILD_BOUND    = 2 * CHANNELS + SUBBANDS + 4 * SLOTS + 64 + 4;
  localparam int CHAN_INDEX_W   = CHANNEL_W + 2;
  localparam int STATUS_INDEX_W = CHANNEL_W + 1;

  logic clk = 1'b0;
  logic rst_n;
  logic run;

  always #5 clk = !clk;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  gdc_slot_if                          slot (.clk(clk));
  gdc_spectrum_if                      spectrum (.clk(clk));
  gdc_job_if                           job (.clk(clk));
  gdc_credit_if                        credit (.clk(clk));
  gdc_ctx_if                           cond_ctx (.clk(clk));
  bit                                  cond_store_stalled;
  int                                  cond_store_quiet;
  gdc_ctx_if                           sym_ctx (.clk(clk));
  gdc_ctx_if                           status_ctx (.clk(clk));
  gdc_access_if #(.INDEX_W(CHAN_INDEX_W))   chan_access (.clk(clk));
  gdc_access_if #(.INDEX_W(STATUS_INDEX_W)) status_access (.clk(clk));
  gdc_event_if                         events (.clk(clk));

  logic                       commit_request;
  logic                       commit_pending;
  logic                       commit_applied;
  logic                       commit_rejected;
  reject_reason_e             reject_reason;
  logic [CHANNEL_FIELD_W-1:0] reject_index;

  gdc_scheduler #(
    .ADMIT_POOL  (ADMIT_POOL),
    .ADMIT_MARGIN(ADMIT_MARGIN)
  ) u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (run),
    .slot            (slot),
    .spectrum        (spectrum),
    .job             (job),
    .credit          (credit),
    .cond_ctx        (cond_ctx),
    .sym_ctx         (sym_ctx),
    .status_ctx      (status_ctx),
    .chan_access     (chan_access),
    .status_access   (status_access),
    .commit_request  (commit_request),
    .commit_pending  (commit_pending),
    .commit_applied  (commit_applied),
    .commit_rejected (commit_rejected),
    .reject_reason   (reject_reason),
    .reject_index    (reject_index),
    .events          (events)
  );

  // ===========================================================================
  // Common state
  // ===========================================================================

  longint      cycle;
  string       test_name;
  int          seed;
  int          errors;
  int          ready_percent;
  int          engine_delay;
  int          retry_seen;
  int          deferrals;
  int          pool_overruns;
  int          overrun_subband_seen;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    cycle = 0;
  end

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  function automatic chan_entry_t make_entry(bit enable, int subband, int bin_offset, int fine,
                                             int profile, int halfbands, int rate, int mod);
    chan_entry_t entry;
    entry.enable     = enable;
    entry.mod        = mod_e'(mod);
    entry.subband    = SUBBAND_FIELD_W'(subband);
    entry.bin_offset = BIN_OFFSET_W'(bin_offset);
    entry.fine_freq  = FINE_FREQ_W'(fine);
    entry.profile    = PROFILE_W'(profile);
    entry.halfbands  = HALFBANDS_W'(halfbands);
    entry.rate_step  = RATE_STEP_W'(rate);
    return entry;
  endfunction

  function automatic chan_entry_t normalized(chan_entry_t entry);
    return entry.enable ? entry : '0;
  endfunction

  function automatic int rev_bits(int value);
    int result = 0;
    for (int bit_index = 0; bit_index < SUBBAND_W; bit_index++) begin
      if (value[bit_index]) result |= 1 << (SUBBAND_W - 1 - bit_index);
    end
    return result;
  endfunction

  // ===========================================================================
  // Reference plans
  // ===========================================================================

  // Plan 0 of each reset epoch is the all-disabled plan
  chan_entry_t shadow_model [CHANNELS];
  chan_entry_t committed    [CHANNELS];
  chan_entry_t plan_entry   [PLANS_MAX][CHANNELS];
  longint      plan_from    [PLANS_MAX];
  int          plan_frame   [PLANS_MAX];
  int          plan_count;
  int          active_plan;
  longint      commit_cycle;
  longint      reset_cycle;
  bit          commit_idle;
  int          commit_epoch;
  int          applied_count;
  int          rejected_count;
  int          overrun_count;
  int          last_reject_reason;
  int          last_reject_index;

  // Restart and status expectations
  // A restart is owed to any job, to a job of a later run, or to a job at or
  // after the activation frame of the plan that changed the channel. Each RUN
  // rise queues its own run restart, because one not yet taken at the next
  // rise still goes to a late job of its own run.
  bit          restart_any     [CHANNELS];
  int          restart_run     [CHANNELS][$];
  bit          restart_new     [CHANNELS];
  int          restart_frame   [CHANNELS];
  int          restart_epoch   [CHANNELS];
  int          run_epoch;
  bit          hold_window;
  int          restart_count   [CHANNELS];
  bit          status_blank    [CHANNELS];
  int          status_change   [CHANNELS];
  longint      status_armed    [CHANNELS];
  logic [63:0] status_value    [CHANNELS];

  // Slot starts seen by the timer
  longint      start_cycle   [STARTS_MAX];
  int          start_slot    [STARTS_MAX];
  int          start_frame   [STARTS_MAX];
  int          start_subband [STARTS_MAX];
  int          start_count;
  int          start_epoch   [STARTS_MAX];

  function automatic int plan_at(longint when);
    int plan = 0;
    for (int index = 0; index < plan_count; index++) begin
      if (plan_from[index] <= when) plan = index;
    end
    return plan;
  endfunction

  function automatic bit plan_has(int plan, int subband);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (plan_entry[plan][channel].enable && (int'(plan_entry[plan][channel].subband) == subband))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void reset_models();
    plan_count  = 1;
    active_plan = 0;
    plan_from[0] = cycle;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      shadow_model[channel]  = '0;
      committed[channel]     = '0;
      plan_entry[0][channel] = '0;
      restart_any[channel]   = 1'b0;
      restart_run[channel].delete();
      restart_new[channel]   = 1'b0;
      status_blank[channel]  = 1'b0;
      status_armed[channel]  = -1;
    end
  endfunction

  // Activation seen through the commit-applied event
  function automatic void activate_plan(bit immediate, int frame);
    longint from = cycle;
    int     plan = plan_count;
    if (!immediate) begin
      from = -1;
      for (int index = start_count - 1; index >= 0; index--) begin
        if (start_slot[index] == 0 && start_frame[index] == frame) begin
          from = start_cycle[index];
          break;
        end
      end
      if (from < 0) fail($sformatf("applied at frame %0d without a frame boundary", frame));
    end
    if (plan >= PLANS_MAX) $fatal(1, "too many plans");
    plan_from[plan]  = from;
    plan_frame[plan] = frame;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      plan_entry[plan][channel] = committed[channel];
      if (restart_new[channel]) restart_any[channel] = 1'b1;
      restart_new[channel] = 1'b0;
      if (normalized(committed[channel]) != normalized(plan_entry[active_plan][channel])) begin
        if (immediate) begin
          restart_any[channel] = 1'b1;
        end else begin
          restart_new[channel]   = 1'b1;
          restart_frame[channel] = frame;
          restart_epoch[channel] = run_epoch;
        end
        status_blank[channel]  = 1'b1;
        status_change[channel] = plan;
        status_armed[channel]  = -1;
      end
    end
    plan_count  = plan + 1;
    active_plan = plan;
  endfunction

  // ===========================================================================
  // Slot timer stub
  // ===========================================================================

  int     slot_timer;
  int     slot_index;
  int     frame_number;
  int     prime_wait;
  logic   run_seen_timer;
  bit     start_run [STARTS_MAX];
  bit     issued_start [STARTS_MAX];

  always @(posedge clk) begin
    if (!rst_n) begin
      slot.start     <= 1'b0;
      slot.slot      <= '0;
      slot.subband   <= '0;
      slot.frame     <= '0;
      slot.primed    <= 1'b0;
      slot.done      <= 1'b0;
      slot_timer     <= 0;
      slot_index     <= 0;
      frame_number   <= 0;
      prime_wait     <= 0;
      run_seen_timer <= 1'b0;
    end else begin
      slot.start     <= 1'b0;
      run_seen_timer <= run;
      if (run && !run_seen_timer) begin
        prime_wait   <= 2 * TB_SLOT_CLOCKS;
        slot_timer   <= 0;
        slot_index   <= 0;
        frame_number <= 0;
      end else if (run && prime_wait > 0) begin
        prime_wait <= prime_wait - 1;
      end else if (run) begin
        if (slot_timer == 0) begin
          slot.start   <= 1'b1;
          slot.slot    <= SUBBAND_W'(slot_index);
          slot.subband <= SUBBAND_W'(rev_bits(slot_index));
          slot.frame   <= FRAME_NUMBER_W'(frame_number);
          slot.primed  <= 1'b1;
          if (slot_index == SLOTS - 1) begin
            slot_index   <= 0;
            frame_number <= frame_number + 1;
          end else begin
            slot_index <= slot_index + 1;
          end
        end
        slot_timer <= (slot_timer == TB_SLOT_CLOCKS - 1) ? 0 : slot_timer + 1;
      end
    end
  end

  // Starts as the scheduler samples them
  always @(posedge clk) begin
    if (rst_n && slot.start && start_count < STARTS_MAX) begin
      start_cycle[start_count]   = cycle;
      start_slot[start_count]    = int'(slot.slot);
      start_frame[start_count]   = int'(slot.frame);
      start_subband[start_count] = int'(slot.subband);
      start_run[start_count]     = run;
      start_epoch[start_count]   = run_epoch;
      issued_start[start_count]  = 1'b0;
      start_count++;
    end
  end

  // ===========================================================================
  // Forward decisions and spectrum pool stub
  // ===========================================================================

  int     checked_starts;
  longint forward_due     [$];
  int     forward_start   [$];
  bit     buffer_busy     [SPEC_POOL];
  bit     buffer_complete [SPEC_POOL];
  int     buffer_plan     [SPEC_POOL];
  int     buffer_frame    [SPEC_POOL];
  int     buffer_subband  [SPEC_POOL];
  bit     buffer_overload [SPEC_POOL];
  int     buffer_epoch    [SPEC_POOL];
  longint buffer_time     [SPEC_POOL];
  int     buffer_left     [SPEC_POOL][$];
  bit     buffer_deferred [SPEC_POOL][CHANNELS];
  longint release_due     [$];
  int     release_which   [$];
  int     spectra_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      spectrum.complete      <= 1'b0;
      spectrum.buffer        <= '0;
      spectrum.subband       <= '0;
      spectrum.frame         <= '0;
      spectrum.overload      <= 1'b0;
      spectrum.overrun       <= 1'b0;
      spectrum.overrun_subband <= '0;
      spectrum.release_valid <= 1'b0;
      spectrum.release_buffer <= '0;
      forward_due.delete();
      forward_start.delete();
      release_due.delete();
      release_which.delete();
      for (int buffer = 0; buffer < SPEC_POOL; buffer++) begin
        buffer_busy[buffer]     = 1'b0;
        buffer_complete[buffer] = 1'b0;
        buffer_left[buffer].delete();
      end
    end else begin
      spectrum.complete      <= 1'b0;
      spectrum.overrun       <= 1'b0;
      spectrum.release_valid <= 1'b0;

      // Decision of each slot start, checked once the activation event is in
      if (slot.issue) begin
        if (start_count == 0 || start_cycle[start_count - 1] != cycle - 1) begin
          fail("forward job issued outside the cycle after a start");
        end else begin
          issued_start[start_count - 1] = 1'b1;
          hold_window = 1'b0;
          forward_due.push_back(cycle + TB_SPECTRUM_CLOCKS);
          forward_start.push_back(start_count - 1);
        end
      end
      while (checked_starts < start_count && cycle >= start_cycle[checked_starts] + 6) begin
        bit expected;
        expected = start_run[checked_starts]
                && plan_has(plan_at(start_cycle[checked_starts]), start_subband[checked_starts]);
        if (issued_start[checked_starts] != expected
            && !(expected && hold_window && start_epoch[checked_starts] == run_epoch)) begin
          fail($sformatf("slot %0d frame %0d sub-band %0d: forward job %0d, expected %0d",
                         start_slot[checked_starts], start_frame[checked_starts],
                         start_subband[checked_starts], issued_start[checked_starts], expected));
        end
        checked_starts++;
      end

      // Spectrum complete a fixed time after the forward job
      if (forward_due.size() != 0 && cycle >= forward_due[0]) begin
        int index;
        int buffer;
        index  = forward_start.pop_front();
        void'(forward_due.pop_front());
        buffer = -1;
        for (int candidate = 0; candidate < SPEC_POOL; candidate++) begin
          if (!buffer_busy[candidate] && buffer < 0) buffer = candidate;
        end
        if (buffer < 0) begin
          pool_overruns++;
          overrun_subband_seen = start_subband[index];
          spectrum.overrun         <= 1'b1;
          spectrum.overrun_subband <= SUBBAND_W'(start_subband[index]);
        end else begin
          int plan;
          plan = plan_at(start_cycle[index]);
          buffer_busy[buffer]     = 1'b1;
          buffer_complete[buffer] = 1'b1;
          buffer_plan[buffer]     = plan;
          buffer_frame[buffer]    = start_frame[index];
          buffer_epoch[buffer]    = start_epoch[index];
          buffer_subband[buffer]  = start_subband[index];
          buffer_overload[buffer] = 1'($urandom_range(0, 1));
          buffer_time[buffer]     = cycle;
          buffer_left[buffer].delete();
          for (int channel = 0; channel < CHANNELS; channel++) begin
            buffer_deferred[buffer][channel] = 1'b0;
            if (plan_entry[plan][channel].enable
                && int'(plan_entry[plan][channel].subband) == start_subband[index]) begin
              buffer_left[buffer].push_back(channel);
            end
          end
          spectrum.complete        <= 1'b1;
          spectrum.buffer          <= SPEC_BUF_W'(buffer);
          spectrum.subband         <= SUBBAND_W'(start_subband[index]);
          spectrum.frame           <= FRAME_NUMBER_W'(start_frame[index]);
          spectrum.overload        <= buffer_overload[buffer];
        end
      end

      if (release_due.size() != 0 && cycle >= release_due[0]) begin
        int buffer;
        buffer = release_which.pop_front();
        void'(release_due.pop_front());
        buffer_busy[buffer]            = 1'b0;
        spectrum.release_valid  <= 1'b1;
        spectrum.release_buffer <= SPEC_BUF_W'(buffer);
        spectra_done++;
      end
    end
  end


  // ===========================================================================
  // Job sink and reference check
  // ===========================================================================

  bit     tb_in_flight  [CHANNELS];
  longint issue_cycle   [CHANNELS];
  longint credit_cycle  [CHANNELS];
  int     jobs_seen     [CHANNELS];
  int     job_serial;
  int     job_frames    [CHANNELS][$];
  bit     job_restarts  [CHANNELS][$];
  int     job_fine      [CHANNELS][$];

  // Every accepted job with its plan and clock
  typedef struct {
    int     channel;
    int     frame;
    int     plan;
    longint cycle;
    bit     restart;
    bit     last;
    int     fine;
  } logged_job_t;

  logged_job_t job_log [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      job.ready <= 1'b0;
    end else begin
      job.ready <= ($urandom_range(1, 100) <= ready_percent);
    end
  end

  task automatic check_job(job_desc_t desc);
    int          buffer;
    int          channel;
    int          plan;
    int          position;
    chan_entry_t entry;
    bit          expect_restart;

    buffer  = int'(desc.spectrum);
    channel = int'(desc.channel);
    if ($test$plusargs("trace")) begin
      $display("[%0d] job channel %0d frame %0d spectrum %0d restart %0d last %0d", cycle, channel,
               desc.frame, buffer, desc.restart, desc.last_of_spectrum);
    end

    if (!buffer_busy[buffer] || !buffer_complete[buffer]) begin
      fail($sformatf("job for channel %0d from spectrum %0d that is not complete", channel, buffer));
      return;
    end
    if (tb_in_flight[channel]) begin
      fail($sformatf("channel %0d issued while its previous job is in flight", channel));
    end

    position = -1;
    foreach (buffer_left[buffer][index]) begin
      if (buffer_left[buffer][index] == channel && position < 0) position = index;
    end
    if (position < 0) begin
      fail($sformatf("channel %0d not expected in spectrum of sub-band %0d frame %0d",
                     channel, buffer_subband[buffer], buffer_frame[buffer]));
      return;
    end

    // Channels passed over must have been busy after the spectrum completed
    for (int index = 0; index < position; index++) begin
      int skipped;
      skipped = buffer_left[buffer][index];
      if (!buffer_deferred[buffer][skipped]) begin
        buffer_deferred[buffer][skipped] = 1'b1;
        deferrals++;
        if (!(tb_in_flight[skipped] || credit_cycle[skipped] >= buffer_time[buffer])) begin
          fail($sformatf("channel %0d passed over without a job in flight", skipped));
        end
      end
    end
    buffer_left[buffer].delete(position);

    plan  = buffer_plan[buffer];
    entry = plan_entry[plan][channel];
    if (int'(desc.frame) != buffer_frame[buffer]) fail($sformatf("channel %0d frame %0d, expected %0d", channel, desc.frame, buffer_frame[buffer]));
    if (desc.bin_offset != entry.bin_offset) fail($sformatf("channel %0d bin offset", channel));
    if (desc.profile != entry.profile) fail($sformatf("channel %0d profile", channel));
    if (desc.fine_freq != entry.fine_freq) fail($sformatf("channel %0d fine frequency %h, expected %h", channel, desc.fine_freq, entry.fine_freq));
    if (desc.halfbands != entry.halfbands) fail($sformatf("channel %0d half-band count", channel));
    if (desc.rate_step != entry.rate_step) fail($sformatf("channel %0d rate step", channel));
    if (desc.mod != entry.mod) fail($sformatf("channel %0d modulation", channel));
    if (desc.overload != buffer_overload[buffer]) fail($sformatf("channel %0d overload flag", channel));
    if (desc.last_of_spectrum != (buffer_left[buffer].size() == 0)) begin
      fail($sformatf("channel %0d last_of_spectrum %0d, %0d jobs left", channel,
                     desc.last_of_spectrum, buffer_left[buffer].size()));
    end

    begin
      bit run_owed;
      bit new_owed;
      run_owed = restart_run[channel].size() != 0 && buffer_epoch[buffer] >= restart_run[channel][0];
      new_owed = restart_new[channel]
              && (buffer_epoch[buffer] > restart_epoch[channel]
                  || $signed(FRAME_NUMBER_W'(int'(desc.frame) - restart_frame[channel])) >= 0);
      expect_restart = restart_any[channel] || run_owed || new_owed;
      if (desc.restart != expect_restart) begin
        fail($sformatf("channel %0d frame %0d restart %0d, expected %0d", channel, desc.frame,
                       desc.restart, expect_restart));
      end
      if (expect_restart) restart_any[channel] = 1'b0;
      while (restart_run[channel].size() != 0 && buffer_epoch[buffer] >= restart_run[channel][0]) begin
        void'(restart_run[channel].pop_front());
      end
      if (new_owed) restart_new[channel] = 1'b0;
    end
    if (desc.restart) restart_count[channel]++;

    if (status_blank[channel] && status_armed[channel] < 0 && plan >= status_change[channel]) begin
      status_armed[channel] = job_serial;
    end

    if (desc.last_of_spectrum) begin
      release_due.push_back(cycle + RELEASE_DELAY);
      release_which.push_back(buffer);
      buffer_complete[buffer] = 1'b0;
    end

    tb_in_flight[channel] = 1'b1;
    issue_cycle[channel]  = cycle;
    jobs_seen[channel]++;
    job_frames[channel].push_back(int'(desc.frame));
    job_restarts[channel].push_back(desc.restart);
    job_fine[channel].push_back(int'(desc.fine_freq));
    job_log.push_back('{channel, int'(desc.frame), plan, cycle, desc.restart, desc.last_of_spectrum,
                        int'(desc.fine_freq)});
  endtask

  // ===========================================================================
  // Symbol engine stub
  // ===========================================================================

  typedef struct {
    int          channel;
    int          serial;
    int          frame;
    longint      due;
    bit          restart;
    int          loads;
  } engine_job_t;

  engine_job_t engine_jobs [$];
  int          cond_load_queue [$];
  int          sym_load_queue [$];
  int          cond_load_owner [$];
  int          sym_load_owner [$];
  int          cond_loading;
  int          sym_loading;
  int          cond_beats;
  int          sym_beats;
  logic [63:0] cond_model [CHANNELS][COND_CTX_BEATS];
  logic [63:0] sym_model  [CHANNELS][SYM_CTX_BEATS];
  bit          context_valid [CHANNELS];
  int          cond_store_queue [$];
  int          sym_store_queue [$];
  int          status_store_queue [$];
  logic [63:0] status_store_data [$];
  int          status_store_serial [$];
  longint      credit_due [$];
  int          credit_which [$];

  function automatic logic [63:0] context_word(int channel, int serial, int beat);
    return {16'(channel), 16'(serial), 16'(beat), 16'hC0DE};
  endfunction

  function automatic int queue_length();
    int length = cond_store_queue.size();
    if (sym_store_queue.size() > length) length = sym_store_queue.size();
    if (status_store_queue.size() > length) length = status_store_queue.size();
    return length;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      credit.valid          <= 1'b0;
      credit.channel        <= '0;
      cond_ctx.load_req     <= 1'b0;
      cond_ctx.load_channel <= '0;
      cond_ctx.store_valid  <= 1'b0;
      cond_ctx.store_channel <= '0;
      cond_ctx.store_index  <= '0;
      cond_ctx.store_data   <= '0;
      sym_ctx.load_req      <= 1'b0;
      sym_ctx.load_channel  <= '0;
      sym_ctx.store_valid   <= 1'b0;
      sym_ctx.store_channel <= '0;
      sym_ctx.store_index   <= '0;
      sym_ctx.store_data    <= '0;
      status_ctx.load_req   <= 1'b0;
      status_ctx.load_channel <= '0;
      status_ctx.store_valid <= 1'b0;
      status_ctx.store_channel <= '0;
      status_ctx.store_index <= '0;
      status_ctx.store_data <= '0;
      engine_jobs.delete();
      cond_load_queue.delete();
      sym_load_queue.delete();
      cond_load_owner.delete();
      sym_load_owner.delete();
      cond_store_queue.delete();
      sym_store_queue.delete();
      status_store_queue.delete();
      status_store_data.delete();
      status_store_serial.delete();
      credit_due.delete();
      credit_which.delete();
      cond_loading = -1;
      sym_loading  = -1;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        context_valid[channel] = 1'b0;
        tb_in_flight[channel]  = 1'b0;
      end
    end else begin
      credit.valid         <= 1'b0;
      cond_ctx.load_req    <= 1'b0;
      sym_ctx.load_req     <= 1'b0;
      sym_ctx.store_valid  <= 1'b0;

      // The conditioning store port can stall, so a beat is held until taken
      cond_store_stalled = cond_ctx.store_valid && !cond_ctx.store_ready;
      if (!cond_store_stalled) begin
        cond_ctx.store_valid <= 1'b0;
      end
      status_ctx.store_valid <= 1'b0;

      // Accepted job
      if (job.valid && job.ready) begin
        engine_job_t accepted;
        check_job(job.desc);
        accepted.channel = int'(job.desc.channel);
        accepted.serial  = job_serial;
        accepted.frame   = int'(job.desc.frame);
        accepted.due     = cycle + engine_delay;
        accepted.restart = job.desc.restart;
        accepted.loads   = 0;
        if (!job.desc.restart) begin
          if (!context_valid[accepted.channel]) begin
            fail($sformatf("channel %0d loads a context never written back", accepted.channel));
          end
          cond_load_queue.push_back(accepted.channel);
          cond_load_owner.push_back(job_serial);
          sym_load_queue.push_back(accepted.channel);
          sym_load_owner.push_back(job_serial);
          accepted.loads = 2;
        end
        engine_jobs.push_back(accepted);
        job_serial++;
      end

      // Loads, one channel at a time per port
      if (cond_loading < 0 && cond_load_queue.size() != 0) begin
        cond_loading = cond_load_owner.pop_front();
        cond_ctx.load_req     <= 1'b1;
        cond_ctx.load_channel <= CHANNEL_W'(cond_load_queue.pop_front());
        cond_beats = 0;
      end
      if (cond_ctx.load_valid) begin
        int channel;
        channel = int'(cond_ctx.load_channel);
        if (cond_ctx.load_index != CTX_BEAT_INDEX_W'(cond_beats)) fail("conditioning context beat order");
        if (cond_ctx.load_data != cond_model[channel][cond_beats]) begin
          fail($sformatf("channel %0d conditioning context beat %0d %h, expected %h", channel,
                         cond_beats, cond_ctx.load_data, cond_model[channel][cond_beats]));
        end
        cond_beats++;
        if (cond_beats == COND_CTX_BEATS) begin
          foreach (engine_jobs[index]) if (engine_jobs[index].serial == cond_loading) engine_jobs[index].loads--;
          cond_loading = -1;
        end
      end
      if (sym_loading < 0 && sym_load_queue.size() != 0) begin
        sym_loading = sym_load_owner.pop_front();
        sym_ctx.load_req     <= 1'b1;
        sym_ctx.load_channel <= CHANNEL_W'(sym_load_queue.pop_front());
        sym_beats = 0;
      end
      if (sym_ctx.load_valid) begin
        int channel;
        channel = int'(sym_ctx.load_channel);
        if (sym_ctx.load_index != CTX_BEAT_INDEX_W'(sym_beats)) fail("symbol context beat order");
        if (sym_ctx.load_data != sym_model[channel][sym_beats]) begin
          fail($sformatf("channel %0d symbol context beat %0d %h, expected %h", channel,
                         sym_beats, sym_ctx.load_data, sym_model[channel][sym_beats]));
        end
        sym_beats++;
        if (sym_beats == SYM_CTX_BEATS) begin
          foreach (engine_jobs[index]) if (engine_jobs[index].serial == sym_loading) engine_jobs[index].loads--;
          sym_loading = -1;
        end
      end

      // Write back at job end, then return the credit
      for (int index = 0; index < engine_jobs.size(); index++) begin
        if (engine_jobs[index].due <= cycle && engine_jobs[index].loads == 0) begin
          engine_job_t done_job;
          done_job = engine_jobs[index];
          engine_jobs.delete(index);
          for (int beat = 0; beat < COND_CTX_BEATS; beat++) begin
            cond_store_queue.push_back(done_job.channel * 65536 + (done_job.serial % 1000) * 64 + beat);
          end
          for (int beat = 0; beat < SYM_CTX_BEATS; beat++) begin
            sym_store_queue.push_back(done_job.channel * 65536 + (done_job.serial % 1000) * 64 + beat);
          end
          status_store_queue.push_back(done_job.channel);
          status_store_data.push_back({16'(done_job.channel), 16'(done_job.frame),
                                       16'(done_job.serial), 16'h5A75});
          status_store_serial.push_back(done_job.serial);
          credit_due.push_back(cycle + queue_length() + 6);
          credit_which.push_back(done_job.channel);
          break;
        end
      end

      cond_store_quiet = (cond_store_queue.size() != 0 || cond_store_stalled) ? 0 : cond_store_quiet + 1;
      if (cond_store_queue.size() != 0 && !cond_store_stalled) begin
        int code;
        int channel;
        int beat;
        code    = cond_store_queue.pop_front();
        channel = code / 65536;
        beat    = code % 64;
        cond_model[channel][beat] = context_word(channel, (code / 64) % 1024, beat);
        cond_ctx.store_valid   <= 1'b1;
        cond_ctx.store_channel <= CHANNEL_W'(channel);
        cond_ctx.store_index   <= CTX_BEAT_INDEX_W'(beat);
        cond_ctx.store_data    <= cond_model[channel][beat];
      end
      if (sym_store_queue.size() != 0 && sym_ctx.store_ready) begin
        int code;
        int channel;
        int beat;
        code    = sym_store_queue.pop_front();
        channel = code / 65536;
        beat    = code % 64;
        sym_model[channel][beat] = context_word(channel, (code / 64) % 1024, beat) ^ 64'hFFFF;
        sym_ctx.store_valid   <= 1'b1;
        sym_ctx.store_channel <= CHANNEL_W'(channel);
        sym_ctx.store_index   <= CTX_BEAT_INDEX_W'(beat);
        sym_ctx.store_data    <= sym_model[channel][beat];
      end
      if (status_store_queue.size() != 0 && status_ctx.store_ready) begin
        int          channel;
        int          serial;
        logic [63:0] data;
        channel = status_store_queue.pop_front();
        data    = status_store_data.pop_front();
        serial  = status_store_serial.pop_front();
        status_value[channel] = data;
        if (status_armed[channel] == serial) begin
          status_blank[channel] = 1'b0;
          status_armed[channel] = -1;
        end
        status_ctx.store_valid   <= 1'b1;
        status_ctx.store_channel <= CHANNEL_W'(channel);
        status_ctx.store_index   <= '0;
        status_ctx.store_data    <= data;
      end

      // A credit waits until every conditioning store has been taken
      if (credit_due.size() != 0 && cycle >= credit_due[0] && cond_store_quiet >= 3) begin
        int channel;
        channel = credit_which.pop_front();
        void'(credit_due.pop_front());
        tb_in_flight[channel]  = 1'b0;
        context_valid[channel] = 1'b1;
        credit_cycle[channel]  = cycle;
        credit.valid   <= 1'b1;
        credit.channel <= CHANNEL_W'(channel);
      end
    end
  end

  // ===========================================================================
  // Event monitor
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && events.valid) begin
      if ($test$plusargs("trace")) $display("[%0d] event %0d info %h", cycle, events.entry.kind, events.entry.info);
      case (events.entry.kind)
        EVENT_COMMIT_APPLIED: begin
          applied_count++;
          if (run && (cycle - commit_cycle) > COMMIT_BOUND) begin
            fail($sformatf("commit applied %0d clocks after the request", cycle - commit_cycle));
          end
          applied_events.push_back(int'(events.entry.info[FRAME_NUMBER_W:0]));
          activate_plan(events.entry.info[FRAME_NUMBER_W], int'(events.entry.info[FRAME_NUMBER_W-1:0]));
        end
        EVENT_COMMIT_REJECTED: begin
          rejected_count++;
          last_reject_reason = int'(events.entry.info[3:0]);
          last_reject_index  = int'(events.entry.info[4 +: CHANNEL_FIELD_W]);
        end
        EVENT_SUBBAND_OVERRUN: begin
          overrun_count++;
          if (int'(events.entry.info[7:0]) != overrun_subband_seen) fail("overrun event sub-band");
        end
        default: fail("unexpected event kind");
      endcase
    end
  end

  // ===========================================================================
  // Activation clock
  // ===========================================================================

  // A plan becomes active in the clock of a slot start of slot 0, or, with RUN
  // at 0 and no work outstanding, as soon as its build completes. A build from
  // idle starts once the clearing walk after reset is done. The flags of the
  // scheduler change in the clock after the activation.
  function automatic bit tb_idle();
    if (engine_jobs.size() != 0 || forward_due.size() != 0 || release_due.size() != 0) return 1'b0;
    if (credit_due.size() != 0) return 1'b0;
    for (int buffer = 0; buffer < SPEC_POOL; buffer++) if (buffer_busy[buffer]) return 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) if (tb_in_flight[channel]) return 1'b0;
    return 1'b1;
  endfunction

  logic pending_seen;
  logic run_seen;
  bit   idle_seen;
  int   activations [$];
  int   applied_events [$];
  int   activation_checks;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_seen <= 1'b0;
      activations.delete();
      applied_events.delete();
    end else begin
      pending_seen <= commit_pending;
      if (pending_seen && !commit_pending) begin
        longint when;
        longint ready;
        int     start;
        when  = cycle - 1;
        ready = commit_cycle > reset_cycle + CHANNELS ? commit_cycle : reset_cycle + CHANNELS;
        start = -1;
        for (int index = start_count - 1; index >= 0 && start_cycle[index] >= when; index--) begin
          if (start_cycle[index] == when) start = index;
        end

        if (commit_applied) begin
          if (start >= 0 && start_slot[start] == 0) begin
            activations.push_back(start_frame[start] % (1 << FRAME_NUMBER_W));
          end else if (!run_seen && idle_seen) begin
            activations.push_back(1 << FRAME_NUMBER_W);
          end else begin
            fail($sformatf("plan activated at clock %0d, neither at a start of slot 0 nor idle with RUN at 0",
                           when));
          end
        end

        // From idle with RUN held at 0 the result follows the build at once
        if (commit_idle && !run_seen && run_epoch == commit_epoch && when - ready > BUILD_BOUND) begin
          fail($sformatf("commit requested idle at clock %0d ended at clock %0d, bound %0d", commit_cycle,
                         when, BUILD_BOUND));
        end
      end
      // The full build has 2,048 channels, so the idle scan runs only while a
      // commit is pending
      run_seen  <= run;
      idle_seen = commit_pending && tb_idle();

      // The event carries the immediate bit above the activation frame, which
      // only a boundary activation defines
      while (activations.size() != 0 && applied_events.size() != 0) begin
        int seen;
        int event_info;
        seen       = activations.pop_front();
        event_info = applied_events.pop_front();
        if (seen[FRAME_NUMBER_W]) event_info &= 1 << FRAME_NUMBER_W;
        if (seen != event_info) begin
          fail($sformatf("commit-applied event %h, activation seen as %h", event_info, seen));
        end
        activation_checks++;
      end
    end
  end

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic access(input bit write, input int index, input logic [31:0] data,
                        output logic [31:0] rdata, output bit error, input bit is_status);
    @(posedge clk);
    if (is_status) begin
      status_access.req   <= 1'b1;
      status_access.write <= write;
      status_access.index <= STATUS_INDEX_W'(index);
      status_access.wdata <= data;
      do @(posedge clk); while (!status_access.done);
      rdata = status_access.rdata;
      error = status_access.error;
      status_access.req <= 1'b0;
    end else begin
      chan_access.req   <= 1'b1;
      chan_access.write <= write;
      chan_access.index <= CHAN_INDEX_W'(index);
      chan_access.wdata <= data;
      do @(posedge clk); while (!chan_access.done);
      rdata = chan_access.rdata;
      error = chan_access.error;
      chan_access.req <= 1'b0;
    end
  endtask

  function automatic logic [31:0] entry_word(chan_entry_t entry, int word);
    logic [31:0] data = '0;
    case (word)
      0: begin
        data[0]     = entry.enable;
        data[6:4]   = entry.mod;
        data[15:8]  = entry.subband;
        data[25:16] = entry.bin_offset;
      end
      1: begin
        data[15:0]  = entry.fine_freq;
        data[18:16] = entry.profile;
        data[21:20] = entry.halfbands;
      end
      default: data[19:0] = entry.rate_step;
    endcase
    return data;
  endfunction

  task automatic chan_write(int channel, chan_entry_t entry, bit expect_error = 1'b0);
    logic [31:0] rdata;
    bit          error;
    for (int word = 0; word < CHAN_WORDS; word++) begin
      access(1'b1, channel * CHAN_WORD_STRIDE + word, entry_word(entry, word), rdata, error, 1'b0);
      if (error != expect_error) fail($sformatf("CHAN[%0d] word %0d write error %0d", channel, word, error));
    end
    if (!expect_error) shadow_model[channel] = entry;
  endtask

  task automatic chan_check(int channel);
    logic [31:0] rdata;
    bit          error;
    for (int word = 0; word < CHAN_WORDS; word++) begin
      access(1'b0, channel * CHAN_WORD_STRIDE + word, '0, rdata, error, 1'b0);
      if (error || rdata != entry_word(shadow_model[channel], word)) begin
        fail($sformatf("CHAN[%0d] word %0d read %h error %0d, expected %h", channel, word, rdata,
                       error, entry_word(shadow_model[channel], word)));
      end
    end
  endtask

  function automatic logic [63:0] status_expected(int channel);
    if (status_blank[channel] || !plan_entry[active_plan][channel].enable) return '0;
    return status_value[channel];
  endfunction

  task automatic status_check(int channel, output logic [63:0] value);
    logic [31:0] rdata;
    bit          error;
    for (int word = 0; word < STATUS_WORDS; word++) begin
      logic [31:0] earlier;
      earlier = status_expected(channel) >> (32 * word);
      access(1'b0, channel * STATUS_WORDS + word, '0, rdata, error, 1'b1);
      if (error || (rdata != earlier && rdata != 32'(status_expected(channel) >> (32 * word)))) begin
        fail($sformatf("STATUS[%0d] word %0d read %h, expected %h", channel, word, rdata, earlier));
      end
      value[32*word +: 32] = rdata;
    end
  endtask

  task automatic commit();
    @(posedge clk);
    commit_request <= 1'b1;
    if (!commit_pending) begin
      for (int channel = 0; channel < CHANNELS; channel++) committed[channel] = shadow_model[channel];
      commit_cycle = cycle;
      commit_idle  = !run && tb_idle();
      commit_epoch = run_epoch;
    end
    @(posedge clk);
    commit_request <= 1'b0;
  endtask

  task automatic wait_commit(int applied_before);
    longint limit = cycle + COMMIT_BOUND + 20 * FRAME_CLOCKS;
    while (applied_count == applied_before && cycle < limit) @(posedge clk);
    if (applied_count == applied_before) fail("commit not applied");
  endtask

  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic frames(int count);
    clocks(count * FRAME_CLOCKS);
  endtask

  task automatic set_run(bit value);
    bit rise;
    @(posedge clk);
    rise = value && !run;
    run <= value;
    if (rise) begin
      run_epoch++;
      hold_window = engine_jobs.size() != 0 || forward_due.size() != 0;
      for (int buffer = 0; buffer < SPEC_POOL; buffer++) if (buffer_busy[buffer]) hold_window = 1'b1;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (tb_in_flight[channel]) hold_window = 1'b1;
        if (plan_entry[active_plan][channel].enable) restart_run[channel].push_back(run_epoch);
      end
    end
  endtask

  task automatic do_reset(int length = 4);
    rst_n <= 1'b0;
    run   <= 1'b0;
    clocks(length);
    reset_models();
    start_count    = 0;
    checked_starts = 0;
    rst_n <= 1'b1;
    reset_cycle = cycle + 1;
  endtask

  task automatic drain();
    longint limit;
    bit     busy;
    set_run(1'b0);
    limit = cycle + 2 * FRAME_CLOCKS + 4 * engine_delay;
    do begin
      clocks(64);
      busy = engine_jobs.size() != 0 || forward_due.size() != 0 || release_due.size() != 0;
      for (int buffer = 0; buffer < SPEC_POOL; buffer++) if (buffer_busy[buffer]) busy = 1'b1;
      for (int channel = 0; channel < CHANNELS; channel++) if (tb_in_flight[channel]) busy = 1'b1;
    end while (busy && cycle < limit);
    clocks(64);
    for (int buffer = 0; buffer < SPEC_POOL; buffer++) begin
      if (buffer_busy[buffer]) fail($sformatf("spectrum %0d of frame %0d never finished, %0d jobs left",
                                              buffer, buffer_frame[buffer], buffer_left[buffer].size()));
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (tb_in_flight[channel]) fail($sformatf("channel %0d credit never returned", channel));
    end
  endtask

  // Standard channel set over the four sub-bands
  task automatic program_basic();
    chan_write(0, make_entry(1, 0, -37, 16'h01A2, 3, 1, 300000, 1));
    chan_write(1, make_entry(1, 1, 12, 16'h0100, 1, 0, 400000, 0));
    chan_write(2, make_entry(1, 2, 5, 16'h0200, 2, 2, 500000, 2));
    chan_write(3, make_entry(1, 3, -1, 16'h0300, 0, 1, 350000, 3));
    chan_write(4, make_entry(1, 0, 200, 16'h0400, 4, 0, 420000, 4));
    chan_write(5, make_entry(1, 3, -300, 16'h0500, 5, 1, 380000, 1));
    chan_write(6, make_entry(0, 2, 7, 16'h0600, 6, 0, 300000, 1));
    chan_write(7, make_entry(1, 1, 64, 16'h0700, 7, 2, 260000, 2));
  endtask

  function automatic void expect_counts(int channel, int restarts, string where);
    if (restart_count[channel] != restarts) begin
      fail($sformatf("%s: channel %0d restarted %0d times, expected %0d", where, channel,
                     restart_count[channel], restarts));
    end
  endfunction

  function automatic void clear_counts();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      restart_count[channel] = 0;
      jobs_seen[channel]     = 0;
      job_frames[channel].delete();
      job_restarts[channel].delete();
      job_fine[channel].delete();
    end
    job_log.delete();
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_basic();
    logic [63:0] value;
    int          earlier;
    program_basic();
    for (int channel = 0; channel < CHANNELS; channel++) chan_check(channel);
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    status_check(0, value);
    if (value != '0) fail("STATUS not zero earlier the first job");
    set_run(1'b1);
    frames(8);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      expect_counts(channel, shadow_model[channel].enable ? 1 : 0, "basic");
      if (shadow_model[channel].enable && jobs_seen[channel] < 6) begin
        fail($sformatf("channel %0d had %0d jobs in 8 frames", channel, jobs_seen[channel]));
      end
      if (!shadow_model[channel].enable && jobs_seen[channel] != 0) fail("disabled channel got a job");
      status_check(channel, value);
    end
    drain();
    if (overrun_count != 0) fail("overrun in basic traffic");
  endtask

  // A channel last in the list of the last slot moves to first in slot 0
  task automatic test_move_in_flight();
    int earlier;
    int frame_after;
    engine_delay = 5 * TB_SLOT_CLOCKS / 4;
    for (int channel = 0; channel < 4; channel++) begin
      chan_write(channel, make_entry(1, rev_bits(SLOTS - 1), channel, 16'h0100 * channel, 1, 1, 300000, 1));
    end
    for (int channel = 4; channel < 8; channel++) begin
      chan_write(channel, make_entry(1, 0, channel, 16'h0100 * channel, 1, 1, 300000, 1));
    end
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    set_run(1'b1);
    frames(3);
    clear_counts();
    chan_write(3, make_entry(1, 0, 3, 16'h0300, 1, 1, 300000, 1));
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    frames(4);
    // Frame of the new plan: channel 3 must be last in its sub-band 0 spectrum
    frame_after = -1;
    foreach (job_restarts[3][index]) if (job_restarts[3][index]) frame_after = job_frames[3][index];
    if (frame_after < 0) fail("moved channel never restarted");
    expect_counts(3, 1, "move");
    if (retry_seen == 0) fail("moved channel was never passed over");
    drain();
    if (overrun_count != 0) fail("overrun after the move");
  endtask

  always @(posedge clk) begin
    if (rst_n && job.valid && job.ready && job.desc.channel == CHANNEL_W'(3)
        && job.desc.last_of_spectrum && buffer_subband[job.desc.spectrum] == 0) begin
      retry_seen++;
    end
  end

  task automatic test_reset_mid_traffic(int reset_clocks);
    logic [63:0] value;
    logic [31:0] rdata;
    bit          error;
    int          earlier;
    program_basic();
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    set_run(1'b1);
    frames(3);
    clocks(TB_SLOT_CLOCKS + 7);
    do_reset(reset_clocks);

    // First cycle after reset
    access(1'b0, 0, '0, rdata, error, 1'b0);
    if (error || rdata != '0) fail("CHAN not disabled after reset");
    for (int channel = 0; channel < CHANNELS; channel++) begin
      chan_check(channel);
      status_check(channel, value);
      if (value != '0) fail("STATUS not zero after reset");
    end

    clear_counts();
    set_run(1'b1);
    frames(4);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (jobs_seen[channel] != 0) fail($sformatf("channel %0d ran without a plan", channel));
    end

    program_basic();
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    frames(4);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      expect_counts(channel, shadow_model[channel].enable ? 1 : 0, "recommit");
      if (shadow_model[channel].enable && (job_restarts[channel].size() == 0 || !job_restarts[channel][0])) begin
        fail($sformatf("channel %0d first job after recommit without restart", channel));
      end
    end
    drain();
  endtask

  task automatic test_fine_freq_change();
    int earlier;
    program_basic();
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    set_run(1'b1);
    frames(3);
    clear_counts();
    chan_write(1, make_entry(1, 1, 12, 16'h0123, 1, 0, 400000, 0));
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    frames(5);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      expect_counts(channel, channel == 1 ? 1 : 0, "fine frequency");
    end
    if (job_fine[1].size() == 0 || job_fine[1][job_fine[1].size() - 1] != 16'h0123) begin
      fail("fine frequency not applied");
    end
    drain();
  endtask

  task automatic test_run_toggle_commits();
    int earlier;
    program_basic();
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    set_run(1'b1);
    frames(2);
    clocks(TB_SLOT_CLOCKS + 11);
    set_run(1'b0);
    clocks(5);
    chan_write(2, make_entry(1, 2, 5, 16'h0222, 2, 2, 500000, 2));
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    set_run(1'b1);
    frames(3);
    chan_write(4, make_entry(1, 0, 201, 16'h0444, 4, 0, 420000, 4));
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    frames(2);
    chan_write(5, make_entry(1, 2, -300, 16'h0555, 5, 1, 380000, 1));
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    frames(2);
    if (applied_count != 4) fail($sformatf("%0d commits applied, expected 4", applied_count));
    drain();
  endtask

  task automatic test_pending_refused();
    int          earlier;
    chan_entry_t saved;
    program_basic();
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    set_run(1'b1);
    frames(2);

    chan_write(1, make_entry(1, 2, 12, 16'h0111, 1, 0, 400000, 0));
    earlier = applied_count;
    commit();
    clocks(1);
    if (!commit_pending) fail("commit not pending");
    saved = shadow_model[0];
    chan_write(0, make_entry(1, 3, 1, 16'h0FFF, 1, 1, 1, 1), 1'b1);
    chan_check(0);
    commit();
    wait_commit(earlier);
    frames(4);
    if (applied_count != earlier + 1) fail("a refused COMMIT took effect");
    if (shadow_model[0] != saved) fail("shadow model changed");

    // Out-of-range fields are rejected with the first offending channel
    chan_write(2, make_entry(1, SUBBANDS, 5, 16'h0200, 2, 2, 500000, 2));
    chan_write(5, make_entry(1, 3, 5, 16'h0200, 2, 3, 500000, 2));
    earlier = rejected_count;
    commit();
    clocks(20 * CHANNELS + 200);
    if (rejected_count != earlier + 1 || !commit_rejected) fail("commit not rejected");
    if (last_reject_reason != REJECT_SUBBAND || last_reject_index != 2 || reject_index != 2
        || reject_reason != REJECT_SUBBAND) begin
      fail($sformatf("reject reason %0d index %0d", last_reject_reason, last_reject_index));
    end
    chan_write(2, make_entry(1, 2, 5, 16'h0200, 2, 2, 500000, 2));
    earlier = rejected_count;
    commit();
    clocks(20 * CHANNELS + 200);
    if (last_reject_reason != REJECT_HALFBANDS || last_reject_index != 5) fail("half-band reject");
    chan_write(5, make_entry(1, 3, 5, 16'h0200, 2, 1, 500000, 6));
    commit();
    clocks(20 * CHANNELS + 200);
    if (last_reject_reason != REJECT_MOD || last_reject_index != 5) fail("modulation reject");
    frames(2);
    drain();
  endtask

  task automatic wait_slot(int slot_number);
    do @(posedge clk); while (!(slot.start && int'(slot.slot) == slot_number));
  endtask

  // The last slot's job of the old frame issues after the boundary. The job
  // sink is held from the boundary until the second commit has been requested,
  // so that the old plan's late walk is outstanding at that request in every
  // simulator.
  task automatic test_late_restart();
    int     earlier;
    int     change_frame;
    int     change_plan;
    longint second_request;
    int     late_jobs;
    int     held_jobs;

    program_basic();
    chan_write(3, make_entry(1, rev_bits(SLOTS - 1), -1, 16'h0300, 0, 1, 350000, 3));
    chan_write(5, make_entry(1, rev_bits(SLOTS - 1), -300, 16'h0500, 5, 1, 380000, 1));
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    set_run(1'b1);
    frames(3);
    ready_percent = 100;
    clear_counts();

    // Change early in a frame, so that the build ends before the next boundary
    wait_slot(1);
    chan_write(3, make_entry(1, rev_bits(SLOTS - 1), -1, 16'h0333, 0, 1, 350000, 3));
    earlier = applied_count;
    commit();
    wait_slot(0);
    change_frame  = int'(slot.frame);
    ready_percent = 0;
    wait_commit(earlier);
    change_plan = active_plan;
    if (plan_frame[change_plan] != change_frame) begin
      fail($sformatf("change applied at frame %0d, expected %0d", plan_frame[change_plan],
                     change_frame));
    end

    // Second commit while the late walk of the old plan is outstanding
    chan_write(5, make_entry(1, rev_bits(SLOTS - 1), -300, 16'h0555, 5, 1, 380000, 1));
    earlier = applied_count;
    commit();
    second_request = cycle;
    clocks(2 * CHANNELS + SUBBANDS + 64);
    ready_percent = 100;
    wait_commit(earlier);
    if (plan_frame[active_plan] != int'(FRAME_NUMBER_W'(change_frame + 1))) begin
      fail($sformatf("second commit applied at frame %0d, expected %0d", plan_frame[active_plan],
                     FRAME_NUMBER_W'(change_frame + 1)));
    end
    frames(3);

    expect_counts(3, 1, "late restart");
    expect_counts(5, 1, "late restart");
    late_jobs = 0;
    held_jobs = 0;
    foreach (job_log[index]) begin
      logged_job_t entry;
      entry = job_log[index];
      if (entry.plan == change_plan - 1 && entry.cycle > plan_from[change_plan]) begin
        if (entry.channel == 3) begin
          late_jobs++;
          if (entry.restart || entry.fine != 16'h0300) begin
            fail($sformatf("late old-plan job of channel 3 restart %0d fine %h", entry.restart,
                           entry.fine));
          end
        end
        if (entry.last && entry.cycle > second_request) held_jobs++;
      end
      if (entry.restart) begin
        if (entry.channel == 3 && (entry.plan != change_plan || entry.fine != 16'h0333)) begin
          fail($sformatf("channel 3 restarted by a job of plan %0d", entry.plan));
        end
        if (entry.channel == 5 && (entry.plan != change_plan + 1 || entry.fine != 16'h0555)) begin
          fail($sformatf("channel 5 restarted by a job of plan %0d", entry.plan));
        end
      end
    end
    if (late_jobs != 1) fail($sformatf("%0d old-plan jobs of channel 3 after the boundary", late_jobs));
    if (held_jobs == 0) fail("the old plan's late walk ended before the second commit request");
    drain();
  endtask

  task automatic test_run_restart();
    int earlier;
    program_basic();
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    set_run(1'b1);
    frames(3);
    drain();
    clear_counts();
    set_run(1'b1);
    frames(3);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      expect_counts(channel, shadow_model[channel].enable ? 1 : 0, "RUN restart");
      if (shadow_model[channel].enable && (job_restarts[channel].size() == 0 || !job_restarts[channel][0])) begin
        fail($sformatf("channel %0d first job after RUN without restart", channel));
      end
    end
    drain();
  endtask

  task automatic test_status_blank();
    logic [63:0] value;
    int          earlier;
    engine_delay = 2 * TB_SLOT_CLOCKS;
    program_basic();
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    set_run(1'b1);
    frames(3);
    status_check(1, value);
    if (value == '0) fail("STATUS of a running channel reads zero");

    chan_write(1, make_entry(1, 1, 12, 16'h0777, 1, 0, 400000, 0));
    chan_write(2, make_entry(0, 2, 5, 16'h0200, 2, 2, 500000, 2));
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    status_check(1, value);
    if (value != '0) fail("STATUS not zero after the change");
    status_check(2, value);
    if (value != '0) fail("STATUS of a disabled channel not zero");
    while (status_blank[1]) @(posedge clk);
    clocks(4);
    status_check(1, value);
    if (value == '0) fail("STATUS still zero after the first new job stored");
    frames(3);
    for (int channel = 0; channel < CHANNELS; channel++) status_check(channel, value);
    status_check(2, value);
    if (value != '0) fail("STATUS of a disabled channel not zero");
    drain();
  endtask

  // RUN falls and rises again while jobs of the first run are outstanding
  task automatic test_run_quick_toggle();
    int earlier;
    engine_delay = 2 * TB_SLOT_CLOCKS;
    program_basic();
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    set_run(1'b1);
    frames(2);
    clocks(TB_SLOT_CLOCKS + TB_SPECTRUM_CLOCKS / 2);
    set_run(1'b0);
    clocks(3);
    set_run(1'b1);
    frames(4);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      expect_counts(channel, shadow_model[channel].enable ? 2 : 0, "quick RUN toggle");
    end
    drain();
  endtask

  // RUN falls in the clock after a primed start, with a built plan waiting for
  // the boundary, so the immediate activation meets a forward job of the old plan
  task automatic test_run_fall_activation();
    int earlier;
    chan_write(0, make_entry(1, rev_bits(1), 5, 16'h0100, 1, 1, 300000, 1));
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    set_run(1'b1);
    frames(3);
    do @(posedge clk); while (!(slot.start && slot.slot == '0));
    earlier = applied_count;
    commit();
    do @(posedge clk); while (!(slot.start && int'(slot.slot) == 1));
    if (applied_count != earlier) fail("commit applied before the run fell");
    run <= 1'b0;
    wait_commit(earlier);

    // A second commit must wait for the old plan's last forward job
    chan_write(0, make_entry(1, rev_bits(1), 6, 16'h0200, 1, 1, 300000, 1));
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    clocks(4 * TB_SLOT_CLOCKS);
    if (jobs_seen[0] < 4) fail($sformatf("channel 0 had %0d jobs", jobs_seen[0]));
    drain();
  endtask

  // ===========================================================================
  // Admission scripts from the model
  // ===========================================================================

  int script_commits;
  int script_latency;
  int script_mismatches;
  int script_accepted;
  int script_rejected;
  int script_seed;

  // Commit and compare the outcome with the model's
  task automatic script_commit(int line, int expect_applied, int expect_reason, int expect_index,
                               bit busy, output bit matched);
    int     applied_before;
    int     rejected_before;
    longint limit;
    longint requested;
    bit     idle;
    string  observed;
    string  expected;

    applied_before  = applied_count;
    rejected_before = rejected_count;
    requested = cycle + 1;
    commit();

    // A CHAN write during the build is refused and leaves the shadow table
    if (busy) begin
      clocks(1);
      if (!commit_pending) fail($sformatf("script line %0d: no commit pending for the refused write", line));
      chan_write(0, make_entry(1, 0, 1, 16'hFFFF, 0, 0, 1, 0), 1'b1);
    end

    // Judged after the request, once a RUN change just before it has settled
    idle = !run && engine_jobs.size() == 0 && forward_due.size() == 0 && release_due.size() == 0;
    for (int buffer = 0; buffer < SPEC_POOL; buffer++) if (buffer_busy[buffer]) idle = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) if (tb_in_flight[channel]) idle = 1'b0;
    if (credit_due.size() != 0) idle = 1'b0;
    limit = cycle + COMMIT_BOUND;
    while (applied_count == applied_before && rejected_count == rejected_before && cycle < limit) begin
      @(posedge clk);
    end

    // Idle, the result follows the build, whose length the description bounds
    if (idle && cycle < limit) begin
      if (cycle - requested > script_latency) script_latency = cycle - requested;
      if (cycle - requested > BUILD_BOUND) begin
        fail($sformatf("script line %0d: commit ended %0d clocks after the request, bound %0d", line,
                       cycle - requested, BUILD_BOUND));
      end
    end
    clocks(2);

    if (applied_count != applied_before) observed = "applied";
    else if (rejected_count != rejected_before)
      observed = $sformatf("rejected reason %0d channel %0d", last_reject_reason, last_reject_index);
    else observed = "no result";
    expected = expect_applied ? "applied"
             : $sformatf("rejected reason %0d channel %0d", expect_reason, expect_index);

    matched = observed == expected;
    if (matched && !expect_applied) begin
      matched = commit_rejected && !commit_applied && int'(reject_reason) == expect_reason
             && int'(reject_index) == expect_index;
      if (!matched) begin
        observed = $sformatf("event %s, ports applied %0d rejected %0d reason %0d channel %0d",
                             observed, commit_applied, commit_rejected, reject_reason, reject_index);
      end
    end else if (matched) begin
      matched = commit_applied && !commit_rejected;
      if (!matched) observed = $sformatf("event applied, ports applied %0d rejected %0d",
                                         commit_applied, commit_rejected);
    end
    if (!matched) begin
      script_mismatches++;
      fail($sformatf("script line %0d commit %0d seed %0d: expected %s, observed %s", line,
                     script_commits, script_seed, expected, observed));
    end
    if (expect_applied) script_accepted++;
    else script_rejected++;
    script_commits++;
  endtask

  // A mismatch makes the model's active plan unreliable, so the rest of that
  // sequence is skipped up to the next reset
  task automatic test_script(string name);
    string       directory;
    string       command;
    int          fd;
    int          line;
    int          value       [9];
    bit          matched;
    bit          skipping;
    logic [63:0] status_word;
    int          script_resets = 0;

    if (!$value$plusargs("vectors=%s", directory)) directory = "build/scheduler/vectors";
    fd = $fopen({directory, "/", name, ".txt"}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s/%s.txt", directory, name));
      return;
    end
    line     = 0;
    skipping = 1'b0;
    while ($fscanf(fd, "%s", command) == 1) begin
      line++;
      case (command)
        "reset": begin
          if (run) drain();
          script_resets++;
          do_reset(script_resets % 2 == 0 ? 1 : 4);
          clear_counts();
          skipping = 1'b0;
        end
        "write": begin
          if ($fscanf(fd, "%d %d %d %d %d %d %d %d %d", value[0], value[1], value[2], value[3],
                      value[4], value[5], value[6], value[7], value[8]) != 9) begin
            $fatal(1, "%s line %0d: bad write", name, line);
          end
          if (!skipping) begin
            chan_write(value[0], make_entry(value[1], value[3], value[4], value[5], value[6],
                                            value[7], value[8], value[2]));
          end
        end
        "commit", "commit_busy": begin
          if ($fscanf(fd, "%d %d %d", value[0], value[1], value[2]) != 3) begin
            $fatal(1, "%s line %0d: bad commit", name, line);
          end
          if (!skipping) begin
            script_commit(line, value[0], value[1], value[2], command == "commit_busy", matched);
            skipping = !matched;
          end
        end
        "run": begin
          if ($fscanf(fd, "%d", value[0]) != 1) $fatal(1, "%s line %0d: bad run", name, line);
          if (!skipping) set_run(value[0] != 0);
        end
        "frames": begin
          if ($fscanf(fd, "%d", value[0]) != 1) $fatal(1, "%s line %0d: bad frames", name, line);
          if (!skipping) frames(value[0]);
        end
        "ready": begin
          if ($fscanf(fd, "%d", value[0]) != 1) $fatal(1, "%s line %0d: bad ready", name, line);
          ready_percent = value[0];
        end
        "engine": begin
          if ($fscanf(fd, "%d", value[0]) != 1) $fatal(1, "%s line %0d: bad engine", name, line);
          engine_delay = value[0];
        end
        "clocks": begin
          if ($fscanf(fd, "%d", value[0]) != 1) $fatal(1, "%s line %0d: bad clocks", name, line);
          if (!skipping) clocks(value[0]);
        end
        "seed": begin
          if ($fscanf(fd, "%d", value[0]) != 1) $fatal(1, "%s line %0d: bad seed", name, line);
          script_seed = value[0];
        end
        "status": begin
          if (!skipping) for (int channel = 0; channel < CHANNELS; channel++) status_check(channel, status_word);
        end
        "check": begin
          if (!skipping) for (int channel = 0; channel < CHANNELS; channel++) chan_check(channel);
        end
        "drain": begin
          if (!skipping) drain();
        end
        "config": begin
          if ($fscanf(fd, "%d %d", value[0], value[1]) != 2) $fatal(1, "%s line %0d: bad config", name, line);
          if (value[0] != ADMIT_POOL || value[1] != ADMIT_MARGIN) begin
            $fatal(1, "%s is for a pool of %0d and a margin of %0d, the bench has %0d and %0d", name,
                   value[0], value[1], ADMIT_POOL, ADMIT_MARGIN);
          end
        end
        default: $fatal(1, "%s line %0d: unknown command %s", name, line, command);
      endcase
    end
    $fclose(fd);
    if (run) drain();
    $display("%s: %0d commits, %0d accepted and %0d rejected by the model, %0d mismatches", name,
             script_commits, script_accepted, script_rejected, script_mismatches);
    $display("%s: longest idle commit %0d clocks, bound %0d", name, script_latency, BUILD_BOUND);
    if (script_commits == 0) fail("script made no commit");
  endtask

  // A slow job sink holds every pool buffer, so forward jobs are dropped
  task automatic test_overrun();
    int earlier;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      chan_write(channel, make_entry(1, channel % SUBBANDS, channel, 16'h0100 * channel, 1, 1, 300000, 1));
    end
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    ready_percent = 0;
    set_run(1'b1);
    frames(4);
    ready_percent = 100;
    frames(3);
    chan_write(1, make_entry(1, 2, 1, 16'h0111, 1, 1, 300000, 1));
    earlier = applied_count;
    commit();
    wait_commit(earlier);
    frames(3);
    if (pool_overruns == 0) fail("no forward job was dropped");
    if (overrun_count != pool_overruns) fail($sformatf("%0d overrun events for %0d drops", overrun_count, pool_overruns));
    drain();
  endtask

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors        = 0;
    ready_percent = 70;
    engine_delay  = TB_SLOT_CLOCKS / 2;
    applied_count = 0;
    run_epoch     = 0;
    hold_window   = 1'b0;
    rejected_count = 0;
    overrun_count = 0;
    job_serial    = 0;
    retry_seen    = 0;
    deferrals     = 0;
    pool_overruns = 0;
    spectra_done  = 0;
    commit_request = 1'b0;
    chan_access.req   = 1'b0;
    chan_access.write = 1'b0;
    chan_access.index = '0;
    chan_access.wdata = '0;
    status_access.req   = 1'b0;
    status_access.write = 1'b0;
    status_access.index = '0;
    status_access.wdata = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      credit_cycle[channel] = -1;
      status_value[channel] = '0;
    end
    clear_counts();
    do_reset();

    // Admission and random tests run scripts written from the model
    if (test_name.len() > 7 && test_name.substr(0, 6) == "random_") begin
      test_script(test_name);
    end else case (test_name)
      "basic":             test_basic();
      "move_in_flight":    test_move_in_flight();
      "reset_mid_traffic": test_reset_mid_traffic(4);
      "reset_mid_one":     test_reset_mid_traffic(1);
      "fine_freq_change":  test_fine_freq_change();
      "run_toggle_commits": test_run_toggle_commits();
      "pending_refused":   test_pending_refused();
      "late_restart":      test_late_restart();
      "run_restart":       test_run_restart();
      "status_blank":      test_status_blank();
      "overrun":           test_overrun();
      "run_quick_toggle":  test_run_quick_toggle();
      "run_fall_activation": test_run_fall_activation();
      default: begin
        if (test_name.len() > 10 && test_name.substr(0, 9) == "admission_") test_script(test_name);
        else fail($sformatf("unknown test %s", test_name));
      end
    endcase

    $display("%0d jobs, %0d spectra, %0d passed over, %0d commits applied, %0d rejected, %0d overruns",
             job_serial, spectra_done, deferrals, applied_count, rejected_count, overrun_count);
    $display("%0d activations checked to the clock", activation_checks);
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
