// =============================================================================
// gdc_formal_issue.sv : job issue proof harness with solver-chosen plans
// =============================================================================

module gdc_formal_issue
  import gdc_pkg::*;
#(
  parameter int CREDIT_LIMIT = 40,
  parameter int OWED_LIMIT   = 120,
  parameter int BUSY_LIMIT   = 160
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic                 run_free,
  input logic                 switch_free,
  input logic                 load_free,
  input logic [CHANNELS-1:0]  load_enable_free,
  input logic [SUBBAND_W-1:0] load_subband_free   [CHANNELS],
  input logic [1:0]           load_signature_free [CHANNELS],
  input logic                 ready_free,
  input logic                 credit_valid_free,
  input logic [CHANNEL_W-1:0] credit_channel_free
);

  localparam int SEQ_W  = 4;
  localparam int AGE_W  = 8;
  localparam int SIDE_W = $clog2(FWD_QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [FRAME_NUMBER_W-1:0] frame;
    logic [SPEC_BUF_W-1:0]     spectrum;
    logic [SEQ_W-1:0]          seq;
    logic                      plan;
    logic                      blocked;
  } owed_t;

  // ===========================================================================
  // Environment choices, free or scripted
  // ===========================================================================

  logic                 run;
  logic                 switch_plan;
  logic                 load;
  logic [CHANNELS-1:0]  load_enable;
  logic [SUBBAND_W-1:0] load_subband   [CHANNELS];
  logic [1:0]           load_signature [CHANNELS];
  logic                 job_ready_free;
  logic                 credit_valid;
  logic [CHANNEL_W-1:0] credit_channel;

  // ===========================================================================
  // Slot timeline and forward jobs
  // ===========================================================================

  gdc_slot_if     slot (.clk(clk));
  gdc_spectrum_if spectrum (.clk(clk));
  gdc_job_if      job (.clk(clk));
  gdc_credit_if   credit (.clk(clk));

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

  logic [CHANNELS-1:0]       plan_enable    [2];
  logic [SUBBAND_W-1:0]      plan_subband   [2][CHANNELS];
  logic [1:0]                plan_signature [2][CHANNELS];
  logic                      current_plan;
  logic                      start_seen;
  logic [SUBBAND_W-1:0]      start_subband;
  logic [FRAME_NUMBER_W-1:0] start_frame;
  logic                      forward_push;
  logic [1:0]                plan_busy;
  logic                      started;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // The plan switches at a frame boundary to a buffer that holds no work
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_plan  <= 1'b0;
      start_seen    <= 1'b0;
      start_subband <= '0;
      start_frame   <= '0;
    end else begin
      start_seen    <= slot.start;
      start_subband <= slot.subband;
      start_frame   <= slot.frame;
      if (slot.start && (slot.slot == '0) && switch_plan && !plan_busy[!current_plan]) begin
        current_plan <= !current_plan;
      end
    end
  end

  always_comb begin
    forward_push = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (start_seen && plan_enable[current_plan][channel]
          && (plan_subband[current_plan][channel] == start_subband)) begin
        forward_push = 1'b1;
      end
    end
  end

  assign slot.issue = forward_push;
  assign slot.done  = 1'b0;

  // ===========================================================================
  // Units
  // ===========================================================================

  logic                      index_read;
  logic                      index_buffer;
  logic [SUBBAND_W-1:0]      index_subband;
  logic [CHANNEL_W-1:0]      range_start;
  logic [JOB_LIST_W-1:0]     range_count;
  logic                      list_read;
  logic                      list_buffer;
  logic [CHANNEL_W-1:0]      list_position;
  logic [CHANNEL_W-1:0]      list_channel;
  logic                      entry_read;
  logic                      entry_buffer;
  logic [CHANNEL_W-1:0]      entry_channel;
  chan_entry_t               entry;
  logic                      overrun_valid;
  logic [SUBBAND_W-1:0]      overrun_subband;
  logic [FRAME_NUMBER_W-1:0] overrun_frame;
  logic                      issue_load;
  logic [CHANNEL_W-1:0]      issue_channel;
  logic                      issue_plan;
  logic                      issue_idle;
  logic                      forward_busy;
  logic                      claim;
  logic                      claim_full;

  gdc_formal_plans u_plans (
    .clk            (clk),
    .rst_n          (rst_n),
    .load           (load && !plan_busy[!current_plan]),
    .load_buffer    (!current_plan),
    .load_enable    (load_enable),
    .load_subband   (load_subband),
    .load_signature (load_signature),
    .enable         (plan_enable),
    .subband        (plan_subband),
    .signature      (plan_signature),
    .index_read     (index_read),
    .index_buffer   (index_buffer),
    .index_subband  (index_subband),
    .range_start    (range_start),
    .range_count    (range_count),
    .list_read      (list_read),
    .list_buffer    (list_buffer),
    .list_position  (list_position),
    .list_channel   (list_channel),
    .entry_read     (entry_read),
    .entry_buffer   (entry_buffer),
    .entry_channel  (entry_channel),
    .entry          (entry)
  );

  gdc_formal_pool u_pool (
    .clk             (clk),
    .rst_n           (rst_n),
    .forward_issue   (forward_push),
    .forward_subband (start_subband),
    .forward_frame   (start_frame),
    .pool            (spectrum),
    .job_valid       (job.valid),
    .job_ready_free  (job_ready_free),
    .job_ready       (job.ready),
    .job_desc        (job.desc),
    .forward_busy    (forward_busy),
    .claim           (claim),
    .claim_full      (claim_full)
  );

  gdc_scheduler_issue u_issue (
    .clk             (clk),
    .rst_n           (rst_n),
    .forward_push    (forward_push),
    .forward_plan    (current_plan),
    .forward_subband (start_subband),
    .forward_frame   (start_frame),
    .spectrum        (spectrum),
    .overrun_valid   (overrun_valid),
    .overrun_subband (overrun_subband),
    .overrun_frame   (overrun_frame),
    .index_read      (index_read),
    .index_buffer    (index_buffer),
    .index_subband   (index_subband),
    .range_start     (range_start),
    .range_count     (range_count),
    .list_read       (list_read),
    .list_buffer     (list_buffer),
    .list_position   (list_position),
    .list_channel    (list_channel),
    .entry_read      (entry_read),
    .entry_buffer    (entry_buffer),
    .entry_channel   (entry_channel),
    .entry           (entry),
    .credit          (credit),
    .job             (job),
    .issue_load      (issue_load),
    .issue_channel   (issue_channel),
    .issue_plan      (issue_plan),
    .issue_restart   (1'b0),
    .plan_busy       (plan_busy),
    .idle            (issue_idle)
  );

  assign credit.valid   = credit_valid;
  assign credit.channel = credit_channel;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end


  // ===========================================================================
  // Plans of the forward jobs still waiting for their spectrum
  // ===========================================================================

  logic [FWD_QUEUE_DEPTH-1:0] side_plan;
  logic [SIDE_W-1:0]          side_count;
  logic                       spectrum_plan;
  logic                       side_pop;

  assign side_pop      = spectrum.complete || spectrum.overrun;
  assign spectrum_plan = side_plan[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_plan  <= '0;
      side_count <= '0;
    end else begin
      logic [FWD_QUEUE_DEPTH-1:0] plans;
      logic [SIDE_W-1:0]          count;
      plans = side_plan;
      count = side_count;
      if (side_pop && (count != '0)) begin
        plans = plans >> 1;
        count = count - 1'b1;
      end
      if (forward_push) begin
        plans[count] = current_plan;
        count        = count + 1'b1;
      end
      side_plan  <= plans;
      side_count <= count;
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
  logic                 retried;
  logic [1:0]           boundaries;

  assign handshake   = job.valid && job.ready;
  assign job_channel = job.desc.channel;
  assign job_owed    = owed[job_channel][0];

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
      boundaries   <= '0;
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
      if (slot.start && (slot.slot == '0) && (boundaries != '1)) begin
        boundaries <= boundaries + 1'b1;
      end

      if (handshake) begin
        walk_seq  <= job_owed.seq;
        walk_paid <= ((walk_seq == job_owed.seq) ? walk_paid : '0)
                   | (CHANNELS'(1) << job_channel);
      end

      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic       paid;
        logic       owes;
        logic [1:0] count;
        owed_t      head;
        owed_t      tail;

        paid  = handshake && (job_channel == CHANNEL_W'(channel));
        owes  = spectrum.complete && plan_enable[spectrum_plan][channel]
             && (plan_subband[spectrum_plan][channel] == spectrum.subband);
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
                     plan: spectrum_plan, blocked: flight[channel] && !paid};
          end else begin
            tail = '{frame: spectrum.frame, spectrum: spectrum.buffer, seq: spectrum_seq,
                     plan: spectrum_plan, blocked: 1'b1};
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

`ifdef GDC_FORMAL_SCENARIO
  // In the cover run channel 1 moves from the last slot's sub-band to that of slot 0,
  // where channel 5 already is. The script drives the unit directly, since
  // assumptions on free inputs slow the engine down at this depth.
  localparam int SCRIPT_CREDIT = 24;

  logic [AGE_W-1:0] clock_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clock_count <= '0;
    end else if (clock_count != '1) begin
      clock_count <= clock_count + 1'b1;
    end
  end

  assign run            = 1'b1;
  assign switch_plan    = (clock_count > AGE_W'(60));
  assign load           = (clock_count == AGE_W'(40));
  assign load_enable    = CHANNELS'(8'b0010_0010);
  assign job_ready_free = 1'b1;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      load_subband[channel]   = '0;
      load_signature[channel] = '0;
    end
    load_subband[1] = rst_n ? '0 : SUBBAND_W'(SLOTS - 1);
  end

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
`else
  assign run            = run_free;
  assign switch_plan    = switch_free;
  assign load           = load_free;
  assign load_enable    = load_enable_free;
  assign load_subband   = load_subband_free;
  assign load_signature = load_signature_free;
  assign job_ready_free = ready_free;
  assign credit_valid   = credit_valid_free;
  assign credit_channel = credit_channel_free;
`endif


  // ===========================================================================
  // Symbol-engine credits
  // ===========================================================================

  always_comb begin
    if (credit_valid) begin
      assume (flight[credit_channel]);
      assume (flight_age[credit_channel] >= AGE_W'(SYMBOL_JOB_CLOCKS - 1));
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      assume (!(flight[channel] && (flight_age[channel] >= AGE_W'(CREDIT_LIMIT))));
    end
  end

  // ===========================================================================
  // Plan buffer use
  // ===========================================================================

  logic [1:0]       plan_used;
  logic [AGE_W-1:0] busy_age [2];

  always_comb begin
    plan_used = '0;
    for (int index = 0; index < FWD_QUEUE_DEPTH; index++) begin
      if (SIDE_W'(index) < side_count) begin
        plan_used[side_plan[index]] = 1'b1;
      end
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (owed_count[channel] != '0) begin
        plan_used[owed[channel][0].plan] = 1'b1;
      end
      if (owed_count[channel] == 2'd2) begin
        plan_used[owed[channel][1].plan] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_age[0] <= '0;
      busy_age[1] <= '0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        busy_age[buffer] <= (plan_busy[buffer] && (current_plan != 1'(buffer)))
                          ? busy_age[buffer] + 1'b1 : '0;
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
    pipeline = HELD_W'(u_issue.decided) + HELD_W'(u_issue.issue_count);
    for (int stage = 0; stage < READ_LATENCY; stage++) begin
      pipeline = pipeline + HELD_W'(u_issue.list_valid[stage])
               + HELD_W'(u_issue.entry_valid[stage]);
    end

    engaged = CREDIT_W'(job.valid);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      engaged = engaged + CREDIT_W'(flight[channel]);
    end

    for (int channel = 0; channel < CHANNELS; channel++) begin
      held[channel] = HELD_W'(flight[channel])
                    + HELD_W'(job.valid && (job_channel == CHANNEL_W'(channel)))
                    + HELD_W'(u_issue.decided
                              && (u_issue.decided_tag.channel == CHANNEL_W'(channel)));
      for (int stage = 0; stage < READ_LATENCY; stage++) begin
        held[channel] = held[channel]
                      + HELD_W'(u_issue.entry_valid[stage]
                                && (u_issue.entry_tag[stage].channel == CHANNEL_W'(channel)));
      end
      for (int index = 0; index < ISSUE_QUEUE_DEPTH; index++) begin
        queue_slot    = ISSUE_PTR_W'(u_issue.issue_head + index);
        held[channel] = held[channel]
                      + HELD_W'(((ISSUE_PTR_W + 1)'(index) < u_issue.issue_count)
                                && (u_issue.issue_queue[queue_slot].channel
                                    == CHANNEL_W'(channel)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      a_inv_queue_count : assert (u_issue.issue_count <= (ISSUE_PTR_W + 1)'(ISSUE_QUEUE_DEPTH));
      a_inv_queue_tail : assert (u_issue.issue_tail
                                 == ISSUE_PTR_W'(u_issue.issue_head + u_issue.issue_count));
      a_inv_occupancy : assert ((HELD_W + 1)'(u_issue.occupancy) == (HELD_W + 1)'(pipeline));
      a_inv_occupancy_bound : assert (u_issue.occupancy <= (ISSUE_PTR_W + 2)'(ISSUE_QUEUE_DEPTH));
      a_inv_credits : assert (u_issue.credits + engaged == CREDIT_W'(ENGINE_SLOTS));
    end
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_held
    always_ff @(posedge clk) begin
      if (rst_n && started) begin
        a_inv_held : assert (held[channel] == HELD_W'(u_issue.in_flight[channel]));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      if (handshake) begin
        a_job_owed : assert (owed_count[job_channel] != '0);
        a_job_frame : assert (job.desc.frame == job_owed.frame);
        a_job_spectrum : assert (job.desc.spectrum == job_owed.spectrum);
        a_job_entry : assert (job.desc.fine_freq[1:0] == plan_signature[job_owed.plan][job_channel]);
        a_one_in_flight : assert (!flight[job_channel]);
        a_list_order_retry : assert (!retried || job_owed.blocked);
      end
      a_no_overrun : assert (!spectrum.overrun);
      a_plan_held_0 : assert (!plan_used[0] || plan_busy[0]);
      a_plan_held_1 : assert (!plan_used[1] || plan_busy[1]);
      a_plan_released_0 : assert (busy_age[0] < AGE_W'(BUSY_LIMIT));
      a_plan_released_1 : assert (busy_age[1] < AGE_W'(BUSY_LIMIT));
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  // The timeline numbers its first frame 0, so frame 1 is the second
  logic [CHANNELS-1:0] second_paid;
  logic                second_plan;
  logic                second_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_paid <= '0;
      second_plan <= 1'b0;
      second_seen <= 1'b0;
    end else begin
      if (handshake && (job.desc.frame == FRAME_NUMBER_W'(1))) begin
        second_paid[job_channel] <= 1'b1;
      end
      if ((boundaries == 2'd2) && !second_seen) begin
        second_plan <= current_plan;
        second_seen <= 1'b1;
      end
    end
  end

  logic second_frame_paid;
  logic retry_in_flight;
  logic switch_owed;
  logic job_paid;

  assign second_frame_paid = second_seen && (plan_enable[second_plan] != '0)
                          && ((second_paid | ~plan_enable[second_plan]) == '1);
  assign retry_in_flight   = handshake && retried;
  assign switch_owed       = slot.start && (slot.slot == '0) && switch_plan
                          && !plan_busy[!current_plan] && (plan_used != '0);
  assign job_paid          = handshake && (owed_count[job_channel] != '0);

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      c_second_frame : cover (second_frame_paid);
      c_retry_in_flight : cover (retry_in_flight);
      c_switch_owed : cover (switch_owed);
      c_job_paid : cover (job_paid);
    end
  end

  // A reach run passes when every cover of its set has been met on one trace
  logic [3:0] hits;
  logic [3:0] covered;
  logic [3:0] reach_set;

  assign hits = {job_paid, switch_owed, retry_in_flight, second_frame_paid};

`ifdef GDC_FORMAL_SCENARIO_REACH
  assign reach_set = 4'b0111;
`else
  assign reach_set = 4'b1000;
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
