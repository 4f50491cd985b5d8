// =============================================================================
// gdc_formal_scheduler.sv : scheduler proof harness, abstract environment
// =============================================================================

module gdc_formal_scheduler
  import gdc_pkg::*;
#(
  parameter int CREDIT_LIMIT = 40,
  parameter int RUN_SETTLE   = 120,
  parameter int OWED_LIMIT   = 160,
  parameter int COMMIT_LIMIT = 3 * SLOTS * SLOT_CLOCKS
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      run_free,
  input logic                      commit_free,
  input logic                      chan_start_free,
  input logic [CHANNEL_W-1:0]      chan_channel_free,
  input logic                      chan_word_free,
  input logic                      chan_enable_free,
  input logic [2:0]                chan_subband_free,
  input logic [1:0]                chan_signature_free,
  input logic                      ready_free,
  input logic                      credit_valid_free,
  input logic [CHANNEL_W-1:0]      credit_channel_free
);

  localparam int FRAME_CLOCKS = SLOTS * SLOT_CLOCKS;
  localparam int SEQ_W        = 4;
  localparam int AGE_W        = 9;
  localparam int WORD_W       = $clog2(CHAN_WORD_STRIDE);

`ifdef GDC_FORMAL_ADMITTED
  // The load check assumes descriptor ready held high and credits returned
  // within SYMBOL_JOB_CLOCKS, and only two buffers make it reject for load
  localparam int CREDIT_WINDOW = SYMBOL_JOB_CLOCKS;
  localparam int POOL          = 2;
`else
  localparam int CREDIT_WINDOW = CREDIT_LIMIT;
  localparam int POOL          = SPEC_POOL;
`endif

  // Entry fields travel on one path, so two bits of FINE_FREQ stand for all
  localparam int SIGNATURE_W  = 2;

  // Control fields and a signature of the data fields
  typedef struct packed {
    logic                       enable;
    logic [SUBBAND_FIELD_W-1:0] subband;
    logic [SIGNATURE_W-1:0]     signature;
  } plan_entry_t;

  typedef struct packed {
    logic [FRAME_NUMBER_W-1:0] frame;
    logic [SPEC_BUF_W-1:0]     spectrum;
    logic [SEQ_W-1:0]          seq;
    logic                      blocked;
  } owed_t;

  // ===========================================================================
  // Environment choices, free or scripted
  // ===========================================================================

  logic                 run;
  logic                 commit_request;
  logic                 chan_start;
  logic [CHANNEL_W-1:0] chan_channel;
  logic                 chan_word;
  logic                 chan_enable;
  logic [2:0]           chan_subband;
  logic [1:0]           chan_signature;
  logic                 job_ready_free;
  logic                 credit_valid;
  logic [CHANNEL_W-1:0] credit_channel;

  // ===========================================================================
  // Interfaces and units
  // ===========================================================================

  gdc_slot_if                               slot (.clk(clk));
  gdc_spectrum_if                           spectrum (.clk(clk));
  gdc_job_if                                job (.clk(clk));
  gdc_credit_if                             credit (.clk(clk));
  gdc_ctx_if                                cond_ctx (.clk(clk));
  gdc_ctx_if                                sym_ctx (.clk(clk));
  gdc_ctx_if                                status_ctx (.clk(clk));
  gdc_access_if #(.INDEX_W(CHAN_INDEX_W))   chan_access (.clk(clk));
  gdc_access_if #(.INDEX_W(STATUS_INDEX_W)) status_access (.clk(clk));
  gdc_event_if                              events (.clk(clk));

  logic                       commit_pending;
  logic                       commit_applied;
  logic                       commit_rejected;
  reject_reason_e             reject_reason;
  logic [CHANNEL_FIELD_W-1:0] reject_index;
  logic                       forward_busy;
  logic [SUBBAND_W-1:0]       issue_subband;
  logic [FRAME_NUMBER_W-1:0]  issue_frame;
  logic                       claim;
  logic                       claim_full;

  gdc_subband_timer u_timer (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (run),
    .frame_end       (1'b0),
    .frame_tag       ('0),
    .frame_run_start (1'b0),
    .start           (slot.start),
    .slot            (slot.slot),
    .subband         (slot.subband),
    .frame           (slot.frame),
    .primed          (slot.primed)
  );

  assign slot.done = 1'b0;

  gdc_formal_pool #(
    .POOL (POOL)
  ) u_pool (
    .clk             (clk),
    .rst_n           (rst_n),
    .forward_issue   (slot.issue),
    .forward_subband (issue_subband),
    .forward_frame   (issue_frame),
    .pool            (spectrum),
    .job_valid       (job.valid),
    .job_ready_free  (job_ready_free),
    .job_ready       (job.ready),
    .job_desc        (job.desc),
    .forward_busy    (forward_busy),
    .claim           (claim),
    .claim_full      (claim_full)
  );

  gdc_scheduler #(
    .ADMIT_POOL (POOL)
  ) u_scheduler (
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

  // Context traffic belongs to the datapath and is left out
  assign cond_ctx.load_req       = 1'b0;
  assign cond_ctx.load_channel   = '0;
  assign cond_ctx.store_valid    = 1'b0;
  assign cond_ctx.store_channel  = '0;
  assign cond_ctx.store_index    = '0;
  assign cond_ctx.store_data     = '0;
  assign sym_ctx.load_req        = 1'b0;
  assign sym_ctx.load_channel    = '0;
  assign sym_ctx.store_valid     = 1'b0;
  assign sym_ctx.store_channel   = '0;
  assign sym_ctx.store_index     = '0;
  assign sym_ctx.store_data      = '0;
  assign status_ctx.load_req     = 1'b0;
  assign status_ctx.load_channel = '0;
  assign status_ctx.store_valid  = 1'b0;
  assign status_ctx.store_channel = '0;
  assign status_ctx.store_index  = '0;
  assign status_ctx.store_data   = '0;
  assign status_access.req       = 1'b0;
  assign status_access.write     = 1'b0;
  assign status_access.index     = '0;
  assign status_access.wdata     = '0;

  assign credit.valid   = credit_valid;
  assign credit.channel = credit_channel;

  // ===========================================================================
  // Slot history
  // ===========================================================================

  logic                      started;
  logic                      start_seen;
  logic [SUBBAND_W-1:0]      slot_seen;
  logic                      run_seen;
  logic [AGE_W-1:0]          run_age;
  logic [AGE_W-1:0]          run_age_seen;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_seen    <= 1'b0;
      slot_seen     <= '0;
      issue_subband <= '0;
      issue_frame   <= '0;
      run_seen      <= 1'b0;
      run_age       <= '0;
      run_age_seen  <= '0;
    end else begin
      start_seen    <= slot.start;
      slot_seen     <= slot.slot;
      issue_subband <= slot.subband;
      issue_frame   <= slot.frame;
      run_seen      <= run;
      run_age       <= !run ? '0 : (run_age == AGE_W'(RUN_SETTLE)) ? run_age : run_age + 1'b1;
      run_age_seen  <= run_age;
    end
  end

  // ===========================================================================
  // Register accesses
  // ===========================================================================

  // One APB access at a time, so COMMIT never overlaps a CHAN write. Only
  // ENABLE, SUBBAND and the low bits of FINE_FREQ are written, with sub-bands
  // up to 7 so that a commit can fail its range check.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_access.req   <= 1'b0;
      chan_access.write <= 1'b0;
      chan_access.index <= '0;
      chan_access.wdata <= '0;
    end else if (!chan_access.req) begin
      if (chan_start) begin
        chan_access.req   <= 1'b1;
        chan_access.write <= 1'b1;
        chan_access.index <= {chan_channel, 1'b0, chan_word};
        chan_access.wdata <= chan_word ? 32'(chan_signature)
                                       : {16'h0000, 5'b00000, chan_subband, 7'b0000000, chan_enable};
      end
    end else if (chan_access.done) begin
      chan_access.req <= 1'b0;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    if (chan_access.req || chan_start) begin
      assume (!commit_request);
    end
  end


  // ===========================================================================
  // Reference shadow table and plans
  // ===========================================================================

  function automatic plan_entry_t write_word(plan_entry_t entry, logic [WORD_W-1:0] word,
                                             logic [31:0] data);
    plan_entry_t result;
    result = entry;
    if (word == 2'd0) begin
      result.enable  = data[0];
      result.subband = data[15:8];
    end else if (word == 2'd1) begin
      result.signature = data[SIGNATURE_W-1:0];
    end
    return result;
  endfunction

  plan_entry_t               shadow    [CHANNELS];
  plan_entry_t               committed [CHANNELS];
  plan_entry_t               active    [CHANNELS];
  plan_entry_t               previous  [CHANNELS];
  logic                      active_valid;
  logic                      previous_valid;
  logic [FRAME_NUMBER_W-1:0] active_frame;
  logic                      pending_seen;
  logic                      applied_now;
  logic                      activation_boundary;
  logic [CHANNEL_W-1:0]      access_channel;
  logic [WORD_W-1:0]         access_word;
  logic [1:0]                applied_count;

  assign access_channel      = chan_access.index[WORD_W +: CHANNEL_W];
  assign access_word         = chan_access.index[WORD_W-1:0];
  assign applied_now         = pending_seen && !commit_pending && commit_applied;
  assign activation_boundary = start_seen && (slot_seen == '0);

  function automatic logic from_previous(logic [FRAME_NUMBER_W-1:0] frame);
    return previous_valid && ($signed(frame - active_frame) < 0);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_seen   <= 1'b0;
      active_valid   <= 1'b0;
      previous_valid <= 1'b0;
      active_frame   <= '0;
      applied_count  <= '0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        shadow[channel]    <= '0;
        committed[channel] <= '0;
        active[channel]    <= '0;
        previous[channel]  <= '0;
      end
    end else begin
      pending_seen <= commit_pending;

      if (chan_access.req && chan_access.done && !chan_access.error) begin
        shadow[access_channel] <= write_word(shadow[access_channel], access_word,
                                             chan_access.wdata);
      end

      if (commit_request && !commit_pending) begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          committed[channel] <= shadow[channel];
        end
      end

      if (applied_now) begin
        active_valid   <= 1'b1;
        previous_valid <= active_valid && activation_boundary;
        active_frame   <= issue_frame;
        if (applied_count != '1) begin
          applied_count <= applied_count + 1'b1;
        end
        for (int channel = 0; channel < CHANNELS; channel++) begin
          active[channel]   <= committed[channel];
          previous[channel] <= active[channel];
        end
      end
    end
  end

  // ===========================================================================
  // Jobs owed by complete spectra
  // ===========================================================================

  logic [SEQ_W-1:0]     spectrum_seq;
  logic [1:0]           owed_count [CHANNELS];
  owed_t                owed       [CHANNELS][2];
  logic [AGE_W-1:0]     owed_age   [CHANNELS];
  logic [CHANNELS-1:0]  flight;
  logic [AGE_W-1:0]     flight_age [CHANNELS];
  logic [SEQ_W-1:0]     walk_seq;
  logic [CHANNELS-1:0]  walk_paid;
  logic                 handshake;
  logic [CHANNEL_W-1:0] job_channel;
  owed_t                job_owed;
  plan_entry_t          job_entry;
  logic                 retried;

  assign handshake   = job.valid && job.ready;
  assign job_channel = job.desc.channel;
  assign job_owed    = owed[job_channel][0];
  assign job_entry   = from_previous(job.desc.frame) ? previous[job_channel] : active[job_channel];

  always_comb begin
    retried = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if ((CHANNEL_W'(channel) > job_channel) && walk_paid[channel]
          && (walk_seq == job_owed.seq)) begin
        retried = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spectrum_seq <= '0;
      flight       <= '0;
      walk_seq     <= '0;
      walk_paid    <= '0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        owed_count[channel] <= '0;
        owed[channel][0]    <= '0;
        owed[channel][1]    <= '0;
        owed_age[channel]   <= '0;
        flight_age[channel] <= '0;
      end
    end else begin
      if (spectrum.complete) begin
        spectrum_seq <= spectrum_seq + 1'b1;
      end

      if (handshake) begin
        walk_seq  <= job_owed.seq;
        walk_paid <= ((walk_seq == job_owed.seq) ? walk_paid : '0)
                   | (CHANNELS'(1) << job_channel);
      end

      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic        paid;
        logic        owes;
        plan_entry_t entry;
        logic [1:0]  count;
        owed_t       head;
        owed_t       tail;

        paid  = handshake && (job_channel == CHANNEL_W'(channel));
        entry = from_previous(spectrum.frame) ? previous[channel] : active[channel];
        owes  = spectrum.complete && entry.enable
             && (entry.subband == SUBBAND_FIELD_W'(spectrum.subband));
        count = owed_count[channel];
        head  = owed[channel][0];
        tail  = owed[channel][1];

        // A deferral is allowed once the channel has been busy while owed
        if (count != '0 && flight[channel]) begin
          head.blocked = 1'b1;
        end
        if (count == 2'd2) begin
          tail.blocked = 1'b1;
        end

        if (paid && count != '0) begin
          head  = tail;
          count = count - 1'b1;
        end
        if (owes && count != 2'd2) begin
          if (count == '0) begin
            head = '{frame: spectrum.frame, spectrum: spectrum.buffer, seq: spectrum_seq,
                     blocked: flight[channel] && !paid};
          end else begin
            tail = '{frame: spectrum.frame, spectrum: spectrum.buffer, seq: spectrum_seq,
                     blocked: 1'b1};
          end
          count = count + 1'b1;
        end

        owed_age[channel]   <= (count == '0 || paid) ? '0 : owed_age[channel] + 1'b1;
        owed_count[channel] <= count;
        owed[channel][0]    <= head;
        owed[channel][1]    <= tail;

        if (credit_valid && (credit_channel == CHANNEL_W'(channel))) begin
          flight[channel] <= 1'b0;
        end
        if (paid) begin
          flight[channel] <= 1'b1;
        end
        flight_age[channel] <= flight[channel] ? flight_age[channel] + 1'b1 : '0;
      end
    end
  end

  // ===========================================================================
  // Symbol-engine credits
  // ===========================================================================

  // A credit comes back for a job in flight, after the engine's own time and
  // within CREDIT_LIMIT clocks of issue
  always_comb begin
    if (credit_valid) begin
      assume (flight[credit_channel]);
      assume (flight_age[credit_channel] >= AGE_W'(SYMBOL_JOB_CLOCKS - 1));
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      assume (!(flight[channel] && (flight_age[channel] >= AGE_W'(CREDIT_WINDOW))));
    end
  end

`ifdef GDC_FORMAL_SCENARIO
  // In the cover trace of the free run channel 1 is written and committed with RUN
  // at 0, so the plan is applied as soon as it is built and checked. The
  // write is made while the shadow table is cleared after reset.
  localparam int SCRIPT_CREDIT = 24;

  logic [AGE_W-1:0] clock_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clock_count <= '0;
    end else if (clock_count != '1) begin
      clock_count <= clock_count + 1'b1;
    end
  end

  assign job_ready_free = 1'b1;
  assign run            = 1'b0;
  assign commit_request = (clock_count == AGE_W'(12));
  assign chan_start     = (clock_count == AGE_W'(1));
  assign chan_channel   = CHANNEL_W'(1);
  assign chan_word      = 1'b0;
  assign chan_enable    = 1'b1;
  assign chan_subband   = 3'd0;
  assign chan_signature = 2'd1;

  always_comb begin
    credit_valid   = 1'b0;
    credit_channel = '0;
    for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
      if (flight[channel] && (flight_age[channel] == AGE_W'(SCRIPT_CREDIT))) begin
        credit_valid   = 1'b1;
        credit_channel = CHANNEL_W'(channel);
      end
    end
  end
`elsif GDC_FORMAL_ADMITTED
  // In the admitted run the first half of the channels is written in channel order
  // with a free ENABLE and SUBBAND, and the first commit follows with RUN at 0.
  // RUN is set once that plan is applied and held at 1. Two more CHAN writes
  // of free channels and fields and a second commit follow, after which the
  // register side stays quiet.
  localparam int FIRST_WRITES  = CHANNELS / 2;
  localparam int SECOND_WRITES = 2;
  localparam int FIRST_W       = $clog2(FIRST_WRITES + 1);

  logic [FIRST_W-1:0] first_count;
  logic [1:0]         second_count;
  logic [1:0]         commits_sent;
  logic               first_round;
  logic               first_commit;
  logic               second_commit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_count  <= '0;
      second_count <= '0;
      commits_sent <= '0;
    end else begin
      if (chan_access.req && chan_access.done) begin
        if (first_round) begin
          first_count <= first_count + 1'b1;
        end else begin
          second_count <= second_count + 1'b1;
        end
      end
      if (commit_request) begin
        commits_sent <= commits_sent + 1'b1;
      end
    end
  end

  logic                 enable_choice;
  logic [2:0]           subband_choice;
  logic [1:0]           signature_choice;
  logic [CHANNEL_W-1:0] channel_choice;
  logic                 word_choice;

`ifdef GDC_FORMAL_SCRIPT
  // Cover trace: channel 0 in slot 0, channel 1 in slot 1 and channels 2 and 3
  // in slot 2, so that neighbouring slots hold both buffers. The second commit
  // moves channel 1 from slot 1 to slot 0 and changes the FINE_FREQ bits of
  // channel 0.
  logic [2:0] first_subband;

  always_comb begin
    case (first_count)
      FIRST_W'(1): first_subband = 3'd2;
      FIRST_W'(2): first_subband = 3'd1;
      FIRST_W'(3): first_subband = 3'd1;
      default:     first_subband = 3'd0;
    endcase
  end

  assign enable_choice    = 1'b1;
  assign subband_choice   = first_round ? first_subband : 3'd0;
  assign signature_choice = 2'd1;
  assign channel_choice   = (second_count == '0) ? CHANNEL_W'(1) : CHANNEL_W'(0);
  assign word_choice      = (second_count != '0);
`else
  assign enable_choice    = chan_enable_free;
  assign subband_choice   = chan_subband_free;
  assign signature_choice = chan_signature_free;
  assign channel_choice   = chan_channel_free;
  assign word_choice      = chan_word_free;
`endif

  assign first_round    = (commits_sent == '0);
  assign first_commit   = first_round && !chan_access.req && !commit_pending
                       && (first_count == FIRST_W'(FIRST_WRITES));
  assign second_commit  = (commits_sent == 2'd1) && (second_count == 2'(SECOND_WRITES))
                       && !chan_access.req && !commit_pending;
  assign run            = (applied_count != '0);
  assign commit_request = first_commit || second_commit;
  assign chan_start     = !chan_access.req && !commit_pending
                       && (first_round ? (first_count != FIRST_W'(FIRST_WRITES))
                                       : ((commits_sent == 2'd1) && (applied_count != '0)
                                          && (second_count != 2'(SECOND_WRITES))));
  assign chan_channel   = first_round ? CHANNEL_W'(first_count) : channel_choice;
  assign chan_word      = first_round ? 1'b0 : word_choice;
  assign chan_enable    = enable_choice;
  assign chan_subband   = subband_choice;
  assign chan_signature = signature_choice;
  assign job_ready_free = 1'b1;

  // Every credit comes back SYMBOL_JOB_CLOCKS after its descriptor
  always_comb begin
    credit_valid   = 1'b0;
    credit_channel = '0;
    for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
      if (flight[channel] && (flight_age[channel] == AGE_W'(SYMBOL_JOB_CLOCKS - 1))) begin
        credit_valid   = 1'b1;
        credit_channel = CHANNEL_W'(channel);
      end
    end
  end
`else
  assign run            = run_free;
  assign commit_request = commit_free;
  assign chan_start     = chan_start_free;
  assign chan_channel   = chan_channel_free;
  assign chan_word      = chan_word_free;
  assign chan_enable    = chan_enable_free;
  assign chan_subband   = chan_subband_free;
  assign chan_signature = chan_signature_free;
  assign job_ready_free = ready_free;
  assign credit_valid   = credit_valid_free;
  assign credit_channel = credit_channel_free;
`endif

  // ===========================================================================
  // Commit progress
  // ===========================================================================

  logic [AGE_W:0] commit_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_wait <= '0;
    end else begin
      commit_wait <= (commit_pending && run) ? commit_wait + 1'b1 : '0;
    end
  end

  // ===========================================================================
  // Restart marks
  // ===========================================================================

  // A change owes its channel one restart. The mark of the latest activation
  // is owed to a job of the new plan only, since a late job of the old plan
  // still runs the old entry, and a mark left over from an earlier activation
  // is owed to the next job of any plan. A rise of RUN may restart every
  // enabled channel once more.
  logic [CHANNELS-1:0] restart_old;
  logic [CHANNELS-1:0] restart_new;
  logic [CHANNELS-1:0] restart_run;
  logic                job_new_plan;
  logic                restart_owed;
  logic                restart_allowed;

  assign job_new_plan    = !from_previous(job.desc.frame);
  assign restart_owed    = restart_old[job_channel] || (restart_new[job_channel] && job_new_plan);
  assign restart_allowed = restart_owed || restart_run[job_channel];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_old <= '0;
      restart_new <= '0;
      restart_run <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic paid;
        logic old_next;
        logic new_next;
        logic run_next;
        paid     = handshake && (job_channel == CHANNEL_W'(channel));
        old_next = restart_old[channel] && !paid;
        new_next = restart_new[channel] && !(paid && job_new_plan);
        run_next = restart_run[channel] && !(paid && job.desc.restart);
        if (applied_now) begin
          old_next = old_next || new_next;
          new_next = (committed[channel] != active[channel]);
        end
        if (run && !run_seen && active[channel].enable) begin
          run_next = 1'b1;
        end
        restart_old[channel] <= old_next;
        restart_new[channel] <= new_next;
        restart_run[channel] <= run_next;
      end
    end
  end

  // ===========================================================================
  // In-flight invariants
  // ===========================================================================

  // The unit's in-flight mark of a channel stands for exactly one job between
  // its decision and its credit, which makes a_one_in_flight inductive.
  localparam int READ_LATENCY = RAM_READ_LATENCY + 1;
  localparam int ISSUE_PTR_W  = $clog2(ISSUE_QUEUE_DEPTH);
  localparam int CREDIT_W     = $clog2(ENGINE_SLOTS + 1);
  localparam int HELD_W       = $clog2(ISSUE_QUEUE_DEPTH + 2 * READ_LATENCY + 4);

  logic [HELD_W-1:0]      held      [CHANNELS];
  logic [HELD_W-1:0]      pipeline;
  logic [CREDIT_W-1:0]    engaged;
  logic [ISSUE_PTR_W-1:0] queue_slot;

  always_comb begin
    pipeline = HELD_W'(u_scheduler.u_issue.decided) + HELD_W'(u_scheduler.u_issue.issue_count);
    for (int stage = 0; stage < READ_LATENCY; stage++) begin
      pipeline = pipeline + HELD_W'(u_scheduler.u_issue.list_valid[stage])
               + HELD_W'(u_scheduler.u_issue.entry_valid[stage]);
    end

    engaged = CREDIT_W'(job.valid);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      engaged = engaged + CREDIT_W'(flight[channel]);
    end

    for (int channel = 0; channel < CHANNELS; channel++) begin
      held[channel] = HELD_W'(flight[channel])
                    + HELD_W'(job.valid && (job_channel == CHANNEL_W'(channel)))
                    + HELD_W'(u_scheduler.u_issue.decided
                              && (u_scheduler.u_issue.decided_tag.channel == CHANNEL_W'(channel)));
      for (int stage = 0; stage < READ_LATENCY; stage++) begin
        held[channel] = held[channel]
                      + HELD_W'(u_scheduler.u_issue.entry_valid[stage]
                                && (u_scheduler.u_issue.entry_tag[stage].channel
                                    == CHANNEL_W'(channel)));
      end
      for (int index = 0; index < ISSUE_QUEUE_DEPTH; index++) begin
        queue_slot    = ISSUE_PTR_W'(u_scheduler.u_issue.issue_head + index);
        held[channel] = held[channel]
                      + HELD_W'(((ISSUE_PTR_W + 1)'(index) < u_scheduler.u_issue.issue_count)
                                && (u_scheduler.u_issue.issue_queue[queue_slot].channel
                                    == CHANNEL_W'(channel)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      a_inv_queue_count : assert (u_scheduler.u_issue.issue_count
                                  <= (ISSUE_PTR_W + 1)'(ISSUE_QUEUE_DEPTH));
      a_inv_queue_tail : assert (u_scheduler.u_issue.issue_tail
                                 == ISSUE_PTR_W'(u_scheduler.u_issue.issue_head
                                                 + u_scheduler.u_issue.issue_count));
      a_inv_occupancy : assert ((HELD_W + 1)'(u_scheduler.u_issue.occupancy)
                                == (HELD_W + 1)'(pipeline));
      a_inv_occupancy_bound : assert (u_scheduler.u_issue.occupancy
                                      <= (ISSUE_PTR_W + 2)'(ISSUE_QUEUE_DEPTH));
      a_inv_credits : assert (u_scheduler.u_issue.credits + engaged == CREDIT_W'(ENGINE_SLOTS));
    end
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_held
    always_ff @(posedge clk) begin
      if (rst_n && started) begin
        a_inv_held : assert (held[channel] == HELD_W'(u_scheduler.u_issue.in_flight[channel]));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic issue_expected;
  logic no_work;

  always_comb begin
    plan_entry_t entry;
    issue_expected = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      entry = applied_now ? committed[channel] : active[channel];
      if ((applied_now || active_valid) && entry.enable
          && (entry.subband == SUBBAND_FIELD_W'(issue_subband))) begin
        issue_expected = 1'b1;
      end
    end
  end

  always_comb begin
    no_work = !job.valid && (flight == '0) && !forward_busy;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (owed_count[channel] != '0) begin
        no_work = 1'b0;
      end
    end
  end

  logic no_work_seen;

  always_ff @(posedge clk) begin
    no_work_seen <= no_work;
  end

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      // One job per active channel and spectrum, in slot and list order
      if (handshake) begin
        a_job_owed : assert (owed_count[job_channel] != '0);
        a_job_frame : assert (job.desc.frame == job_owed.frame);
        a_job_spectrum : assert (job.desc.spectrum == job_owed.spectrum);
        a_one_in_flight : assert (!flight[job_channel]);
        a_list_order_retry : assert (!retried || job_owed.blocked);
      end
      // A change restarts its channel exactly once
      if (handshake) begin
        a_restart_taken : assert (!restart_owed || job.desc.restart);
        a_restart_once : assert (!job.desc.restart || restart_allowed);
      end

      // Descriptor from the plan of its own frame, checked on its signature
      if (handshake) begin
        a_job_enabled : assert (job_entry.enable);
        a_job_fields : assert (job.desc.fine_freq[SIGNATURE_W-1:0] == job_entry.signature);
      end

      // Forward jobs follow the plan of their frame
      if (start_seen && (run_age_seen == AGE_W'(RUN_SETTLE))) begin
        a_forward_issue : assert (slot.issue == issue_expected);
      end
      if (slot.issue) begin
        a_forward_needed : assert (issue_expected);
      end

      // Activation at one frame boundary
      if (applied_now) begin
        a_activation_boundary : assert (activation_boundary || (!run_seen && no_work_seen));
      end

      // Pool and progress
      a_no_overrun : assert (!spectrum.overrun);
      a_commit_progress : assert (commit_wait < (AGE_W + 1)'(COMMIT_LIMIT));

    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  // The timeline numbers the first frame of a run 0, so frame 1 is the second
  localparam logic [FRAME_NUMBER_W-1:0] SECOND_FRAME = FRAME_NUMBER_W'(1);

  logic [CHANNELS-1:0] second_enabled;
  logic [CHANNELS-1:0] second_paid;
  logic                switched;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      second_enabled[channel] = from_previous(SECOND_FRAME) ? previous[channel].enable
                                                            : active[channel].enable;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_paid <= '0;
      switched    <= 1'b0;
    end else begin
      if (handshake && (job.desc.frame == SECOND_FRAME)) begin
        second_paid[job_channel] <= 1'b1;
      end
      if (applied_now && activation_boundary && !no_work_seen) begin
        switched <= 1'b1;
      end
    end
  end

  logic commit_applied_now;
  logic second_frame_paid;
  logic commit_in_flight;
  logic restart_taken;
  logic switch_admitted;
  logic claim_after_switch;

  assign commit_applied_now = applied_now;
  assign second_frame_paid  = active_valid && (second_enabled != '0)
                           && ((second_paid | ~second_enabled) == '1);
  assign commit_in_flight   = applied_now && run_seen && (flight != '0);
  assign restart_taken      = handshake && job.desc.restart && restart_owed;
  assign switch_admitted    = applied_now && activation_boundary && !no_work_seen
                           && (applied_count == 2'd1);
  assign claim_after_switch = claim && switched;

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      c_commit_applied : cover (commit_applied_now);
      c_second_frame : cover (second_frame_paid);
      c_commit_in_flight : cover (commit_in_flight);
      c_restart_taken : cover (restart_taken);
      c_switch_admitted : cover (switch_admitted);
      c_claim_full : cover (claim_full && (applied_count != '0));
      c_claim_after_switch : cover (claim_after_switch);
    end
  end

  // A reach run passes when every cover of its set has been met on one trace
  logic [6:0] hits;
  logic [6:0] covered;
  logic [6:0] reach_set;

  assign hits = {commit_applied_now, second_frame_paid, commit_in_flight, restart_taken,
                 switch_admitted, claim_full && (applied_count != '0), claim_after_switch};

`ifdef GDC_FORMAL_SCENARIO_REACH
  assign reach_set = 7'b011_1111;
`elsif GDC_FORMAL_ADMITTED
  assign reach_set = 7'b001_1111;
`else
  assign reach_set = 7'b100_0000;
`endif

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      covered <= '0;
    end else begin
      covered <= covered | hits;
    end
  end

`ifdef GDC_FORMAL_REACH
  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      a_reach_covers : assert (((covered | hits) & reach_set) != reach_set);
    end
  end
`endif

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    always_ff @(posedge clk) begin
      if (rst_n && started) begin
        if (handshake && owed_count[channel] != '0) begin
          a_slot_order : assert ($signed(SEQ_W'(owed[channel][0].seq - job_owed.seq)) >= 0);
          a_list_order : assert (!((CHANNEL_W'(channel) < job_channel)
                                   && (owed[channel][0].seq == job_owed.seq))
                                 || owed[channel][0].blocked);
        end
        a_owed_room : assert (!(spectrum.complete && (owed_count[channel] == 2'd2)));
        a_owed_served : assert (owed_age[channel] < AGE_W'(OWED_LIMIT));
      end
    end
  end

endmodule
