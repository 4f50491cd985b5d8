// =============================================================================
// gdc_formal_tx_input.sv : symbol input proof harness, queued blocks and a mark
// =============================================================================

module gdc_formal_tx_input
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  parameter int RETIRE_LIMIT = 24
) (
  input logic                       clk,
  input logic                       record_valid_free,
  input logic [3:0]                 record_channel_free,
  input logic [TX_GENERATION_W-1:0] record_generation_free,
  input logic [TX_SEQUENCE_W-1:0]   record_sequence_free,
  input logic [2:0]                 record_symbols_free,
  input logic                       record_end_free,
  input logic                       mark_free,
  input logic                       job_valid_free,
  input logic [CHANNEL_W-1:0]       job_channel_free,
  input logic                       job_restart_free,
  input logic                       fetch_ready_free,
  input logic                       retire_valid_free,
  input logic [CHANNEL_W-1:0]       retire_channel_free,
  input logic [TX_QUEUE_BLOCK_W:0]  retire_advance_free,
  input logic [CHANNELS-1:0]        enabled_free
);

  localparam int AGE_W      = 6;
  localparam int MARK_STAGE = RAM_READ_LATENCY;
  localparam int GHOSTS     = 2;
  localparam int SLOT_W     = TX_QUEUE_BLOCK_W;

  // Operation kinds of the state pipeline
  localparam logic [1:0] OP_RECORD = 2'd1;
  localparam logic [1:0] OP_JOB    = 2'd2;
  localparam logic [1:0] OP_RETIRE = 2'd3;

  // ===========================================================================
  // Environment choices, free or scripted
  // ===========================================================================

  logic                           record_valid_choice;
  logic [3:0]                     record_channel_choice;
  logic [TX_GENERATION_W-1:0]     record_generation_choice;
  logic [TX_SEQUENCE_W-1:0]       record_sequence_choice;
  logic [2:0]                     record_symbols_choice;
  logic                           record_end_choice;
  logic                           mark_choice;
  logic                           job_valid_choice;
  logic [CHANNEL_W-1:0]           job_channel_choice;
  logic                           job_restart_choice;
  logic                           fetch_ready_choice;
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
    .m_req_tready    (1'b1),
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
  // Reset and plan
  // ===========================================================================

  // Reset is asserted in the first clock alone. It is made here rather than
  // assumed on an input, so that the engine folds it into constants.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign reset_n = started;

  // The enabled channels are chosen once, as one active plan
  always_ff @(posedge clk) begin
    if (!reset_n) begin
      enabled <= enabled_choice;
    end
  end

  // ===========================================================================
  // Records
  // ===========================================================================

  // Symbol bit 0 tags the marked record alone, so that a fetched block with
  // the tag can only be the marked one
  logic record_fire;
  logic mark_now;
  logic marked;

  assign s_axis_tvalid = record_valid_choice;
  assign record_fire   = s_axis_tvalid && s_axis_tready;
  assign mark_now      = record_fire && mark_choice && !marked;

  always_comb begin
    record                 = '0;
    record.channel         = CHANNEL_FIELD_W'(record_channel_choice);
    record.generation      = record_generation_choice;
    record.sequence_number = record_sequence_choice;
    record.end_of_burst    = record_end_choice;
    record.symbols         = TX_BLOCK_BITS'(record_symbols_choice);
  end

  // Channels 0 and 1 stand for every channel, since the unit keeps them
  // apart by address alone, and channel 8 for one out of range. Sequence
  // numbers stay below 16, which the window cannot leave within a proof
  // depth, so every larger one would only be dropped for the window.
  always_comb begin
    if (record_valid_choice) begin
      assume (record_symbols_choice[0] == (mark_choice && !marked));
      assume ((record_channel_choice == 4'd0) || (record_channel_choice == 4'd1)
              || (record_channel_choice == 4'd8));
      assume (record_sequence_choice < TX_SEQUENCE_W'(16));
    end
    if (job_valid_choice) begin
      assume (job_channel_choice < CHANNEL_W'(2));
    end
  end

  // ===========================================================================
  // Jobs from the scheduler
  // ===========================================================================

  // One job per channel from its load until its done report
  logic [CHANNELS-1:0] channel_busy;
  logic                job_valid;
  tx_job_desc_t        job_desc;
  logic                job_fire;

  assign job.valid = job_valid;
  assign job.desc  = job_desc;
  assign job_fire  = job.valid && job.ready;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      job_valid    <= 1'b0;
      job_desc     <= '0;
      channel_busy <= '0;
    end else begin
      if (done.valid) begin
        channel_busy[done.channel] <= 1'b0;
      end
      if (job_fire) begin
        job_valid <= 1'b0;
      end
      if ((!job_valid || job_fire) && job_valid_choice && !channel_busy[job_channel_choice]
          && !(job_fire && (job_desc.channel == job_channel_choice))) begin
        job_valid        <= 1'b1;
        job_desc         <= '0;
        job_desc.channel <= job_channel_choice;
        job_desc.restart <= job_restart_choice;
        channel_busy[job_channel_choice] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Modulator
  // ===========================================================================

  // A job end follows its fetch within RETIRE_LIMIT clocks and moves the
  // window by at most the four fetched blocks. It is never sent into a full
  // retire buffer, which the job rate of the scheduler keeps from happening.
  logic [CHANNELS-1:0]      retire_owed;
  logic [AGE_W-1:0]         retire_age [CHANNELS];
  logic [TX_SEQUENCE_W-1:0] fetch_base [CHANNELS];
  logic                     fetch_fire;

  assign fetch.ready           = fetch_ready_choice;
  assign fetch_fire            = fetch.valid && fetch.ready;
  assign retire.valid          = retire_valid_choice;
  assign retire.channel        = retire_channel_choice;
  assign retire.advance        = retire_advance_choice;
  assign retire.running        = 1'b1;
  assign retire.underrun_count = '0;
  assign retire.start_frame    = '0;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      retire_owed <= '0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        retire_age[channel] <= '0;
        fetch_base[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (retire.valid && (retire.channel == CHANNEL_W'(channel))) begin
          retire_owed[channel] <= 1'b0;
        end
        if (fetch_fire && (fetch.desc.channel == CHANNEL_W'(channel))) begin
          retire_owed[channel] <= 1'b1;
          fetch_base[channel]  <= fetch.base_sequence;
        end
        retire_age[channel] <= retire_owed[channel] ? retire_age[channel] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    if (retire.valid) begin
      assume (retire_owed[retire.channel]);
      assume (32'(retire.advance) <= TX_FETCH_BLOCKS);
      assume (32'(u_input.retire_count) < 4);
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      assume (!(retire_owed[channel] && (retire_age[channel] >= AGE_W'(RETIRE_LIMIT))));
    end
  end

  // ===========================================================================
  // Reference generations
  // ===========================================================================

  // The generation moves at the state update of a restarting job, the point
  // that orders a channel's records against its jobs
  logic                      update_job;
  logic                      update_restart;
  logic [CHANNEL_W-1:0]      update_channel;
  logic [TX_GENERATION_W-1:0] generation [CHANNELS];

  assign update_job     = (2'(u_input.update_kind) == OP_JOB);
  assign update_restart = update_job && u_input.job_desc.restart;
  assign update_channel = CHANNEL_W'(u_input.update.channel);

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        generation[channel] <= '0;
      end
    end else if (update_restart) begin
      generation[update_channel] <= generation[update_channel] + 1'b1;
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
  logic                       mark_dropped;
  logic                       mark_accepted;
  logic                       mark_passed;
  logic                       mark_flushed;
  logic                       mark_fetched;
  logic                       drop_due;
  logic [1:0]                 drop_reason;
  logic                       mark_in_range;
  logic [CHANNEL_W-1:0]       mark_channel;
  logic [TX_SEQUENCE_W-1:0]   mark_offset;
  logic                       passes;
  logic                       seen_restart;

  assign mark_in_range = (32'(mark.channel) < CHANNELS);
  assign mark_channel  = CHANNEL_W'(mark.channel);
  assign mark_update   = mark_pipe[MARK_STAGE];
  assign mark_offset   = mark.sequence_number - fetch.base_sequence;
  assign passes        = retire.valid && (retire.channel == mark_channel)
                      && (32'(mark.sequence_number - fetch_base[mark_channel]) < 32'(retire.advance));

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      marked           <= 1'b0;
      mark             <= '0;
      mark_pipe        <= '0;
      mark_enabled     <= 1'b0;
      mark_held        <= 1'b0;
      mark_seen_by_job <= 1'b0;
      mark_dropped     <= 1'b0;
      mark_accepted    <= 1'b0;
      mark_passed      <= 1'b0;
      mark_flushed     <= 1'b0;
      mark_fetched     <= 1'b0;
      drop_due         <= 1'b0;
      drop_reason      <= '0;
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
          mark_held     <= 1'b1;
          mark_accepted <= 1'b1;
        end else begin
          mark_dropped <= 1'b1;
          drop_due     <= 1'b1;
          drop_reason  <= 2'(!mark_enabled ? TX_DROP_DISABLED
                           : (mark.generation != generation[mark_channel]) ? TX_DROP_GENERATION
                           : TX_DROP_WINDOW);
        end
      end

      // A job sees the mark when the mark is held at the job's own update
      if (update_job && (update_channel == mark_channel)) begin
        mark_seen_by_job <= mark_held && !update_restart;
      end
      if (update_restart && (update_channel == mark_channel) && mark_held) begin
        mark_held    <= 1'b0;
        mark_flushed <= 1'b1;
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

  // ===========================================================================
  // Queued blocks of channels 0 and 1
  // ===========================================================================

  // Each written block of a channel is held until a job end passes it or a
  // restart empties the queue. A job sees the blocks held at its update. A
  // passed block that its job did not see is owed one drop for the window,
  // and every drop that no record of the update before explains must pay
  // one. The drop counts follow every record drop and late block.
  logic [TX_QUEUE_BLOCKS-1:0] ghost_held  [GHOSTS];
  logic [TX_QUEUE_BLOCKS-1:0] ghost_seen  [GHOSTS];
  logic [TX_COUNT_W-1:0]      ghost_drops [GHOSTS];
  logic [3:0]                 ghost_owed  [GHOSTS];
  logic [TX_QUEUE_BLOCKS-1:0] ghost_passed;
  logic [TX_QUEUE_BLOCKS-1:0] ghost_unseen;
  logic [SLOT_W-1:0]          update_slot;
  logic                       update_retire;
  logic                       update_ghost;
  logic                       record_dropped_last;
  logic                       late_drop;
  logic [CHANNEL_W-1:0]       drop_channel;
  logic                       late_counted;

  assign update_retire = (2'(u_input.update_kind) == OP_RETIRE);
  assign update_ghost  = (32'(update_channel) < GHOSTS) && u_input.update.in_range;
  assign update_slot   = SLOT_W'(u_input.update.sequence_number);
  assign drop_channel  = CHANNEL_W'(events.entry.info[10:0]);
  assign late_drop     = drop_pulse && !record_dropped_last;

  always_comb begin
    for (int s = 0; s < TX_QUEUE_BLOCKS; s++) begin
      ghost_passed[s] = 32'(SLOT_W'(SLOT_W'(s) - SLOT_W'(fetch_base[update_channel])))
                      < 32'(u_input.update.advance);
    end
    ghost_unseen = ghost_held[update_channel[0]] & ghost_passed & ~ghost_seen[update_channel[0]];
  end

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      record_dropped_last <= 1'b0;
      late_counted        <= 1'b0;
      for (int c = 0; c < GHOSTS; c++) begin
        ghost_held[c]  <= '0;
        ghost_seen[c]  <= '0;
        ghost_drops[c] <= '0;
        ghost_owed[c]  <= '0;
      end
    end else begin
      record_dropped_last <= (2'(u_input.update_kind) == OP_RECORD) && !u_input.record_accept;
      if (late_drop && (32'(drop_channel) < GHOSTS)) begin
        ghost_owed[drop_channel[0]] <= ghost_owed[drop_channel[0]] - 1'b1;
        late_counted <= 1'b1;
      end
      if (update_ghost) begin
        case (2'(u_input.update_kind))
          OP_RECORD: begin
            if (u_input.record_accept) begin
              ghost_held[update_channel[0]][update_slot] <= 1'b1;
            end else begin
              ghost_drops[update_channel[0]] <= ghost_drops[update_channel[0]] + 1'b1;
            end
          end
          OP_JOB: begin
            if (update_restart) begin
              ghost_held[update_channel[0]]  <= '0;
              ghost_seen[update_channel[0]]  <= '0;
              ghost_drops[update_channel[0]] <= '0;
            end else begin
              ghost_seen[update_channel[0]] <= ghost_held[update_channel[0]];
            end
          end
          OP_RETIRE: begin
            ghost_held[update_channel[0]]  <= ghost_held[update_channel[0]] & ~ghost_passed;
            ghost_drops[update_channel[0]] <= ghost_drops[update_channel[0]]
                                            + TX_COUNT_W'($countones(ghost_unseen));
            ghost_owed[update_channel[0]]  <= ghost_owed[update_channel[0]]
                                            + 4'($countones(ghost_unseen))
                                            - 4'(late_drop && (drop_channel == update_channel));
          end
          default: begin
          end
        endcase
      end
    end
  end

`ifdef GDC_FORMAL_JOBS
  // ===========================================================================
  // Job script
  // ===========================================================================

  // Channels 0 and 1 are enabled. A job of channel 0 starts at clock 12 and
  // its end moves the window by 3 blocks. In the scenario a restarting job
  // follows its done report. With free records the first job, at clock 6,
  // restarts the channel and is the only one, which brings the restart and
  // a late block within the depth.
  localparam int SCRIPT_RETIRE = 4;
`ifdef GDC_FORMAL_SCENARIO
  localparam int SCRIPT_JOB    = 12;
  localparam bit RESTART_FIRST = 1'b0;
`else
  localparam int SCRIPT_JOB    = 6;
  localparam bit RESTART_FIRST = 1'b1;
`endif

  logic [5:0] clock_count;
  logic       first_done;
  logic       restart_sent;
  logic       first_fetched;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      clock_count   <= '0;
      first_done    <= 1'b0;
      restart_sent  <= 1'b0;
      first_fetched <= 1'b0;
    end else begin
      if (clock_count != '1) begin
        clock_count <= clock_count + 1'b1;
      end
      if (done.valid) begin
        first_done <= 1'b1;
      end
      if (job_fire && job.desc.restart) begin
        restart_sent <= 1'b1;
      end
      if (fetch_fire) begin
        first_fetched <= 1'b1;
      end
    end
  end

  assign job_valid_choice      = (clock_count == 6'(SCRIPT_JOB))
                              || (!RESTART_FIRST && first_done && !restart_sent);
  assign job_channel_choice    = '0;
  assign job_restart_choice    = RESTART_FIRST || first_done;
  assign fetch_ready_choice    = 1'b1;
  assign retire_valid_choice   = retire_owed[0] && (retire_age[0] == AGE_W'(SCRIPT_RETIRE));
  assign retire_channel_choice = '0;
  assign retire_advance_choice = 3'd3;
  assign enabled_choice        = CHANNELS'(2'b11);
`else
  assign job_valid_choice         = job_valid_free;
  assign job_channel_choice       = job_channel_free;
  assign job_restart_choice       = job_restart_free;
  assign fetch_ready_choice       = fetch_ready_free;
  assign retire_valid_choice      = retire_valid_free;
  assign retire_channel_choice    = retire_channel_free;
  assign retire_advance_choice    = retire_advance_free;
  assign enabled_choice           = enabled_free;
`endif

`ifdef GDC_FORMAL_SCENARIO
  // ===========================================================================
  // Record script
  // ===========================================================================

  // Channel 0 gets blocks 0 and 1, the marked one, and a duplicate of block
  // 1. Records for channel 8, for block 12 and for an old generation of
  // channel 1 are dropped. Block 2 comes after the job has been fetched, so
  // the job's end drops it as late. After the restart a record of the old
  // generation is dropped.
  logic [3:0] record_index;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      record_index <= '0;
    end else if (record_fire) begin
      record_index <= record_index + 1'b1;
    end
  end

  always_comb begin
    record_channel_choice    = 4'd0;
    record_generation_choice = '0;
    record_sequence_choice   = '0;
    record_symbols_choice    = 3'b010;
    case (record_index)
      4'd0:    record_sequence_choice = 16'd0;
      4'd1:    begin record_sequence_choice = 16'd1; record_symbols_choice = 3'b011; end
      4'd2:    begin record_sequence_choice = 16'd1; record_symbols_choice = 3'b100; end
      4'd3:    record_channel_choice = 4'd8;
      4'd4:    record_sequence_choice = 16'd12;
      4'd5:    begin record_channel_choice = 4'd1; record_generation_choice = 4'd1; end
      default: record_sequence_choice = 16'd2;
    endcase
  end

  assign record_valid_choice = (record_index < 4'd6)
                            || ((record_index == 4'd6) && first_fetched && !first_done)
                            || ((record_index == 4'd7) && seen_restart);
  assign record_end_choice   = 1'b0;
  assign mark_choice         = (record_index == 3'd1);
`else
`ifdef GDC_FORMAL_JOBS
  // Records go to channel 0, which has the jobs, and to channel 8. Only the
  // tag bit of the symbols, generations 0 to 3 and sequence numbers 0 to 7
  // are left free, which keeps stale, current and later generations and
  // every drop reason.
  always_comb begin
    if (record_valid_choice) begin
      assume (record_channel_choice != 4'd1);
      assume (record_symbols_choice[2:1] == 2'b00);
      assume (!record_end_choice);
      assume (record_generation_choice < TX_GENERATION_W'(4));
      assume (record_sequence_choice < TX_SEQUENCE_W'(8));
    end
  end
`endif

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
        a_mark_decided : assert (2'(u_input.update_kind) == OP_RECORD);
      end
      if (drop_due) begin
        a_mark_drop_counted : assert (drop_pulse && events.valid
                                      && (events.entry.info[10:0] == mark.channel));
        a_mark_drop_reason : assert ((drop_reason == 2'(TX_DROP_WINDOW))
                                     ? (events.entry.info[13:12] >= 2'(TX_DROP_WINDOW))
                                     : (events.entry.info[13:12] == drop_reason));
      end
      if (mark_pipe[MARK_STAGE] && u_input.record_accept) begin
        a_mark_in_range : assert (mark_in_range && mark_enabled
                                  && (mark.generation == generation[mark_channel]));
      end

    end
  end

  // Every drop without a record behind it pays a late block, and each job
  // end reports the drops counted since the restart
  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      if (late_drop) begin
        a_late_owed : assert ((32'(drop_channel) < GHOSTS) && (ghost_owed[drop_channel[0]] != '0)
                              && (events.entry.info[13:12] == 2'(TX_DROP_WINDOW)));
      end
      if (done.valid && (32'(done.channel) < GHOSTS)) begin
        a_drops_reported : assert (done.status.drop_count == ghost_drops[done.channel[0]]);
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
          a_mark_fetched : assert (fetch.present[index]
                                   && (fetch.blocks[index].symbols == mark.symbols)
                                   && (fetch.blocks[index].end_of_burst == mark.end_of_burst));
        end
        if (fetch.present[index] && fetch.blocks[index].symbols[0]) begin
          a_tag_held : assert (covers_mark);
        end
        if (!fetch.present[index]) begin
          a_absent_zero : assert (fetch.blocks[index] == '0);
        end
        if (32'(fetch.desc.channel) < GHOSTS) begin
          a_fetch_held : assert (fetch.present[index]
              == ghost_seen[fetch.desc.channel[0]][SLOT_W'(fetch.base_sequence
                                                          + TX_SEQUENCE_W'(index))]);
        end
      end
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic restart_fetch;
  logic generation_drop;
  logic mark_late;
  logic restart_flush;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      seen_restart <= 1'b0;
    end else if (fetch_fire && fetch.desc.restart) begin
      seen_restart <= 1'b1;
    end
  end

  assign restart_fetch   = fetch_fire && fetch.desc.restart && mark_passed;
  assign mark_late       = passes && mark_held && !mark_seen_by_job;
  assign restart_flush   = update_restart && (update_channel == '0) && (ghost_held[0] != '0);
  assign generation_drop = drop_pulse && (events.entry.info[13:12] == 2'(TX_DROP_GENERATION))
                        && seen_restart;

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      c_mark_fetched : cover (mark_fetched);
      c_mark_passed : cover (mark_passed);
      c_restart_fetch : cover (restart_fetch);
      c_generation_drop : cover (generation_drop);
      c_late_counted : cover (late_counted);
      c_mark_late : cover (mark_late);
      c_restart_flush : cover (restart_flush);
    end
  end

  logic [4:0] hits;
  logic [4:0] covered;

`ifdef GDC_FORMAL_SCENARIO
  assign hits = {mark_fetched, mark_passed, restart_fetch, generation_drop, late_counted};
`else
  assign hits = {restart_flush, generation_drop, mark_late, 2'b11};
`endif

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
