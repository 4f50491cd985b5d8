// =============================================================================
// gdc_formal_tx_scheduler.sv : transmit scheduler proof harness
// =============================================================================

module gdc_formal_tx_scheduler
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  parameter int TICK_GAP       = 8,
  parameter int DONE_LIMIT     = 64,
  parameter int READY_LIMIT    = 8,
  parameter int INVERSE_LIMIT  = 16,
  parameter int RELEASE_LIMIT  = 16,
  parameter int DRAIN_CLOCKS   = 8,
  parameter int EXPECTED_DEPTH = 8
) (
  input logic                     clk,
  input logic                     run_free,
  input logic                     commit_free,
  input logic                     chan_start_free,
  input logic [CHANNEL_W-1:0]     chan_channel_free,
  input logic [1:0]               chan_word_free,
  input logic                     chan_enable_free,
  input logic [2:0]               chan_subband_free,
  input logic [2:0]               chan_mod_free,
  input logic [1:0]               chan_rate_free,
  input logic [1:0]               chan_signature_free,
  input logic                     tick_free,
  input logic                     ready_free,
  input logic                     done_free,
  input logic [CHANNEL_W-1:0]     done_channel_free,
  input logic                     inverse_ready_free,
  input logic                     release_free,
  input logic [TX_POOL_BUF_W-1:0] release_spectrum_free
);

  localparam int SLOT_SHIFT  = $clog2(TX_SLOT_PFB_FRAMES);
  localparam int AGE_W       = 8;
  localparam int GAP_W       = $clog2(TICK_GAP + 1);
  localparam int SIGNATURE_W = 2;
  localparam int EXPECTED_W  = $clog2(EXPECTED_DEPTH);
  localparam int COUNT_W     = $clog2(CHANNELS + 1);

  // Fields that the harness writes, with the rate step as a code
  typedef struct packed {
    logic                       enable;
    logic [SUBBAND_FIELD_W-1:0] subband;
    logic [2:0]                 mod;
    logic [1:0]                 rate;
    logic [SIGNATURE_W-1:0]     signature;
  } plan_entry_t;

  typedef struct packed {
    logic [SUBBAND_W-1:0]      subband;
    logic [FRAME_NUMBER_W-1:0] frame;
    logic [1:0]                age;
  } expected_t;

  function automatic logic [RATE_STEP_W-1:0] rate_value(logic [1:0] code);
    case (code)
      2'd1:    return TX_RATE_STEP_MIN;
      2'd2:    return TX_RATE_STEP_MAX;
      2'd3:    return TX_RATE_STEP_MIN + 1'b1;
      default: return '0;
    endcase
  endfunction

  function automatic logic [SUBBAND_W-1:0] reverse(logic [SUBBAND_W-1:0] value);
    for (int bit_index = 0; bit_index < SUBBAND_W; bit_index++) begin
      reverse[bit_index] = value[SUBBAND_W-1-bit_index];
    end
  endfunction

  // ===========================================================================
  // Environment choices, free or scripted
  // ===========================================================================

  logic                     run;
  logic                     commit_request;
  logic                     chan_start;
  logic [CHANNEL_W-1:0]     chan_channel;
  logic [1:0]               chan_word;
  logic                     chan_enable;
  logic [2:0]               chan_subband;
  logic [2:0]               chan_mod;
  logic [1:0]               chan_rate;
  logic [1:0]               chan_signature;
  logic                     tick_choice;
  logic                     ready_choice;
  logic                     done_choice;
  logic [CHANNEL_W-1:0]     done_channel_choice;
  logic                     inverse_ready_choice;
  logic                     release_choice;
  logic [TX_POOL_BUF_W-1:0] release_spectrum_choice;

  // ===========================================================================
  // Interfaces and unit
  // ===========================================================================

  gdc_tx_timeline_if                        timeline (.clk(clk));
  gdc_tx_job_if                             job (.clk(clk));
  gdc_tx_inverse_if                         inverse (.clk(clk));
  gdc_tx_done_if                            done (.clk(clk));
  gdc_access_if #(.INDEX_W(CHAN_INDEX_W))   chan_access (.clk(clk));
  gdc_access_if #(.INDEX_W(STATUS_INDEX_W)) status_access (.clk(clk));
  gdc_event_if                              events (.clk(clk));

  logic                       commit_pending;
  logic                       commit_applied;
  logic                       commit_rejected;
  logic [3:0]                 reject_reason;
  logic [CHANNEL_FIELD_W-1:0] reject_index;
  logic [CHANNELS-1:0]        channel_enabled;
  logic                       running;
  logic                       reset_n;

  gdc_tx_scheduler #(
    .DRAIN_CLOCKS (DRAIN_CLOCKS)
  ) u_scheduler (
    .clk             (clk),
    .rst_n           (reset_n),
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

  assign status_access.req   = 1'b0;
  assign status_access.write = 1'b0;
  assign status_access.index = '0;
  assign status_access.wdata = '0;

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Reset is asserted in the first clock alone. It is made here rather than
  // assumed on an input, so that the engine folds it into constants.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign reset_n = started;

  // ===========================================================================
  // Bank stub
  // ===========================================================================

  // Ticks come at least TICK_GAP clocks apart while running, which takes in
  // the bank's own spacing of TX_PFB_FRAME_CLOCKS and every slower pace
  logic [GAP_W-1:0]          spacing;
  logic [TX_PFB_FRAME_W-1:0] next_pfb_frame;
  logic [FRAME_NUMBER_W-1:0] next_frame;
  logic                      tick;

  assign tick                 = running && tick_choice && (spacing == '0);
  assign timeline.running     = running;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      spacing            <= '0;
      next_pfb_frame     <= '0;
      next_frame         <= '0;
      timeline.tick      <= 1'b0;
      timeline.pfb_frame <= '0;
      timeline.frame     <= '0;
    end else if (!running) begin
      spacing        <= '0;
      next_pfb_frame <= '0;
      next_frame     <= '0;
      timeline.tick  <= 1'b0;
    end else begin
      timeline.tick <= tick;
      if (tick) begin
        timeline.pfb_frame <= next_pfb_frame;
        timeline.frame     <= next_frame;
        next_pfb_frame     <= next_pfb_frame + 1'b1;
        spacing            <= GAP_W'(TICK_GAP - 1);
        if (next_pfb_frame == '1) begin
          next_frame <= next_frame + 1'b1;
        end
      end else if (spacing != '0) begin
        spacing <= spacing - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Issue timeline of the reference
  // ===========================================================================

  // Issue slot u of issue frame n starts at bank slot u - TX_LEAD. The unit
  // applies a commit three clocks after the tick of issue slot 0.
  logic                      slot_start;
  logic [SUBBAND_W:0]        lead_slot;
  logic [SUBBAND_W-1:0]      slot_number;
  logic [FRAME_NUMBER_W-1:0] slot_frame;
  logic [2:0]                boundary_pipe;
  logic [FRAME_NUMBER_W-1:0] boundary_frame [3];
  logic                      running_seen;
  logic                      run_rise;
  logic                      run_fell;

  assign lead_slot   = (SUBBAND_W + 1)'(timeline.pfb_frame >> SLOT_SHIFT) + (SUBBAND_W + 1)'(TX_LEAD);
  assign slot_start  = timeline.tick && running
                    && (timeline.pfb_frame[SLOT_SHIFT-1:0] == '0);
  assign slot_number = lead_slot[SUBBAND_W-1:0];
  assign slot_frame  = timeline.frame + FRAME_NUMBER_W'(lead_slot[SUBBAND_W]);
  assign run_rise    = running && !running_seen;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      boundary_pipe  <= '0;
      running_seen   <= 1'b0;
      run_fell       <= 1'b0;
      for (int stage = 0; stage < 3; stage++) begin
        boundary_frame[stage] <= '0;
      end
    end else begin
      boundary_pipe     <= {boundary_pipe[1:0], slot_start && (slot_number == '0)};
      boundary_frame[0] <= slot_frame;
      boundary_frame[1] <= boundary_frame[0];
      boundary_frame[2] <= boundary_frame[1];
      running_seen      <= running;
      if (running_seen && !running) begin
        run_fell <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Register accesses
  // ===========================================================================

  // One access at a time, so COMMIT never meets a CHAN write. Sub-bands up to
  // 7 and modulations up to 7 let a commit fail its range check.
  always_ff @(posedge clk) begin
    if (!reset_n) begin
      chan_access.req   <= 1'b0;
      chan_access.write <= 1'b0;
      chan_access.index <= '0;
      chan_access.wdata <= '0;
    end else if (!chan_access.req) begin
      if (chan_start) begin
        chan_access.req   <= 1'b1;
        chan_access.write <= 1'b1;
        chan_access.index <= {chan_channel, chan_word};
        case (chan_word)
          2'd0:    chan_access.wdata <= {16'h0000, 5'b00000, chan_subband, 1'b0, chan_mod,
                                         3'b000, chan_enable};
          2'd1:    chan_access.wdata <= 32'(chan_signature);
          default: chan_access.wdata <= 32'(rate_value(chan_rate));
        endcase
      end
    end else if (chan_access.done) begin
      chan_access.req <= 1'b0;
    end
  end

  always_comb begin
    if (chan_access.req || chan_start) begin
      assume (!commit_request);
    end
    if (chan_start) begin
      assume (chan_word != 2'd3);
    end
  end

  // ===========================================================================
  // Reference shadow table and plans
  // ===========================================================================

  plan_entry_t               shadow    [CHANNELS];
  plan_entry_t               committed [CHANNELS];
  plan_entry_t               active    [CHANNELS];
  plan_entry_t               previous  [CHANNELS];
  logic                      active_valid;
  logic                      previous_valid;
  logic [FRAME_NUMBER_W-1:0] active_frame;
  logic                      pending_seen;
  logic                      applied_now;
  logic                      applied_boundary;
  logic [CHANNEL_W-1:0]      access_channel;
  logic [1:0]                access_word;
  logic [1:0]                applied_count;
  logic [1:0]                boundary_count;

  assign access_channel   = chan_access.index[2 +: CHANNEL_W];
  assign access_word      = chan_access.index[1:0];
  assign applied_now      = pending_seen && !commit_pending && commit_applied;
  assign applied_boundary = boundary_pipe[2];

  function automatic logic from_previous(logic [FRAME_NUMBER_W-1:0] frame);
    return previous_valid && ($signed(frame - active_frame) < 0);
  endfunction

  function automatic plan_entry_t plan_of(logic [FRAME_NUMBER_W-1:0] frame,
                                          logic [CHANNEL_W-1:0] channel);
    return from_previous(frame) ? previous[channel] : active[channel];
  endfunction

  function automatic logic [CHANNELS-1:0] block_of(logic [FRAME_NUMBER_W-1:0] frame,
                                                   logic [SUBBAND_W-1:0] subband);
    plan_entry_t entry;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      entry            = plan_of(frame, CHANNEL_W'(channel));
      block_of[channel] = entry.enable && (entry.subband == SUBBAND_FIELD_W'(subband));
    end
  endfunction

  function automatic logic restarts(plan_entry_t next, plan_entry_t current, logic current_valid);
    return next.enable && (!current_valid || !current.enable || (next.mod != current.mod)
                           || (next.rate != current.rate));
  endfunction

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      pending_seen   <= 1'b0;
      active_valid   <= 1'b0;
      previous_valid <= 1'b0;
      active_frame   <= '0;
      applied_count  <= '0;
      boundary_count <= '0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        shadow[channel]    <= '0;
        committed[channel] <= '0;
        active[channel]    <= '0;
        previous[channel]  <= '0;
      end
    end else begin
      pending_seen <= commit_pending;

      // A rise of RUN follows a drain, in which the unit releases the
      // previous plan, and the bank restarts its frame numbers, so every job
      // after it reads the active plan
      if (run_rise) begin
        previous_valid <= 1'b0;
      end

      if (chan_access.req && chan_access.done && !chan_access.error) begin
        case (access_word)
          2'd0: begin
            shadow[access_channel].enable  <= chan_access.wdata[0];
            shadow[access_channel].mod     <= chan_access.wdata[6:4];
            shadow[access_channel].subband <= chan_access.wdata[15:8];
          end
          2'd1: begin
            shadow[access_channel].signature <= chan_access.wdata[SIGNATURE_W-1:0];
          end
          default: begin
            shadow[access_channel].rate <= (chan_access.wdata[RATE_STEP_W-1:0] == TX_RATE_STEP_MIN) ? 2'd1
                                         : (chan_access.wdata[RATE_STEP_W-1:0] == TX_RATE_STEP_MAX) ? 2'd2
                                         : (chan_access.wdata[RATE_STEP_W-1:0] == '0) ? 2'd0 : 2'd3;
          end
        endcase
      end

      if (commit_request && !commit_pending) begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          committed[channel] <= shadow[channel];
        end
      end

      if (applied_now) begin
        active_valid   <= 1'b1;
        previous_valid <= active_valid && applied_boundary;
        active_frame   <= boundary_frame[2];
        if (applied_count != '1) begin
          applied_count <= applied_count + 1'b1;
        end
        for (int channel = 0; channel < CHANNELS; channel++) begin
          active[channel]   <= committed[channel];
          previous[channel] <= active[channel];
        end
      end

      if (applied_boundary && active_valid && (boundary_count != '1)) begin
        boundary_count <= boundary_count + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Jobs in flight and done reports
  // ===========================================================================

  logic                 handshake;
  logic [CHANNEL_W-1:0] job_channel;
  plan_entry_t          job_entry;
  logic [CHANNELS-1:0]  flight;
  logic [AGE_W-1:0]     flight_age [CHANNELS];

  assign handshake   = job.valid && job.ready;
  assign job_channel = job.desc.channel;
  assign job_entry   = plan_of(job.desc.frame, job_channel);

  assign job.ready    = ready_choice;
  assign done.valid   = done_choice;
  assign done.channel = done_channel_choice;
  assign done.status  = '0;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      flight <= '0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        flight_age[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (done.valid && (done.channel == CHANNEL_W'(channel))) begin
          flight[channel] <= 1'b0;
        end
        if (handshake && (job_channel == CHANNEL_W'(channel))) begin
          flight[channel] <= 1'b1;
        end
        flight_age[channel] <= flight[channel] ? flight_age[channel] + 1'b1 : '0;
      end
    end
  end

  // A done report names a job in flight and comes within DONE_LIMIT clocks
  always_comb begin
    if (done.valid) begin
      assume (flight[done.channel]);
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      assume (!(flight[channel] && (flight_age[channel] >= AGE_W'(DONE_LIMIT))));
    end
  end

  // ===========================================================================
  // Inverse jobs and spectrum releases
  // ===========================================================================

  logic [TX_POOL-1:0] spectrum_read;
  logic [AGE_W-1:0]   spectrum_age [TX_POOL];
  logic               inverse_taken;

  assign inverse.ready            = inverse_ready_choice;
  assign inverse.release_valid    = release_choice;
  assign inverse.release_spectrum = release_spectrum_choice;
  assign inverse_taken            = inverse.valid && inverse.ready && !inverse.desc.empty;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      spectrum_read <= '0;
      for (int buffer = 0; buffer < TX_POOL; buffer++) begin
        spectrum_age[buffer] <= '0;
      end
    end else begin
      for (int buffer = 0; buffer < TX_POOL; buffer++) begin
        if (inverse.release_valid && (inverse.release_spectrum == TX_POOL_BUF_W'(buffer))) begin
          spectrum_read[buffer] <= 1'b0;
        end
        if (inverse_taken && (inverse.desc.spectrum == TX_POOL_BUF_W'(buffer))) begin
          spectrum_read[buffer] <= 1'b1;
        end
        spectrum_age[buffer] <= spectrum_read[buffer] ? spectrum_age[buffer] + 1'b1 : '0;
      end
    end
  end

  // A spectrum is released once, after its inverse job has been taken
  always_comb begin
    if (inverse.release_valid) begin
      assume (spectrum_read[inverse.release_spectrum]);
    end
  end

`ifdef GDC_FORMAL_PACED
  // ===========================================================================
  // Response limits
  // ===========================================================================

  // The runs over every trace keep the engines' answers within these limits,
  // so that the slot backlog stays within the reference queue
  logic [AGE_W-1:0] job_wait;
  logic [AGE_W-1:0] inverse_wait;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      job_wait     <= '0;
      inverse_wait <= '0;
    end else begin
      job_wait     <= (job.valid && !job.ready) ? job_wait + 1'b1 : '0;
      inverse_wait <= (inverse.valid && !inverse.ready) ? inverse_wait + 1'b1 : '0;
    end
  end

  always_comb begin
    if (job.valid && (job_wait >= AGE_W'(READY_LIMIT - 1))) begin
      assume (job.ready);
    end
    if (inverse.valid && (inverse_wait >= AGE_W'(INVERSE_LIMIT - 1))) begin
      assume (inverse.ready);
    end
    for (int buffer = 0; buffer < TX_POOL; buffer++) begin
      assume (!(spectrum_read[buffer] && (spectrum_age[buffer] >= AGE_W'(RELEASE_LIMIT))));
    end
  end
`endif

  // A spectrum that a block's jobs have used stays held until its release
  logic [TX_POOL-1:0] spectrum_held;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      spectrum_held <= '0;
    end else begin
      if (inverse.release_valid) begin
        spectrum_held[inverse.release_spectrum] <= 1'b0;
      end
      if (job.valid && job.ready) begin
        spectrum_held[job.desc.spectrum] <= 1'b1;
      end
    end
  end

`ifdef GDC_FORMAL_SCRIPT
  // ===========================================================================
  // Register script
  // ===========================================================================

  // Channel 0 starts in the sub-band of issue slot 3 and channel 1 in that of
  // slot 0. The second commit moves channel 0 to slot 0 and changes a field
  // of channel 1, so that channel 0 is still in flight from slot 3 when the
  // walk of slot 0 reaches it, and it is retried after channel 1. RUN rises
  // with the second commit, so that its load check runs on a moving timeline
  // and it is applied at a plan boundary. RUN falls for one clock at the moved
  // channel's first job of the new plan and restarts every channel.
  localparam int FIRST_WRITES  = 5;
  localparam int SECOND_WRITES = 7;

  logic [2:0] write_count;
  logic [1:0] commits_sent;
  logic       run_pause;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      write_count  <= '0;
      commits_sent <= '0;
    end else begin
      if (chan_access.req && chan_access.done && (write_count != '1)) begin
        write_count <= write_count + 1'b1;
      end
      if (commit_request) begin
        commits_sent <= commits_sent + 1'b1;
      end
    end
  end

  always_comb begin
    chan_channel   = '0;
    chan_word      = 2'd0;
    chan_enable    = 1'b1;
    chan_subband   = 3'd0;
    chan_mod       = 3'd0;
    chan_rate      = 2'd1;
    chan_signature = 2'd0;
    case (write_count)
      3'd0: begin chan_channel = CHANNEL_W'(0); chan_subband = 3'd3; end
      3'd1: begin chan_channel = CHANNEL_W'(0); chan_word = 2'd2; end
      3'd2: begin chan_channel = CHANNEL_W'(1); end
      3'd3: begin chan_channel = CHANNEL_W'(1); chan_word = 2'd2; end
      3'd4: begin chan_channel = CHANNEL_W'(0); chan_word = 2'd1; chan_signature = 2'd1; end
      3'd5: begin chan_channel = CHANNEL_W'(0); end
      default: begin chan_channel = CHANNEL_W'(1); chan_word = 2'd1; chan_signature = 2'd2; end
    endcase
  end

  assign run            = (commits_sent == 2'd2) && !run_pause;
  assign chan_start     = !chan_access.req && !commit_pending
                       && (((commits_sent == 2'd0) && (write_count < 3'(FIRST_WRITES)))
                           || ((commits_sent == 2'd1) && (applied_count != '0)
                               && (write_count < 3'(SECOND_WRITES))));
  assign commit_request = !chan_access.req && !commit_pending
                       && (((commits_sent == 2'd0) && (write_count == 3'(FIRST_WRITES)))
                           || ((commits_sent == 2'd1) && (write_count == 3'(SECOND_WRITES))));
`else
  assign run            = run_free;
  assign commit_request = commit_free;
  assign chan_start     = chan_start_free;
  assign chan_channel   = chan_channel_free;
  assign chan_word      = chan_word_free;
  assign chan_enable    = chan_enable_free;
  assign chan_subband   = chan_subband_free;
  assign chan_mod       = chan_mod_free;
  assign chan_rate      = chan_rate_free;
  assign chan_signature = chan_signature_free;
`endif

`ifdef GDC_FORMAL_SCENARIO
  // ===========================================================================
  // Timing script
  // ===========================================================================

  // The bank stub ticks every TICK_GAP clocks, done reports come SCRIPT_DONE
  // clocks after the job and a spectrum is released SCRIPT_RELEASE clocks
  // after its inverse job is taken
  localparam int SCRIPT_DONE    = 24;
  localparam int SCRIPT_RELEASE = 8;

  assign tick_choice          = 1'b1;
  assign ready_choice         = 1'b1;
  assign inverse_ready_choice = 1'b1;

  always_comb begin
    done_choice         = 1'b0;
    done_channel_choice = '0;
    for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
      if (flight[channel] && (flight_age[channel] == AGE_W'(SCRIPT_DONE - 1))) begin
        done_choice         = 1'b1;
        done_channel_choice = CHANNEL_W'(channel);
      end
    end
    release_choice          = 1'b0;
    release_spectrum_choice = '0;
    for (int buffer = TX_POOL - 1; buffer >= 0; buffer--) begin
      if (spectrum_read[buffer] && (spectrum_age[buffer] == AGE_W'(SCRIPT_RELEASE - 1))) begin
        release_choice          = 1'b1;
        release_spectrum_choice = TX_POOL_BUF_W'(buffer);
      end
    end
  end
`else
  // The timed runs keep the script's ticks and leave the rest free
`ifdef GDC_FORMAL_TICKS
  assign tick_choice             = 1'b1;
`else
  assign tick_choice             = tick_free;
`endif
  assign ready_choice            = ready_free;
  assign inverse_ready_choice    = inverse_ready_free;
  assign done_choice             = done_free;
  assign done_channel_choice     = done_channel_free;
  assign release_choice          = release_free;
  assign release_spectrum_choice = release_spectrum_free;
`endif

  // ===========================================================================
  // Issue slots owed a block
  // ===========================================================================

  // Every issue slot is queued in order. A slot's block is known once its
  // activation can no longer come, three clocks after its tick, and a slot
  // with no channel in its plan is then dropped.
  expected_t               expected [EXPECTED_DEPTH];
  logic [EXPECTED_W:0]     expected_count;
  logic                    inverse_push;
  tx_inverse_desc_t        push_desc;
  logic [JOB_LIST_W-1:0]   push_jobs;
  logic                    head_empty;
  logic                    block_found;
  logic [EXPECTED_W-1:0]   block_index;

  assign inverse_push = u_scheduler.u_issue.inverse_push;
  assign push_desc    = u_scheduler.u_issue.inverse_entry.desc;
  assign push_jobs    = u_scheduler.u_issue.inverse_entry.jobs;
  assign head_empty   = (expected_count != '0) && (expected[0].age == 2'd3)
                     && (block_of(expected[0].frame, expected[0].subband) == '0);

  always_comb begin
    block_found = 1'b0;
    block_index = '0;
    for (int index = EXPECTED_DEPTH - 1; index >= 0; index--) begin
      if (((EXPECTED_W + 1)'(index) < expected_count)
          && (block_of(expected[index].frame, expected[index].subband) != '0)) begin
        block_found = 1'b1;
        block_index = EXPECTED_W'(index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!reset_n || !running) begin
      expected_count <= '0;
      for (int index = 0; index < EXPECTED_DEPTH; index++) begin
        expected[index] <= '0;
      end
    end else begin
      expected_t           queue [EXPECTED_DEPTH];
      logic [EXPECTED_W:0] count;
      int                  drop;
      drop  = 0;
      count = expected_count;
      for (int index = 0; index < EXPECTED_DEPTH; index++) begin
        queue[index] = expected[index];
        if (queue[index].age != 2'd3) begin
          queue[index].age = queue[index].age + 1'b1;
        end
      end
      if (inverse_push && !push_desc.empty && block_found) begin
        drop = int'(block_index) + 1;
      end else if (head_empty) begin
        drop = 1;
      end
      for (int index = 0; index < EXPECTED_DEPTH; index++) begin
        if (index + drop < EXPECTED_DEPTH) begin
          queue[index] = queue[index + drop];
        end else begin
          queue[index] = '0;
        end
      end
      count = count - (EXPECTED_W + 1)'(drop);
      if (slot_start && (count != (EXPECTED_W + 1)'(EXPECTED_DEPTH))) begin
        queue[count[EXPECTED_W-1:0]] = '{subband: reverse(slot_number), frame: slot_frame,
                                         age: 2'd0};
        count = count + 1'b1;
      end
      expected_count <= count;
      for (int index = 0; index < EXPECTED_DEPTH; index++) begin
        expected[index] <= queue[index];
      end
    end
  end

  // ===========================================================================
  // Block in progress
  // ===========================================================================

  logic                      block_open;
  logic [SUBBAND_W-1:0]      block_subband;
  logic [FRAME_NUMBER_W-1:0] block_frame;
  logic [TX_POOL_BUF_W-1:0]  block_spectrum;
  logic [CHANNELS-1:0]       block_paid;
  logic [CHANNELS-1:0]       block_busy;
  logic [CHANNEL_W-1:0]      block_top;
  logic [COUNT_W-1:0]        block_jobs;
  logic [CHANNELS-1:0]       job_block;
  logic [CHANNELS-1:0]       push_block;
  logic                      job_passes;
  logic                      job_retried;

  assign job_block  = block_of(job.desc.frame, job.desc.subband);
  assign push_block = block_of(push_desc.frame, push_desc.subband);
  assign job_retried = block_open && (job_channel < block_top);

  // A job may pass a lower channel of its block only if that channel has been
  // in flight since the last block closed
  always_comb begin
    job_passes = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if ((CHANNEL_W'(channel) < job_channel) && job_block[channel]
          && !(block_open && block_paid[channel]) && !block_busy[channel]) begin
        job_passes = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      block_open     <= 1'b0;
      block_subband  <= '0;
      block_frame    <= '0;
      block_spectrum <= '0;
      block_paid     <= '0;
      block_busy     <= '0;
      block_top      <= '0;
      block_jobs     <= '0;
    end else begin
      block_busy <= block_busy | flight;
      if (handshake) begin
        block_open     <= 1'b1;
        block_subband  <= job.desc.subband;
        block_frame    <= job.desc.frame;
        block_spectrum <= job.desc.spectrum;
        block_paid     <= (block_open ? block_paid : '0) | (CHANNELS'(1) << job_channel);
        block_jobs     <= (block_open ? block_jobs : '0) + 1'b1;
        if (!block_open || (job_channel > block_top)) begin
          block_top <= job_channel;
        end
      end
      if (inverse_push) begin
        block_open <= 1'b0;
        block_busy <= flight;
      end
    end
  end

  // ===========================================================================
  // Frames of each channel
  // ===========================================================================

  logic [CHANNELS-1:0]       paid_in_run;
  logic [FRAME_NUMBER_W-1:0] last_frame [CHANNELS];
  logic [FRAME_NUMBER_W-1:0] next_job_frame;
  plan_entry_t               next_job_entry;

  assign next_job_frame = last_frame[job_channel] + 1'b1;
  assign next_job_entry = plan_of(next_job_frame, job_channel);

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      paid_in_run <= '0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        last_frame[channel] <= '0;
      end
    end else begin
      if (run_rise) begin
        paid_in_run <= '0;
      end
      if (handshake) begin
        paid_in_run[job_channel] <= 1'b1;
        last_frame[job_channel]  <= job.desc.frame;
      end
    end
  end

  // ===========================================================================
  // Restart marks
  // ===========================================================================

  // A commit marks the channels it restarts. The mark of the latest
  // activation is owed to a job of the new plan only, and a mark that a later
  // activation has passed is owed to any job. A rise of RUN owes a restart
  // to every channel enabled in the active plan.
  logic [CHANNELS-1:0] restart_old;
  logic [CHANNELS-1:0] restart_new;
  logic                job_new_plan;
  logic                restart_owed;

  assign job_new_plan = !from_previous(job.desc.frame);
  assign restart_owed = restart_old[job_channel] || (restart_new[job_channel] && job_new_plan);

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      restart_old <= '0;
      restart_new <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic paid;
        logic old_next;
        logic new_next;
        paid     = handshake && (job_channel == CHANNEL_W'(channel));
        old_next = restart_old[channel] && !paid;
        new_next = restart_new[channel] && !(paid && job_new_plan);
        if (applied_now) begin
          old_next = old_next || new_next;
          new_next = restarts(committed[channel], active[channel], active_valid);
        end
        if (run_rise && active[channel].enable) begin
          old_next = 1'b1;
        end
        restart_old[channel] <= old_next;
        restart_new[channel] <= new_next;
      end
    end
  end

  // ===========================================================================
  // In-flight invariants
  // ===========================================================================

  // The unit marks a channel in flight from its load to its done report, so
  // the mark stands for a waiting descriptor or a job that the harness holds
  // in flight, never both, and the walk loads only a channel it found free.
  // Walk states 5 and 6 are the entry read and the load
  localparam logic [3:0] WALK_ENTRY = 4'd5;
  localparam logic [3:0] WALK_LOAD  = 4'd6;

  logic walk_chosen;

  assign walk_chosen = (4'(u_scheduler.u_issue.walk_state) == WALK_ENTRY)
                    || (4'(u_scheduler.u_issue.walk_state) == WALK_LOAD);

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_flight
    logic waiting;

    assign waiting = job.valid && (job_channel == CHANNEL_W'(channel));

    always_ff @(posedge clk) begin
      if (reset_n && started) begin
        a_inv_flight : assert (u_scheduler.u_issue.in_flight[channel] == (flight[channel] || waiting));
        a_inv_flight_once : assert (!(flight[channel] && waiting));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      a_inv_walk_free : assert (!walk_chosen
                                || !u_scheduler.u_issue.in_flight[u_scheduler.u_issue.channel]);
    end
  end

  // The slot queue holds slot_count entries from its head to its tail
  localparam int SLOT_PTR_W = $clog2(TX_SLOT_QUEUE_DEPTH);

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      a_inv_slot_queue : assert ((u_scheduler.u_issue.slot_count <= (SLOT_PTR_W + 1)'(TX_SLOT_QUEUE_DEPTH))
                                 && (u_scheduler.u_issue.slot_tail
                                     == u_scheduler.u_issue.slot_head
                                        + u_scheduler.u_issue.slot_count[SLOT_PTR_W-1:0]));
    end
  end

  // ===========================================================================
  // Pool ownership
  // ===========================================================================

  // Every held spectrum of the unit has exactly one owner: the walk that
  // claimed it, an entry of the inverse queue, the offered inverse job or the
  // placement unit reading it. No job has used the walk's spectrum before the
  // block's first job is taken.
  localparam logic [3:0] WALK_LIST    = 4'd3;
  localparam logic [3:0] WALK_CLOSE   = 4'd7;
  localparam logic [3:0] WALK_INVERSE = 4'd8;
  localparam int INVERSE_PTR_W = $clog2(TX_INVERSE_QUEUE_DEPTH);
  localparam int OWNER_W       = $clog2(TX_INVERSE_QUEUE_DEPTH + 4);

  logic [3:0]               walk_state;
  logic                     walk_claimed;
  logic [TX_POOL_BUF_W-1:0] walk_spectrum;
  logic [OWNER_W-1:0]       owners [TX_POOL];

  assign walk_state    = 4'(u_scheduler.u_issue.walk_state);
  assign walk_spectrum = u_scheduler.u_issue.spectrum;
  assign walk_claimed  = ((walk_state >= WALK_LIST) && (walk_state <= WALK_CLOSE))
                      || ((walk_state == WALK_INVERSE) && !u_scheduler.u_issue.inverse_entry.desc.empty);

  always_comb begin
    for (int buffer = 0; buffer < TX_POOL; buffer++) begin
      owners[buffer] = OWNER_W'(walk_claimed && (walk_spectrum == TX_POOL_BUF_W'(buffer)))
                     + OWNER_W'(inverse.valid && !inverse.desc.empty
                                && (inverse.desc.spectrum == TX_POOL_BUF_W'(buffer)))
                     + OWNER_W'(spectrum_read[buffer]);
      for (int index = 0; index < TX_INVERSE_QUEUE_DEPTH; index++) begin
        if (((INVERSE_PTR_W + 1)'(index) < u_scheduler.u_issue.inverse_count)
            && !u_scheduler.u_issue.inverse_queue[INVERSE_PTR_W'(u_scheduler.u_issue.inverse_head
                                                               + INVERSE_PTR_W'(index))].desc.empty
            && (u_scheduler.u_issue.inverse_queue[INVERSE_PTR_W'(u_scheduler.u_issue.inverse_head
                                                                + INVERSE_PTR_W'(index))].desc.spectrum
                == TX_POOL_BUF_W'(buffer))) begin
          owners[buffer] = owners[buffer] + 1'b1;
        end
      end
    end
  end

  for (genvar buffer = 0; buffer < TX_POOL; buffer++) begin : g_pool
    always_ff @(posedge clk) begin
      if (reset_n && started) begin
        a_pool_owner : assert (owners[buffer] == OWNER_W'(u_scheduler.u_issue.pool_held[buffer]));
        a_pool_used : assert (!spectrum_held[buffer]
                              || (u_scheduler.u_issue.pool_held[buffer]
                                  && !(walk_claimed && !block_open
                                       && (walk_spectrum == TX_POOL_BUF_W'(buffer)))));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      a_pool_job : assert (!job.valid || (walk_claimed && (job.desc.spectrum == walk_spectrum)
                                          && (u_scheduler.u_issue.issued != '0)));
      a_pool_block : assert (!block_open || (walk_claimed && (block_spectrum == walk_spectrum)
                                             && (u_scheduler.u_issue.issued != '0)));
      a_pool_entry : assert (!((walk_state == WALK_INVERSE) && !u_scheduler.u_issue.inverse_entry.desc.empty)
                             || (u_scheduler.u_issue.inverse_entry.desc.spectrum == walk_spectrum));
      a_inverse_queue : assert ((u_scheduler.u_issue.inverse_count <= (INVERSE_PTR_W + 1)'(TX_INVERSE_QUEUE_DEPTH))
                                && (u_scheduler.u_issue.inverse_tail
                                    == u_scheduler.u_issue.inverse_head
                                       + u_scheduler.u_issue.inverse_count[INVERSE_PTR_W-1:0]));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      // No channel has two jobs in flight
      if (handshake) begin
        a_one_in_flight : assert (!flight[job_channel]);
      end

      // Each job belongs to the block of its slot, from the plan of its frame
      if (handshake) begin
        a_job_enabled : assert (job_block[job_channel]);
        a_job_fields : assert ((job.desc.fine_freq[SIGNATURE_W-1:0] == job_entry.signature)
                               && (job.desc.mod == mod_e'(job_entry.mod))
                               && (job.desc.rate_step == rate_value(job_entry.rate)));
        a_job_contiguous : assert (!block_open || ((job.desc.subband == block_subband)
                                                   && (job.desc.frame == block_frame)
                                                   && (job.desc.spectrum == block_spectrum)));
        a_job_once : assert (!(block_open && block_paid[job_channel]));
        a_list_order : assert (!job_passes);
        a_list_order_retry : assert (!job_retried || block_busy[job_channel]);
      end

      // A block closes with its inverse job, in slot order and complete
      if (inverse_push && !push_desc.empty) begin
        a_inverse_of_block : assert (block_open && (push_desc.subband == block_subband)
                                     && (push_desc.frame == block_frame)
                                     && (push_desc.spectrum == block_spectrum)
                                     && (COUNT_W'(push_jobs) == block_jobs));
        if (running) begin
          a_block_in_order : assert (block_found
                                     && (expected[block_index].subband == push_desc.subband)
                                     && (expected[block_index].frame == push_desc.frame));
          a_block_complete : assert (block_paid == push_block);
        end
      end
      if (inverse_push && push_desc.empty) begin
        a_inverse_empty : assert (!block_open && (push_block == '0));
      end

      // A block claims only a spectrum that no earlier block still holds
      if (handshake && !block_open) begin
        a_pool_claim_free : assert (!spectrum_held[job.desc.spectrum]);
      end
      a_expected_room : assert (!(slot_start && (expected_count == (EXPECTED_W + 1)'(EXPECTED_DEPTH))));

      // One job in every frame for a channel enabled in the plan of each
      if (handshake && paid_in_run[job_channel]) begin
        a_frame_after_last : assert ($signed(job.desc.frame - last_frame[job_channel]) > 0);
        if (next_job_entry.enable) begin
          a_frame_no_gap : assert (job.desc.frame == next_job_frame);
        end
      end

      // A commit applies at one plan boundary of the issue timeline
      if (applied_now) begin
        a_activation_boundary : assert (applied_boundary || !running_seen);
      end
      if (run_rise) begin
        a_rise_plan_released : assert (!u_scheduler.u_commit.old_valid);
      end

      // A restarting change or a RUN rise restarts the channel exactly once
      if (handshake) begin
        a_restart_exact : assert (job.desc.restart == restart_owed);
      end
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic                 moved_applied;
  logic [CHANNELS-1:0]  moved;
  logic                 moved_paid;
  logic                 second_boundary;
  logic                 restart_taken;
  logic                 retried;
  logic                 run_restart;

  always_comb begin
    moved_applied = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (applied_now && applied_boundary && active_valid && active[channel].enable
          && committed[channel].enable && (active[channel].subband != committed[channel].subband)) begin
        moved_applied = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      moved <= '0;
    end else begin
      if (moved_applied) begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          moved[channel] <= active[channel].enable && committed[channel].enable
                         && (active[channel].subband != committed[channel].subband);
        end
      end
    end
  end

  assign moved_paid      = handshake && moved[job_channel] && job_new_plan;
  assign second_boundary = applied_boundary && (boundary_count == 2'd1);
  assign restart_taken   = handshake && job.desc.restart;
  assign retried         = handshake && job_retried;
  assign run_restart     = handshake && job.desc.restart && run_fell;

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      c_second_boundary : cover (second_boundary);
      c_moved_applied : cover (moved_applied);
      c_restart_taken : cover (restart_taken);
      c_retried : cover (retried);
      c_moved_paid : cover (moved_paid);
      c_run_restart : cover (run_restart);
    end
  end

  // A reach run passes when every cover has been met on one trace
  logic [5:0] hits;
  logic [5:0] covered;

  assign hits = {second_boundary, moved_applied, restart_taken, retried, moved_paid, run_restart};

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      covered <= '0;
    end else begin
      covered <= covered | hits;
    end
  end

`ifdef GDC_FORMAL_CUT
  // ===========================================================================
  // Load check answer
  // ===========================================================================

  // The runs over every trace cut the load check out of the model, since no
  // property reads it. Its answer, admit or reject, is left free and comes in
  // the second clock of the builder's wait in place of its 67 clocks of steps.
  localparam logic [2:0] BUILD_ADMIT = 3'd3;

  always_comb begin
    assume (u_scheduler.u_admit.done == ((3'(u_scheduler.u_builder.state) == BUILD_ADMIT)
                                         && !u_scheduler.u_builder.admit_start));
`ifdef GDC_FORMAL_REACH
    // Cover traces admit every plan
    assume (!u_scheduler.u_admit.rejected);
`endif
  end
`endif

`ifdef GDC_FORMAL_SCRIPT
  // RUN pause of the register script
  logic paused;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      paused    <= 1'b0;
      run_pause <= 1'b0;
    end else begin
      run_pause <= moved_paid && !paused;
      if (moved_paid) begin
        paused <= 1'b1;
      end
    end
  end
`endif

`ifdef GDC_FORMAL_REACH
  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      a_reach_covers : assert ((covered | hits) != '1);
    end
  end
`endif

endmodule
