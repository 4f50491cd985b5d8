// =============================================================================
// gdc_formal_tx_input.sv : symbol input proof harness, queued blocks and a mark
// =============================================================================

module gdc_formal_tx_input
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  parameter int GHOSTS = 2
) (
  input logic                       clk,
  input logic                       record_valid_free,
  input logic [CHANNEL_FIELD_W-1:0] record_channel_free,
  input logic [TX_GENERATION_W-1:0] record_generation_free,
  input logic [TX_SEQUENCE_W-1:0]   record_sequence_free,
  input logic [2:0]                 record_symbols_free,
  input logic                       record_end_free,
  input logic                       mark_free,
  input logic                       job_valid_free,
  input logic [CHANNEL_W-1:0]       job_channel_free,
  input logic                       job_restart_free,
  input logic                       fetch_ready_free,
  input logic                       request_ready_free,
  input logic                       retire_valid_free,
  input logic [CHANNEL_W-1:0]       retire_channel_free,
  input logic [TX_QUEUE_BLOCK_W:0]  retire_advance_free,
  input logic [CHANNELS-1:0]        enabled_free
);

  localparam int MARK_STAGE = RAM_READ_LATENCY;
  localparam int SLOT_W     = TX_QUEUE_BLOCK_W;
  localparam int GHOST_W    = (GHOSTS > 1) ? $clog2(GHOSTS) : 1;
  localparam int LATE_SLOTS = 4;
  localparam int COUNT_W    = TX_QUEUE_BLOCK_W + 1;

  localparam logic [TX_COUNT_W-1:0] COUNT_MAX = '1;

  // Operation kinds of the state pipeline
  localparam logic [1:0] OP_RECORD = 2'd1;
  localparam logic [1:0] OP_JOB    = 2'd2;
  localparam logic [1:0] OP_RETIRE = 2'd3;

  // Job of a channel, from its offer to its done report
  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_OFFERED,
    PHASE_HELD,
    PHASE_UPDATED,
    PHASE_FETCHED,
    PHASE_ENDING,
    PHASE_ENDED
  } phase_e;

  function automatic logic [TX_COUNT_W-1:0] saturate(input logic [TX_COUNT_W-1:0] count,
                                                     input logic [COUNT_W-1:0]    added);
    logic [TX_COUNT_W:0] total;
    total = {1'b0, count} + (TX_COUNT_W + 1)'(added);
    return total[TX_COUNT_W] ? COUNT_MAX : total[TX_COUNT_W-1:0];
  endfunction

  // Slots base to base + 3, which a job fetches
  function automatic logic [TX_QUEUE_BLOCKS-1:0] fetch_slots(input logic [SLOT_W-1:0] base);
    logic [TX_QUEUE_BLOCKS-1:0] slots;
    for (int s = 0; s < TX_QUEUE_BLOCKS; s++) begin
      slots[s] = 32'(SLOT_W'(SLOT_W'(s) - base)) < TX_FETCH_BLOCKS;
    end
    return slots;
  endfunction

  // Present flags that a job fetches from its window base
  function automatic logic [TX_FETCH_BLOCKS-1:0] fetch_seen(input logic [TX_QUEUE_BLOCKS-1:0] seen,
                                                            input logic [SLOT_W-1:0]          base);
    logic [TX_FETCH_BLOCKS-1:0] flags;
    for (int i = 0; i < TX_FETCH_BLOCKS; i++) begin
      flags[i] = seen[SLOT_W'(base + SLOT_W'(i))];
    end
    return flags;
  endfunction

  // ===========================================================================
  // Environment choices, free or scripted
  // ===========================================================================

  logic                           record_valid_choice;
  logic [CHANNEL_FIELD_W-1:0]     record_channel_choice;
  logic [TX_GENERATION_W-1:0]     record_generation_choice;
  logic [TX_SEQUENCE_W-1:0]       record_sequence_choice;
  logic [2:0]                     record_symbols_choice;
  logic                           record_end_choice;
  logic                           mark_choice;
  logic                           job_valid_choice;
  logic [CHANNEL_W-1:0]           job_channel_choice;
  logic                           job_restart_choice;
  logic                           fetch_ready_choice;
  logic                           request_ready_choice;
  logic                           retire_valid_choice;
  logic [CHANNEL_W-1:0]           retire_channel_choice;
  logic [TX_QUEUE_BLOCK_W:0]      retire_advance_choice;
  logic [CHANNELS-1:0]            enabled_choice;

  // ===========================================================================
  // Interfaces and unit
  // ===========================================================================

  gdc_tx_job_if    job (.clk(clk));
  gdc_tx_fetch_if  fetch (.clk(clk));
  gdc_tx_retire_if retire (.clk(clk));
  gdc_tx_done_if   done (.clk(clk));
  gdc_event_if     events (.clk(clk));

  logic                    s_axis_tvalid;
  logic                    s_axis_tready;
  tx_record_t              record;
  logic                    m_req_tvalid;
  logic [TX_REQUEST_W-1:0] m_req_tdata;
  logic                    drop_pulse;
  logic [CHANNELS-1:0]     enabled;
  logic                    reset_n;

  gdc_tx_input u_input (
    .clk             (clk),
    .rst_n           (reset_n),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tdata    (record),
    .m_req_tvalid    (m_req_tvalid),
    .m_req_tready    (request_ready_choice),
    .m_req_tdata     (m_req_tdata),
    .job             (job),
    .fetch           (fetch),
    .retire          (retire),
    .done            (done),
    .channel_enabled (enabled),
    .drop_pulse      (drop_pulse),
    .events          (events)
  );

  // ===========================================================================
  // Reset and enables
  // ===========================================================================

  // Reset is asserted in the first clock alone. It is made here rather than
  // assumed on an input, so that the engine folds it into constants.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign reset_n = started;

  // The enabled channels may change in any clock, which takes in every plan
  // boundary
  assign enabled = enabled_choice;

  // ===========================================================================
  // Records
  // ===========================================================================

  // The payload is cut down to its tag, symbol bit 0, which the marked record
  // alone carries. A fetched block with the tag can only be the marked one.
  logic record_fire;
  logic mark_now;
  logic marked;

  assign s_axis_tvalid = record_valid_choice;
  assign record_fire   = s_axis_tvalid && s_axis_tready;
  assign mark_now      = record_fire && mark_choice && !marked;

  always_comb begin
    record                 = '0;
    record.channel         = record_channel_choice;
    record.generation      = record_generation_choice;
    record.sequence_number = record_sequence_choice;
    record.end_of_burst    = record_end_choice;
    record.symbols         = TX_BLOCK_BITS'(record_symbols_choice);
  end

  always_comb begin
    if (record_valid_choice) begin
      assume (record_symbols_choice[0] == (mark_choice && !marked));
    end
  end

  // ===========================================================================
  // Job phases of channels 0 to GHOSTS - 1
  // ===========================================================================

  // Jobs go to these channels alone. The unit keeps channels apart by their
  // address only, so they stand for any channels with jobs, and records
  // still go to every channel number.
  phase_e               phase [GHOSTS];
  logic                 job_valid;
  tx_job_desc_t         job_desc;
  logic                 job_fire;
  logic                 fetch_fire;
  logic                 update_job;
  logic                 update_restart;
  logic                 update_retire;
  logic                 update_record;
  logic [CHANNEL_W-1:0] update_channel;
  logic                 update_ghost;
  logic [GHOST_W-1:0]   update_index;

  assign job.valid      = job_valid;
  assign job.desc       = job_desc;
  assign job_fire       = job.valid && job.ready;
  assign fetch.ready    = fetch_ready_choice;
  assign fetch_fire     = fetch.valid && fetch.ready;

  assign update_record  = (2'(u_input.update_kind) == OP_RECORD);
  assign update_job     = (2'(u_input.update_kind) == OP_JOB);
  assign update_retire  = (2'(u_input.update_kind) == OP_RETIRE);
  assign update_restart = update_job && u_input.job_desc.restart;
  assign update_channel = CHANNEL_W'(u_input.update.channel);
  assign update_ghost   = u_input.update.in_range && (32'(update_channel) < GHOSTS);
  assign update_index   = GHOST_W'(update_channel);

  // One job per channel from its offer until its done report (Transmitter
  // Design, section 3.1). The offer is held until the unit takes it.
  logic job_load;

  assign job_load = (!job_valid || job_fire) && job_valid_choice
                 && (32'(job_channel_choice) < GHOSTS)
                 && (phase[GHOST_W'(job_channel_choice)] == PHASE_IDLE);

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      job_valid <= 1'b0;
      job_desc  <= '0;
    end else begin
      if (job_fire) begin
        job_valid <= 1'b0;
      end
      if (job_load) begin
        job_valid        <= 1'b1;
        job_desc         <= '0;
        job_desc.channel <= job_channel_choice;
        job_desc.restart <= job_restart_choice;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < GHOSTS; c++) begin
      if (!reset_n) begin
        phase[c] <= PHASE_IDLE;
      end else begin
        if (job_load && (job_channel_choice == CHANNEL_W'(c))) begin
          phase[c] <= PHASE_OFFERED;
        end
        if (job_fire && (job_desc.channel == CHANNEL_W'(c))) begin
          phase[c] <= PHASE_HELD;
        end
        if (update_job && (update_channel == CHANNEL_W'(c))) begin
          phase[c] <= PHASE_UPDATED;
        end
        if (fetch_fire && (fetch.desc.channel == CHANNEL_W'(c))) begin
          phase[c] <= PHASE_FETCHED;
        end
        if (retire.valid && (retire.channel == CHANNEL_W'(c))) begin
          phase[c] <= PHASE_ENDING;
        end
        if (update_retire && (update_channel == CHANNEL_W'(c))) begin
          phase[c] <= PHASE_ENDED;
        end
        if (done.valid && (done.channel == CHANNEL_W'(c))) begin
          phase[c] <= PHASE_IDLE;
        end
      end
    end
  end

  // ===========================================================================
  // Modulator
  // ===========================================================================

  // Each fetched job ends once, after its fetch (Transmitter Design, section
  // 3.1), and moves the window by at most 4 blocks (Transmitter Datapath
  // Arithmetic, section 2.6)
  logic [TX_SEQUENCE_W-1:0] fetch_base [GHOSTS];

  assign retire.valid          = retire_valid_choice;
  assign retire.channel        = retire_channel_choice;
  assign retire.advance        = retire_advance_choice;
  assign retire.running        = 1'b1;
  assign retire.underrun_count = '0;
  assign retire.start_frame    = '0;

  always_comb begin
    if (retire.valid) begin
      assume (32'(retire.channel) < GHOSTS);
      assume (phase[GHOST_W'(retire.channel)] == PHASE_FETCHED);
      assume (32'(retire.advance) <= TX_FETCH_BLOCKS);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < GHOSTS; c++) begin
      if (!reset_n) begin
        fetch_base[c] <= '0;
      end else if (fetch_fire && (fetch.desc.channel == CHANNEL_W'(c))) begin
        fetch_base[c] <= fetch.base_sequence;
      end
    end
  end

  // ===========================================================================
  // Reference generations
  // ===========================================================================

  // The generation moves at the state update of a restarting job, the point
  // that orders a channel's records against its jobs
  logic [TX_GENERATION_W-1:0] generation [GHOSTS];

  always_ff @(posedge clk) begin
    for (int c = 0; c < GHOSTS; c++) begin
      if (!reset_n) begin
        generation[c] <= '0;
      end else if (update_restart && (update_channel == CHANNEL_W'(c))) begin
        generation[c] <= generation[c] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Queued blocks of the job channels
  // ===========================================================================

  // Each written block is held until a job end passes it or a restart
  // empties the queue. A job sees the blocks held at its update. A passed
  // block that its job did not see is owed one late drop, which the drop
  // event pays. The drop counts follow every record drop and late block.
  logic [TX_QUEUE_BLOCKS-1:0] ghost_held  [GHOSTS];
  logic [TX_QUEUE_BLOCKS-1:0] ghost_seen  [GHOSTS];
  logic [TX_COUNT_W-1:0]      ghost_drops [GHOSTS];
  logic [4:0]                 ghost_owed  [GHOSTS];
  logic [TX_QUEUE_BLOCKS-1:0] ghost_passed;
  logic [TX_QUEUE_BLOCKS-1:0] ghost_unseen;
  logic [COUNT_W-1:0]         unseen_count;
  logic [SLOT_W-1:0]          update_slot;
  logic                       record_dropped_last;
  logic                       late_drop;
  logic [CHANNEL_W-1:0]       drop_channel;
  logic                       late_ghost;

  assign update_slot  = SLOT_W'(u_input.update.sequence_number);
  assign drop_channel = CHANNEL_W'(events.entry.info[10:0]);
  assign late_drop    = drop_pulse && !record_dropped_last;
  assign late_ghost   = late_drop && (32'(drop_channel) < GHOSTS);

  always_comb begin
    for (int s = 0; s < TX_QUEUE_BLOCKS; s++) begin
      ghost_passed[s] = 32'(SLOT_W'(SLOT_W'(s) - SLOT_W'(fetch_base[update_index])))
                      < 32'(u_input.update.advance);
    end
    ghost_unseen = ghost_held[update_index] & ghost_passed & ~ghost_seen[update_index];
    unseen_count = COUNT_W'($countones(ghost_unseen));
  end

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      record_dropped_last <= 1'b0;
    end else begin
      record_dropped_last <= update_record && !u_input.record_accept;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < GHOSTS; c++) begin
      if (!reset_n) begin
        ghost_held[c]  <= '0;
        ghost_seen[c]  <= '0;
        ghost_drops[c] <= '0;
        ghost_owed[c]  <= '0;
      end else begin
        if (late_ghost && (drop_channel == CHANNEL_W'(c))) begin
          ghost_owed[c] <= ghost_owed[c] - 1'b1;
        end
        if (update_ghost && (update_channel == CHANNEL_W'(c))) begin
          case (2'(u_input.update_kind))
            OP_RECORD: begin
              if (u_input.record_accept) begin
                ghost_held[c][update_slot] <= 1'b1;
              end else begin
                ghost_drops[c] <= saturate(ghost_drops[c], COUNT_W'(1));
              end
            end
            OP_JOB: begin
              if (update_restart) begin
                ghost_held[c]  <= '0;
                ghost_seen[c]  <= '0;
                ghost_drops[c] <= '0;
              end else begin
                ghost_seen[c] <= ghost_held[c];
              end
            end
            OP_RETIRE: begin
              ghost_held[c]  <= ghost_held[c] & ~ghost_passed;
              ghost_drops[c] <= saturate(ghost_drops[c], unseen_count);
              ghost_owed[c]  <= ghost_owed[c] + 5'(unseen_count)
                              - 5'(late_ghost && (drop_channel == CHANNEL_W'(c)));
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  // ===========================================================================
  // Marked record
  // ===========================================================================

  tx_record_t                 mark;
  logic [MARK_STAGE:0]        mark_pipe;
  logic                       mark_enabled;
  logic                       mark_update;
  logic                       mark_held;
  logic                       mark_seen_by_job;
  logic                       mark_passed;
  logic                       mark_fetched;
  logic                       drop_due;
  logic [1:0]                 drop_reason;
  logic                       drop_floor;
  logic                       mark_in_range;
  logic                       mark_ghost;
  logic [CHANNEL_W-1:0]       mark_channel;
  logic [GHOST_W-1:0]         mark_index;
  logic [SLOT_W-1:0]          mark_slot;
  logic [TX_SEQUENCE_W-1:0]   mark_offset;
  logic                       passes;

  assign mark_in_range = (32'(mark.channel) < CHANNELS);
  assign mark_channel  = mark_in_range ? CHANNEL_W'(mark.channel) : '1;
  assign mark_ghost    = (32'(mark.channel) < GHOSTS);
  assign mark_index    = GHOST_W'(mark.channel);
  assign mark_slot     = SLOT_W'(mark.sequence_number);
  assign mark_update   = mark_pipe[MARK_STAGE];
  assign mark_offset   = mark.sequence_number - fetch.base_sequence;
  assign passes        = update_retire && (update_channel == mark_channel) && mark_ghost
                      && ghost_passed[mark_slot];

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      marked           <= 1'b0;
      mark             <= '0;
      mark_pipe        <= '0;
      mark_enabled     <= 1'b0;
      mark_held        <= 1'b0;
      mark_seen_by_job <= 1'b0;
      mark_passed      <= 1'b0;
      mark_fetched     <= 1'b0;
      drop_due         <= 1'b0;
      drop_reason      <= '0;
      drop_floor       <= 1'b0;
    end else begin
      mark_pipe <= {mark_pipe[MARK_STAGE-1:0], mark_now};
      drop_due  <= 1'b0;
      if (mark_now) begin
        marked <= 1'b1;
        mark   <= record;
      end
      if (mark_pipe[0]) begin
        mark_enabled <= mark_in_range && enabled[mark_channel];
      end

      // The update stage decides between the queue and a drop
      if (mark_update) begin
        if (u_input.record_accept) begin
          mark_held <= 1'b1;
        end else begin
          drop_due     <= 1'b1;
          drop_reason  <= 2'(!mark_enabled ? TX_DROP_DISABLED
                           : (!mark_ghost || (mark.generation != generation[mark_index]))
                             ? TX_DROP_GENERATION
                           : TX_DROP_WINDOW);
          drop_floor   <= mark_enabled
                       && (!mark_ghost || (mark.generation == generation[mark_index]));
        end
      end

      // A job sees the mark when the mark is held at the job's own update,
      // and the mark leaves the queue at the update of a restart or of the
      // job end that passes it
      if (update_job && (update_channel == mark_channel)) begin
        mark_seen_by_job <= mark_held && !update_restart;
      end
      if (update_restart && (update_channel == mark_channel) && mark_held) begin
        mark_held <= 1'b0;
      end
      if (passes && mark_held) begin
        mark_held   <= 1'b0;
        mark_passed <= 1'b1;
      end
      if (fetch_fire && mark_seen_by_job && (fetch.desc.channel == mark_channel)
          && (32'(mark_offset) < TX_FETCH_BLOCKS)) begin
        mark_fetched <= 1'b1;
      end
    end
  end

  logic seen_restart;

`ifdef GDC_FORMAL_SCENARIO
  // ===========================================================================
  // Scenario script
  // ===========================================================================

  // Channels 0 and 1 are enabled. A job of channel 0 is offered at clock 12
  // and one of channel 1 right after it, which waits for the first fetch.
  // Channel 0 gets blocks 0 and 1, the marked one, and records that are
  // dropped for each reason. Blocks 2 and 3 of channel 0 and block 0 of
  // channel 1 come after their jobs' fetches. The two job ends come on
  // consecutive clocks, so the late queue holds both channels' drops. Block 4
  // of channel 0 is then flushed by a restarting job, and a record of the old
  // generation follows that job's fetch.
  localparam int SCRIPT_JOB  = 12;
  localparam int SCRIPT_WAIT = 8;

  logic [6:0] clock_count;
  logic [3:0] record_index;
  logic [3:0] fetched_age;
  logic       first_done;
  logic       restart_sent;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      clock_count  <= '0;
      record_index <= '0;
      fetched_age  <= '0;
      first_done   <= 1'b0;
      restart_sent <= 1'b0;
    end else begin
      if (clock_count != '1) begin
        clock_count <= clock_count + 1'b1;
      end
      if (record_fire) begin
        record_index <= record_index + 1'b1;
      end
      if ((phase[1] == PHASE_FETCHED) && (fetched_age != '1)) begin
        fetched_age <= fetched_age + 1'b1;
      end
      if (done.valid && (done.channel == '0)) begin
        first_done <= 1'b1;
      end
      if (job_fire && job.desc.restart) begin
        restart_sent <= 1'b1;
      end
    end
  end

  assign job_valid_choice      = (clock_count == 7'(SCRIPT_JOB))
                              || (clock_count == 7'(SCRIPT_JOB + 1))
                              || (first_done && !restart_sent);
  assign job_channel_choice    = (clock_count == 7'(SCRIPT_JOB + 1)) ? CHANNEL_W'(1) : '0;
  assign job_restart_choice    = first_done;
  assign fetch_ready_choice    = 1'b1;
  assign request_ready_choice  = 1'b1;
  assign retire_valid_choice   = ((phase[0] == PHASE_FETCHED)
                                  && (fetched_age == 4'(SCRIPT_WAIT)))
                              || ((phase[0] == PHASE_ENDING) && (phase[1] == PHASE_FETCHED));
  assign retire_channel_choice = (phase[0] == PHASE_FETCHED) ? '0 : CHANNEL_W'(1);
  assign retire_advance_choice = (phase[0] == PHASE_FETCHED) ? 3'd4 : 3'd1;
  assign enabled_choice        = CHANNELS'(2'b11);

  always_comb begin
    record_channel_choice    = '0;
    record_generation_choice = '0;
    record_sequence_choice   = '0;
    record_symbols_choice    = 3'b010;
    record_valid_choice      = 1'b1;
    case (record_index)
      4'd0:    record_sequence_choice = 16'd0;
      4'd1:    begin record_sequence_choice = 16'd1; record_symbols_choice = 3'b011; end
      4'd2:    begin record_sequence_choice = 16'd1; record_symbols_choice = 3'b100; end
      4'd3:    record_channel_choice = 11'd8;
      4'd4:    record_sequence_choice = 16'd12;
      4'd5:    begin record_channel_choice = 11'd1; record_generation_choice = 4'd1; end
      4'd6:    begin
        record_sequence_choice = 16'd2;
        record_valid_choice    = (phase[0] == PHASE_FETCHED);
      end
      4'd7:    record_sequence_choice = 16'd3;
      4'd8:    begin
        record_channel_choice = 11'd1;
        record_valid_choice   = (phase[1] == PHASE_FETCHED);
      end
      4'd9:    begin
        record_sequence_choice = 16'd4;
        record_valid_choice    = first_done;
      end
      4'd10:   begin
        record_sequence_choice = 16'd5;
        record_valid_choice    = seen_restart;
      end
      default: record_valid_choice = 1'b0;
    endcase
  end

  assign record_end_choice = 1'b0;
  assign mark_choice       = (record_index == 4'd1);
`else
  assign job_valid_choice         = job_valid_free;
  assign job_channel_choice       = job_channel_free;
  assign job_restart_choice       = job_restart_free;
  assign fetch_ready_choice       = fetch_ready_free;
  assign request_ready_choice     = request_ready_free;
  assign retire_valid_choice      = retire_valid_free;
  assign retire_channel_choice    = retire_channel_free;
  assign retire_advance_choice    = retire_advance_free;
  assign enabled_choice           = enabled_free;
  assign record_valid_choice      = record_valid_free;
  assign record_channel_choice    = record_channel_free;
  assign record_generation_choice = record_generation_free;
  assign record_sequence_choice   = record_sequence_free;
  assign record_symbols_choice    = record_symbols_free;
  assign record_end_choice        = record_end_free;
  assign mark_choice              = mark_free;
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      // Every marked record is queued or dropped, and a drop is counted with
      // its reason one clock after the update
      if (mark_update) begin
        a_mark_decided : assert (update_record);
      end
      if (drop_due) begin
        a_mark_drop_counted : assert (drop_pulse && events.valid
                                      && (events.entry.info[10:0] == mark.channel));
        a_mark_drop_reason : assert (drop_floor ? (events.entry.info[13:12] >= drop_reason)
                                                : (events.entry.info[13:12] == drop_reason));
      end
      if (mark_update && u_input.record_accept) begin
        a_mark_in_range : assert (mark_in_range && mark_enabled
                                  && (!mark_ghost || (mark.generation == generation[mark_index])));
      end

      // A queued mark leaves once, by a job end that its job fetched, by a
      // restart or as a late drop
      if (passes && mark_held && mark_seen_by_job) begin
        a_mark_consumed : assert (mark_fetched);
      end
    end
  end

  // Every drop without a record behind it pays a late block, and each job
  // end reports the drops counted since the restart
  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      if (late_drop) begin
        a_late_owed : assert (late_ghost && (ghost_owed[GHOST_W'(drop_channel)] != '0)
                              && (events.entry.info[13:12] == 2'(TX_DROP_WINDOW)));
      end
      if (done.valid) begin
        a_drops_reported : assert ((32'(done.channel) < GHOSTS)
                                   && (done.status.drop_count
                                       == ghost_drops[GHOST_W'(done.channel)]));
      end
    end
  end

  // Every fetch presents exactly the blocks held at its job's update. A held
  // mark is in every fetch of its channel that covers it, and the tag leaves
  // in no other block.
  for (genvar index = 0; index < TX_FETCH_BLOCKS; index++) begin : g_fetch
    logic covers_mark;

    assign covers_mark = mark_seen_by_job && (fetch.desc.channel == mark_channel)
                      && (mark_offset == TX_SEQUENCE_W'(index));

    always_ff @(posedge clk) begin
      if (reset_n && started && fetch.valid) begin
        if (covers_mark) begin
          a_mark_fetched : assert (fetch.present[index] && fetch.blocks[index].symbols[0]);
        end
        if (fetch.present[index] && fetch.blocks[index].symbols[0]) begin
          a_tag_held : assert (covers_mark);
        end
        if (!fetch.present[index]) begin
          a_absent_zero : assert (!fetch.blocks[index].symbols[0]);
        end
        a_fetch_held : assert ((32'(fetch.desc.channel) < GHOSTS)
            && (fetch.present[index]
                == ghost_seen[GHOST_W'(fetch.desc.channel)][SLOT_W'(fetch.base_sequence
                                                                  + TX_SEQUENCE_W'(index))]));
      end
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // Window word of each job channel as the next update would find it: the
  // word being written, else the RAM word, else the reset state
  logic [56:0]                window            [GHOSTS];
  logic [TX_SEQUENCE_W-1:0]   window_base       [GHOSTS];
  logic [TX_GENERATION_W-1:0] window_generation [GHOSTS];
  logic [TX_QUEUE_BLOCKS-1:0] window_present    [GHOSTS];
  logic [TX_COUNT_W-1:0]      window_drops      [GHOSTS];
  logic [TX_QUEUE_BLOCKS-1:0] window_late       [GHOSTS];
  logic                       window_busy       [GHOSTS];
  logic [56:0]                recent_word;

  assign recent_word = u_input.recent_state[0];

  always_comb begin
    for (int c = 0; c < GHOSTS; c++) begin
      if (u_input.recent_valid[0] && (u_input.recent_channel[0] == CHANNEL_W'(c))) begin
        window[c] = recent_word;
      end else if (u_input.known[c]) begin
        window[c] = u_input.u_state_ram.g_array.memory[c];
      end else begin
        window[c] = '0;
      end
      window_base[c]       = window[c][15:0];
      window_generation[c] = window[c][23:20];
      window_present[c]    = window[c][31:24];
      window_drops[c]      = window[c][47:32];
      window_late[c]       = window[c][55:48];
      window_busy[c]       = window[c][56];
    end
  end

  // Tag of each queue slot of the job channels, with a write on its way
  logic [TX_QUEUE_BLOCKS-1:0] queue_tag [GHOSTS];

  always_comb begin
    for (int c = 0; c < GHOSTS; c++) begin
      for (int s = 0; s < TX_QUEUE_BLOCKS; s++) begin
        if (u_input.queue_enable && u_input.queue_write
            && (u_input.queue_address == (CHANNEL_W + SLOT_W)'(c * TX_QUEUE_BLOCKS + s))) begin
          queue_tag[c][s] = u_input.queue_data.symbols[0];
        end else begin
          queue_tag[c][s] = u_input.u_queue_ram.g_array.memory[c * TX_QUEUE_BLOCKS + s][0];
        end
      end
    end
  end

  // Job ends of each channel in the retire buffer and in the state pipeline,
  // and late drops of each channel still to be posted
  logic [2:0]  ends_waiting [GHOSTS];
  logic [2:0]  ends_other;
  logic [5:0]  late_waiting [GHOSTS];
  logic        late_other;
  logic [2:0]  retires_staged;
  logic [1:0]  oldest;
  logic        late_counts_valid;
  logic        retire_advances_valid;

  always_comb begin
    ends_other            = '0;
    retires_staged        = '0;
    late_other            = 1'b0;
    late_counts_valid     = 1'b1;
    retire_advances_valid = 1'b1;
    for (int c = 0; c < GHOSTS; c++) begin
      ends_waiting[c] = '0;
      late_waiting[c] = '0;
    end
    for (int i = 0; i < 4; i++) begin
      oldest = u_input.u_retire_buffer.read_index + 2'(i);
      if (3'(i) < 3'(u_input.u_retire_buffer.count)) begin
        if (32'(u_input.u_retire_buffer.buffer[oldest].advance) > TX_FETCH_BLOCKS) begin
          retire_advances_valid = 1'b0;
        end
        if (32'(u_input.u_retire_buffer.buffer[oldest].channel) < GHOSTS) begin
          ends_waiting[GHOST_W'(u_input.u_retire_buffer.buffer[oldest].channel)] += 3'd1;
        end else begin
          ends_other += 3'd1;
        end
      end
    end
    for (int s = 0; s <= RAM_READ_LATENCY; s++) begin
      if (2'(u_input.stage_kind[s]) == OP_RETIRE) begin
        retires_staged += 3'd1;
        if (32'(u_input.stage[s].channel) < GHOSTS) begin
          ends_waiting[GHOST_W'(u_input.stage[s].channel)] += 3'd1;
        end else begin
          ends_other += 3'd1;
        end
      end
    end
    for (int i = 0; i < LATE_SLOTS; i++) begin
      oldest = u_input.u_late_queue.read_index + 2'(i);
      if (3'(i) < 3'(u_input.u_late_queue.held)) begin
        if ((u_input.u_late_queue.remaining[oldest] == '0)
            || (32'(u_input.u_late_queue.remaining[oldest]) > TX_FETCH_BLOCKS)) begin
          late_counts_valid = 1'b0;
        end
        if (32'(u_input.u_late_queue.channel[oldest]) < GHOSTS) begin
          late_waiting[GHOST_W'(u_input.u_late_queue.channel[oldest])]
            += 6'(u_input.u_late_queue.remaining[oldest]);
        end else begin
          late_other = 1'b1;
        end
      end
    end
    for (int c = 0; c < GHOSTS; c++) begin
      if (u_input.late_push && (u_input.done_channel == CHANNEL_W'(c))) begin
        late_waiting[c] += 6'(u_input.late_push_count);
      end
      if (late_drop && (drop_channel == CHANNEL_W'(c))) begin
        late_waiting[c] += 6'd1;
      end
    end
  end

  // Window words, queue tags and the mark
  for (genvar c = 0; c < GHOSTS; c++) begin : g_ghost
    logic                       busy;
    logic                       fetched;
    logic [TX_QUEUE_BLOCKS-1:0] mark_tag;

    assign mark_tag = (mark_held && mark_ghost && (mark_index == GHOST_W'(c)))
                    ? TX_QUEUE_BLOCKS'(1) << mark_slot : '0;

    assign busy    = (phase[c] == PHASE_UPDATED) || (phase[c] == PHASE_FETCHED)
                  || (phase[c] == PHASE_ENDING);
    assign fetched = (phase[c] == PHASE_FETCHED) || (phase[c] == PHASE_ENDING);

    always_ff @(posedge clk) begin
      if (reset_n && started) begin
        a_inv_present : assert (window_present[c] == ghost_held[c]);
        a_inv_drops : assert (window_drops[c] == ghost_drops[c]);
        a_inv_generation : assert (window_generation[c] == generation[c]);
        a_inv_busy : assert (window_busy[c] == busy);
        a_inv_late : assert (window_late[c] == (busy ? (ghost_held[c] & ~ghost_seen[c]
                                                        & fetch_slots(SLOT_W'(window_base[c])))
                                                     : '0));
        if (busy) begin
          a_inv_seen_held : assert ((ghost_seen[c] & ~ghost_held[c]) == '0);
        end
        if (fetched) begin
          a_inv_fetch_base : assert (fetch_base[c] == window_base[c]);
        end
        a_inv_owed : assert (32'(ghost_owed[c]) == 32'(late_waiting[c]));
        a_inv_ends : assert (ends_waiting[c] == 3'(phase[c] == PHASE_ENDING));
        a_inv_done : assert ((done.valid && (done.channel == CHANNEL_W'(c)))
                             == (phase[c] == PHASE_ENDED));
        a_inv_offered : assert ((job_valid && (job_desc.channel == CHANNEL_W'(c)))
                                == (phase[c] == PHASE_OFFERED));
        a_inv_held : assert ((u_input.job_held && (u_input.job_desc.channel == CHANNEL_W'(c)))
                             == (phase[c] == PHASE_HELD));
        a_inv_updated : assert ((((u_input.job_active && !u_input.job_started)
                                  || u_input.fetch_valid)
                                 && (u_input.fetch_desc.channel == CHANNEL_W'(c)))
                                == (phase[c] == PHASE_UPDATED));
        if (phase[c] == PHASE_UPDATED) begin
          a_inv_fetch_window : assert ((u_input.fetch_base == window_base[c])
                                       && (u_input.fetch_base_slot == SLOT_W'(window_base[c])));
          a_inv_fetch_present : assert (u_input.fetch_present
                                        == fetch_seen(ghost_seen[c], SLOT_W'(window_base[c])));
        end
        if (fetched && mark_seen_by_job && (mark_index == GHOST_W'(c))
            && (32'(TX_SEQUENCE_W'(mark.sequence_number - fetch_base[c])) < TX_FETCH_BLOCKS)) begin
          a_inv_mark_fetched : assert (mark_fetched);
        end
        if (busy) begin
          a_inv_mark_seen : assert (!mark_ghost || (mark_index != GHOST_W'(c))
                                    || (mark_seen_by_job == (mark_held && ghost_seen[c][mark_slot])));
        end
        a_inv_tag : assert ((queue_tag[c] & ghost_held[c]) == mark_tag);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      a_inv_job_started : assert (!u_input.job_started
                                  || (u_input.job_held && u_input.job_active));
      a_inv_fetch_once : assert (!(u_input.job_active && u_input.fetch_valid));
      a_inv_job_desc : assert (!u_input.job_held || (32'(u_input.job_desc.channel) < GHOSTS));
      a_inv_offer_desc : assert (!job_valid || (32'(job_desc.channel) < GHOSTS));
      a_inv_fetch_desc : assert (!(u_input.fetch_valid || (u_input.job_active && !u_input.job_started))
                                 || (32'(u_input.fetch_desc.channel) < GHOSTS));
      a_inv_ends_other : assert (ends_other == '0);
      a_inv_late_other : assert (!late_other);
      a_inv_retire_count : assert (32'(u_input.u_retire_buffer.count) <= GHOSTS);
      a_inv_retire_index : assert (u_input.u_retire_buffer.write_index
                                   == u_input.u_retire_buffer.read_index
                                      + 2'(u_input.u_retire_buffer.count));
      a_inv_late_held : assert (32'(u_input.u_late_queue.held) + 32'(u_input.retires_in_flight)
                                <= LATE_SLOTS);
      a_inv_late_index : assert (u_input.u_late_queue.write_index
                                 == u_input.u_late_queue.read_index
                                    + 2'(u_input.u_late_queue.held));
      a_inv_retires_in_flight : assert (u_input.retires_in_flight
                                        == 3'(retires_staged) + 3'(u_input.task_valid));
      a_inv_late_remaining : assert (late_counts_valid);
      a_inv_retire_advance : assert (retire_advances_valid);
      if (mark_held) begin
        a_inv_mark_held : assert (marked && mark_in_range && (!mark_ghost
            || (ghost_held[mark_index][mark_slot]
                && (mark.generation == generation[mark_index])
                && (32'(TX_SEQUENCE_W'(mark.sequence_number - window_base[mark_index]))
                    < TX_QUEUE_BLOCKS))));
      end
      if (mark_seen_by_job) begin
        a_inv_mark_seen_marked : assert (marked && mark_ghost);
      end
    end
  end

  // ===========================================================================
  // Job timeline
  // ===========================================================================

  // A job runs a fixed schedule from the clock the arbiter starts it: four
  // queue reads from its update and the last block back 14 clocks after the
  // start. The age ties every stage of the schedule to the job, and each
  // block read or fetched so far to its queue tag.
  localparam int AGE_UPDATE = 2 + RAM_READ_LATENCY;
  localparam int AGE_READ   = AGE_UPDATE + 2;
  localparam int AGE_RETURN = AGE_UPDATE + 1;
  localparam int AGE_LAST   = AGE_RETURN + ram_read_latency(1'b1) + TX_FETCH_BLOCKS - 1;

  logic [3:0]                 job_age;
  logic [GHOST_W-1:0]         fetch_ghost;
  logic [TX_QUEUE_BLOCKS-1:0] fetch_mark;
  logic [TX_FETCH_BLOCKS-1:0] fetch_tags;

  assign fetch_ghost = GHOST_W'(u_input.fetch_desc.channel);
  assign fetch_mark  = (mark_held && mark_ghost && (mark_index == fetch_ghost))
                     ? TX_QUEUE_BLOCKS'(1) << mark_slot : '0;

  always_comb begin
    for (int i = 0; i < TX_FETCH_BLOCKS; i++) begin
      fetch_tags[i] = u_input.fetch_present[i]
                   && fetch_mark[SLOT_W'(u_input.fetch_base_slot + SLOT_W'(i))];
    end
  end

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      job_age <= '0;
    end else if (u_input.job_start) begin
      job_age <= 4'd1;
    end else if ((job_age != '0) && (job_age != 4'(AGE_LAST))) begin
      job_age <= job_age + 1'b1;
    end else begin
      job_age <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      a_inv_age_active : assert (u_input.job_active == (job_age != '0));
      a_inv_age_started : assert (u_input.job_started
                                  == ((job_age != '0) && (32'(job_age) <= AGE_UPDATE)));
      a_inv_age_slot : assert ((u_input.job_slot
                                == ((job_age != '0) && (32'(job_age) <= TX_FETCH_BLOCKS)))
                               && (!u_input.job_slot
                                   || (32'(u_input.job_index) == 32'(job_age) - 1)));
    end
  end

  for (genvar s = 0; s <= RAM_READ_LATENCY; s++) begin : g_job_stage
    always_ff @(posedge clk) begin
      if (reset_n && started) begin
        a_inv_age_stage : assert (((2'(u_input.stage_kind[s]) == OP_JOB) == (32'(job_age) == 2 + s))
            && (u_input.stage_job_read[s]
                == ((32'(job_age) >= 2 + s) && (32'(job_age) < 2 + s + TX_FETCH_BLOCKS)))
            && (!u_input.stage_job_read[s]
                || (32'(u_input.stage_job_index[s]) == 32'(job_age) - 2 - s)));
      end
    end
  end

  for (genvar s = 0; s <= ram_read_latency(1'b1); s++) begin : g_job_return
    always_ff @(posedge clk) begin
      if (reset_n && started) begin
        a_inv_age_return : assert ((u_input.return_valid[s]
                == ((32'(job_age) >= AGE_RETURN + s) && (32'(job_age) < AGE_RETURN + s + TX_FETCH_BLOCKS)))
            && (!u_input.return_valid[s]
                || (32'(u_input.return_index[s]) == 32'(job_age) - AGE_RETURN - s)));
      end
    end
  end

  for (genvar k = 0; k < ram_read_latency(1'b1); k++) begin : g_job_read
    logic [31:0] index;

    assign index = 32'(job_age) - AGE_READ - k;

    always_ff @(posedge clk) begin
      if (reset_n && started && (32'(job_age) >= AGE_READ + k)
          && (32'(job_age) < AGE_READ + k + TX_FETCH_BLOCKS)
          && u_input.fetch_present[2'(index)]) begin
        a_inv_age_read : assert (u_input.u_queue_ram.g_array.read_stage[k][0]
                                 == fetch_tags[2'(index)]);
      end
    end
  end

  for (genvar i = 0; i < TX_FETCH_BLOCKS; i++) begin : g_job_block
    always_ff @(posedge clk) begin
      if (reset_n && started && (32'(job_age) > AGE_LAST - TX_FETCH_BLOCKS + 1 + i)) begin
        a_inv_age_block : assert (u_input.fetch_blocks[i].symbols[0] == fetch_tags[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset_n && started && (32'(job_age) >= AGE_RETURN) && (32'(job_age) < AGE_RETURN + TX_FETCH_BLOCKS)) begin
      a_inv_age_queue : assert (u_input.queue_enable && !u_input.queue_write
          && (u_input.queue_address
              == {CHANNEL_W'(u_input.fetch_desc.channel),
                  SLOT_W'(u_input.fetch_base_slot + SLOT_W'(32'(job_age) - AGE_RETURN))}));
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic               restart_fetch;
  logic               generation_drop;
  logic               restart_flush;
  logic               late_posted;
  logic               late_queue_two;
  logic               second_job;
  logic [GHOSTS-1:0]  fetched_once;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      seen_restart <= 1'b0;
      fetched_once <= '0;
    end else if (fetch_fire) begin
      if (fetch.desc.restart) begin
        seen_restart <= 1'b1;
      end
      if (32'(fetch.desc.channel) < GHOSTS) begin
        fetched_once[GHOST_W'(fetch.desc.channel)] <= 1'b1;
      end
    end
  end

  assign restart_fetch   = fetch_fire && fetch.desc.restart && mark_passed;
  assign restart_flush   = update_restart && (update_channel == '0) && (ghost_held[0] != '0);
  assign generation_drop = drop_pulse && (events.entry.info[13:12] == 2'(TX_DROP_GENERATION))
                        && seen_restart;
  assign late_posted     = late_drop;
  assign late_queue_two  = (32'(u_input.u_late_queue.held) >= 2);
  assign second_job      = fetch_fire && (32'(fetch.desc.channel) < GHOSTS)
                        && fetched_once[GHOST_W'(fetch.desc.channel)];

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      c_mark_fetched : cover (mark_fetched);
      c_mark_passed : cover (mark_passed);
      c_restart_fetch : cover (restart_fetch);
      c_generation_drop : cover (generation_drop);
      c_late_posted : cover (late_posted);
      c_restart_flush : cover (restart_flush);
      c_late_queue_two : cover (late_queue_two);
      c_second_job : cover (second_job);
    end
  end

  logic [7:0] hits;
  logic [7:0] covered;

  assign hits = {mark_fetched, mark_passed, restart_fetch, generation_drop, late_posted,
                 restart_flush, late_queue_two, second_job};

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      covered <= '0;
    end else begin
      covered <= covered | hits;
    end
  end

`ifdef GDC_FORMAL_REACH
  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      a_reach_covers : assert ((covered | hits) != '1);
    end
  end
`endif

endmodule
