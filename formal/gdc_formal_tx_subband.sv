// =============================================================================
// gdc_formal_tx_subband.sv : overlap-add half-block proof harness
// =============================================================================

module gdc_formal_tx_subband
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input logic                      clk,
  input logic                      run_free,
  input logic                      tick_free,
  input logic                      start_free,
  input logic                      pair_free,
  input logic [SUBBAND_W-1:0]      subband_free,
  input logic [FRAME_NUMBER_W-1:0] frame_free,
  input logic                      empty_free
);

  localparam int HALF_W     = $clog2(TX_SUB_HALF);
  localparam int BRANCH_W   = $clog2(TX_BANK_BRANCHES);
  localparam int POSITION_W = FRAME_NUMBER_W + TX_PFB_FRAME_W;
  localparam int SLOT_SHIFT = $clog2(TX_SLOT_PFB_FRAMES);
  localparam int LEAD_PFB   = TX_LEAD * TX_SLOT_PFB_FRAMES;
  localparam int LATE_PFB   = 64 * TX_FRAME_PFB_FRAMES;
  localparam int STAGES     = RAM_READ_LATENCY + 2;

  function automatic logic [TX_PFB_FRAME_W-1:0] block_start(logic [SUBBAND_W-1:0] subband);
    logic [SUBBAND_W-1:0] reversed;
    for (int bit_index = 0; bit_index < SUBBAND_W; bit_index++) begin
      reversed[bit_index] = subband[SUBBAND_W-1-bit_index];
    end
    return TX_PFB_FRAME_W'(reversed) << SLOT_SHIFT;
  endfunction

  function automatic logic [POSITION_W-1:0] deadline_of(logic [SUBBAND_W-1:0] subband,
                                                        logic [FRAME_NUMBER_W-1:0] frame);
    return {frame, block_start(subband)};
  endfunction

  // ===========================================================================
  // Environment choices, free or scripted
  // ===========================================================================

  logic                      run;
  logic                      tick_choice;
  logic                      start_choice;
  logic                      pair_choice;
  logic [SUBBAND_W-1:0]      subband_choice;
  logic [FRAME_NUMBER_W-1:0] frame_choice;
  logic                      empty_choice;

  // ===========================================================================
  // Interfaces and unit
  // ===========================================================================

  gdc_stream_if #(.W(TX_SUB_W), .INDEX_W(TX_BIN_W), .TAG_W(TX_BLOCK_TAG_W)) block_link (.clk(clk));
  gdc_stream_if #(.W(TX_SUB_W), .INDEX_W(BRANCH_W), .TAG_W(1))              sample_link (.clk(clk));
  gdc_tx_timeline_if                                                        timeline (.clk(clk));
  gdc_event_if                                                              overrun (.clk(clk));

  logic reset_n;
  logic overrun_pulse;

  gdc_tx_subband u_subband (
    .clk           (clk),
    .rst_n         (reset_n),
    .run           (run),
    .block_in      (block_link),
    .timeline      (timeline),
    .samples_out   (sample_link),
    .overrun_event (overrun),
    .overrun_pulse (overrun_pulse)
  );

  // ===========================================================================
  // Reset and run edge
  // ===========================================================================

  logic started = 1'b0;
  logic run_seen;
  logic restart;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign reset_n = started;
  assign restart = run && !run_seen;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      run_seen <= 1'b0;
    end else begin
      run_seen <= run;
    end
  end

  // ===========================================================================
  // Bank stub
  // ===========================================================================

  // The bank ticks only when the previous PFB frame's 256 samples are in,
  // and numbers its PFB frames from the rise of RUN
  logic                  stream_open;
  logic                  tick;
  logic [POSITION_W-1:0] next_position;
  logic [POSITION_W-1:0] position;
  logic                  ticked;
  logic [POSITION_W-1:0] position_now;
  logic                  ticked_now;

  // The bank's run control enters and leaves its active state a clock after
  // RUN changes, so no tick comes with a restart and every tick is seen as
  // running
  assign tick             = run && run_seen && tick_choice && !stream_open;
  assign timeline.running = run_seen;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      stream_open        <= 1'b0;
      next_position      <= '0;
      timeline.tick      <= 1'b0;
      timeline.pfb_frame <= '0;
      timeline.frame     <= '0;
    end else begin
      timeline.tick <= tick;
      if (tick) begin
        stream_open                         <= 1'b1;
        {timeline.frame, timeline.pfb_frame} <= next_position;
        next_position                       <= next_position + 1'b1;
      end else if (sample_link.valid && sample_link.last) begin
        stream_open <= 1'b0;
      end
      if (restart) begin
        next_position <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      position <= '0;
      ticked   <= 1'b0;
    end else if (timeline.tick) begin
      position <= {timeline.frame, timeline.pfb_frame};
      ticked   <= 1'b1;
    end else if (restart) begin
      ticked <= 1'b0;
    end
  end

  assign position_now = timeline.tick ? {timeline.frame, timeline.pfb_frame} : position;
  assign ticked_now   = timeline.tick || ticked;

  // ===========================================================================
  // Inverse transform stream
  // ===========================================================================

  // A block is 1,024 samples in pairs j, j + 512 on consecutive clocks, with
  // any gap between pairs
  logic                      block_active;
  logic                      block_upper;
  logic [HALF_W-1:0]         block_pair;
  logic [SUBBAND_W-1:0]      block_subband;
  logic [FRAME_NUMBER_W-1:0] block_frame;
  logic                      block_empty;
  logic                      block_start_now;
  logic                      block_allowed;
  logic                      lower_now;
  tx_block_tag_t             block_tag;

  // Blocks of a sub-band come in frame order and none before its issue
  // slot, LEAD slots ahead of its first read (Transmit Scheduler and Context
  // Manager, sections 5.1, 6.1 and 6.5). Before the first tick the bank
  // stands at PFB frame -1.
  logic [SUBBANDS-1:0]       seen;
  logic [FRAME_NUMBER_W-1:0] last_frame [SUBBANDS];
  logic [POSITION_W-1:0]     issue_position;
  logic [POSITION_W-1:0]     bank_position;
  logic [POSITION_W-1:0]     block_issue;
  logic [POSITION_W-1:0]     block_lag;

  assign issue_position = deadline_of(subband_choice, frame_choice) - POSITION_W'(LEAD_PFB);
  assign bank_position  = ticked_now ? position_now : '1;
  assign block_issue    = deadline_of(block_subband, block_frame) - POSITION_W'(LEAD_PFB);
  assign block_lag      = bank_position - block_issue;
  assign block_allowed  = (!seen[subband_choice]
                           || ($signed(frame_choice - last_frame[subband_choice]) > 0))
                       && (ticked_now ? (($signed(bank_position - issue_position) >= 0)
                                         && ($signed(bank_position - issue_position)
                                             < $signed(POSITION_W'(LATE_PFB))))
                                      : ((frame_choice == '0) && issue_position[POSITION_W-1]));

  assign block_start_now = !block_active && start_choice && block_allowed;
  assign lower_now       = block_start_now || (block_active && !block_upper && pair_choice);

  // Every sample of a block comes within 64 frames of its issue slot, so
  // that positions compare within their wrap. An admitted plan keeps this
  // by its deadline, and a late block when its inverse job starts within the
  // bound, because the transform drains within 8,192 clocks (Transmit
  // Scheduler and Context Manager, sections 6.1 and 6.6).
  always_comb begin
    if (block_active) begin
      assume ($signed(block_lag) < $signed(POSITION_W'(LATE_PFB)));
    end
  end

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      block_active <= 1'b0;
      block_upper  <= 1'b0;
      block_pair   <= '0;
    end else if (lower_now) begin
      block_active <= 1'b1;
      block_upper  <= 1'b1;
    end else if (block_upper) begin
      block_upper  <= 1'b0;
      block_pair   <= block_pair + 1'b1;
      block_active <= (block_pair != '1);
    end
  end

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      seen <= '0;
    end else begin
      if (block_start_now) begin
        seen[subband_choice]       <= 1'b1;
        last_frame[subband_choice] <= frame_choice;
      end
      if (restart) begin
        seen <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_start_now) begin
      block_subband <= subband_choice;
      block_frame   <= frame_choice;
      block_empty   <= empty_choice;
    end
  end

  // RUN rises only after the drain, with no block on its way in and the
  // bank's last PFB frame taken (Transmit Scheduler and Context Manager,
  // section 6.6)
  logic work_inside;

  always_comb begin
    work_inside = block_active || block_start_now || u_subband.in_valid || u_subband.done_valid
                || stream_open;
    for (int stage = 1; stage <= RAM_READ_LATENCY; stage++) begin
      work_inside = work_inside || u_subband.add_valid[stage];
    end
    if (work_inside) begin
      assume (!restart);
    end
  end

  always_comb begin
    block_tag = '0;
    if (block_start_now) begin
      block_tag.subband = subband_choice;
      block_tag.frame   = frame_choice;
      block_tag.empty   = empty_choice;
    end else begin
      block_tag.subband = block_subband;
      block_tag.frame   = block_frame;
      block_tag.empty   = block_empty;
    end
  end

  assign block_link.valid = lower_now || block_upper;
  assign block_link.re    = '0;
  assign block_link.im    = '0;
  assign block_link.index = {block_upper, block_start_now ? HALF_W'(0) : block_pair};
  assign block_link.first = block_start_now;
  assign block_link.last  = block_upper && (block_pair == '1);
  assign block_link.tag   = block_tag;

  // Current and previous block, and the clocks since the current one began
  logic                      block_known;
  logic [2:0]                block_clocks;
  logic                      prior_known;
  logic [SUBBAND_W-1:0]      prior_subband;
  logic [FRAME_NUMBER_W-1:0] prior_frame;
  logic                      prior_empty;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      block_known  <= 1'b0;
      prior_known  <= 1'b0;
      block_clocks <= '1;
    end else begin
      if (block_start_now) begin
        block_known  <= 1'b1;
        prior_known  <= block_known;
        block_clocks <= 3'd1;
      end else if (block_clocks != '1) begin
        block_clocks <= block_clocks + 1'b1;
      end
      if (restart) begin
        block_known <= 1'b0;
        prior_known <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_start_now) begin
      prior_subband <= block_subband;
      prior_frame   <= block_frame;
      prior_empty   <= block_empty;
    end
  end

  // ===========================================================================
  // Half-block reference
  // ===========================================================================

  // A half holds a block once its last sample is written before the tick of
  // its first read, and until the next block for that half begins
  logic [SUBBANDS-1:0][1:0]                     written;
  logic [SUBBANDS-1:0][1:0][FRAME_NUMBER_W-1:0] written_block;
  logic [SUBBANDS-1:0][1:0]                     held;
  logic [SUBBANDS-1:0]                          tail_kept;
  logic                                         begin_now;
  logic [SUBBAND_W-1:0]                         begin_subband;
  logic                                         begin_half;
  logic                                         end_now;
  logic [SUBBAND_W-1:0]                         end_subband;
  logic [FRAME_NUMBER_W-1:0]                    end_frame;
  logic                                         end_in_time;
  logic [POSITION_W-1:0]                        end_deadline;
  logic                                         last_taken;

  assign begin_now     = u_subband.block_begin;
  assign begin_subband = u_subband.in_tag.subband;
  assign begin_half    = u_subband.in_tag.frame[0];
  assign end_now       = u_subband.block_end;
  assign end_subband   = u_subband.done_subband;
  assign end_frame     = u_subband.done_frame;
  assign end_deadline  = deadline_of(end_subband, end_frame);
  assign end_in_time   = !ticked_now || ($signed(end_deadline - position_now) > 0);
  assign last_taken    = u_subband.pick_take
                      && (u_subband.pick_index == HALF_W'(TX_FRAME_PFB_FRAMES - 1));

  // A half is let go one PFB frame after the walk has begun the next block,
  // so that no kept block falls behind the wrap of the frame numbers
  always_ff @(posedge clk) begin
    if (!reset_n || restart) begin
      written <= '0;
    end else begin
      if (timeline.tick) begin
        for (int subband = 0; subband < SUBBANDS; subband++) begin
          for (int half = 0; half < 2; half++) begin
            if ($signed(position_now - {written_block[subband][half] + 1'b1,
                                        block_start(SUBBAND_W'(subband))}) > 0) begin
              written[subband][half] <= 1'b0;
            end
          end
        end
      end
      if (begin_now) begin
        written[begin_subband][begin_half] <= 1'b0;
      end
      if (end_now && end_in_time) begin
        written[end_subband][end_frame[0]]       <= 1'b1;
        written_block[end_subband][end_frame[0]] <= end_frame;
      end
    end
  end

  // Halves that have held a block since the rise of RUN, and the tail that
  // the next block of each sub-band adds
  always_ff @(posedge clk) begin
    if (!reset_n || restart) begin
      held      <= '0;
      tail_kept <= '0;
    end else if (end_now) begin
      tail_kept[end_subband] <= end_in_time && !u_subband.done_empty;
      if (end_in_time) begin
        held[end_subband][end_frame[0]] <= 1'b1;
      end
    end
  end

  // Last PFB frame that reads a half's block, and the tick at which the walk
  // starts the next block and clears the half
  function automatic logic [POSITION_W-1:0] read_end(logic [SUBBAND_W-1:0] subband, logic half);
    return {written_block[subband][half] + 1'b1, block_start(subband)} - 1'b1;
  endfunction

  function automatic logic expired(logic [SUBBAND_W-1:0] subband, logic half);
    logic [POSITION_W-1:0] next_start;
    logic                  passed;
    next_start = {written_block[subband][half] + 1'b1, block_start(subband)};
    passed     = !u_subband.walk_active || (32'(u_subband.walk_branch) > 32'(subband));
    return ticked && (($signed(position - next_start) > 0)
                      || ((position == next_start) && passed));
  endfunction

  // The read that the walk should make at each branch it passes
  logic                      walk_use;
  logic                      expected_use;
  logic [SUBBAND_W-1:0]      walk_subband;
  logic                      walk_half;
  logic [FRAME_NUMBER_W-1:0] walk_block;

  assign walk_subband = u_subband.walk_subband;
  assign walk_block   = u_subband.walk_block;
  assign walk_half    = walk_block[0];
  assign walk_use     = u_subband.walk_in_range && !restart && written[walk_subband][walk_half]
                     && (written_block[walk_subband][walk_half] == walk_block);

  always_ff @(posedge clk) begin
    if (u_subband.walk_advance) begin
      expected_use <= walk_use;
    end
  end

  // ===========================================================================
  // Strengthening invariants
  // ===========================================================================

  // Each invariant ties the unit's state to the stub and the reference and
  // is proved with the properties, so that k-induction closes
  logic                      valid_previous;
  logic [TX_BIN_W-1:0]       index_previous;
  logic                      first_previous;
  logic                      last_previous;
  tx_block_tag_t             tag_previous;
  logic                      active_previous;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      valid_previous  <= 1'b0;
      active_previous <= 1'b0;
    end else begin
      valid_previous  <= block_link.valid;
      active_previous <= block_active;
    end
    index_previous <= block_link.index;
    first_previous <= block_link.first;
    last_previous  <= block_link.last;
    tag_previous   <= block_link.tag;
  end

  // Next branch that the walk will pick and next branch to leave the FIFO
  logic [BRANCH_W:0] walk_next;
  logic [BRANCH_W:0] pop_next;
  logic [3:0]        reads_flying;

  assign walk_next = u_subband.walk_active ? (BRANCH_W + 1)'(u_subband.walk_branch) : (BRANCH_W + 1)'(TX_BANK_BRANCHES);
  assign pop_next  = walk_next - (BRANCH_W + 1)'(u_subband.pick_valid) - (BRANCH_W + 1)'(u_subband.credit);

  always_comb begin
    reads_flying = '0;
    for (int stage = 1; stage <= RAM_READ_LATENCY; stage++) begin
      reads_flying = reads_flying + 4'(u_subband.read_valid[stage]);
    end
  end

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      // Stub and input register
      a_inv_input_valid : assert (u_subband.in_valid == valid_previous);
      if (u_subband.in_valid) begin
        a_inv_input : assert ((u_subband.in_index == index_previous)
                              && (u_subband.in_first == first_previous)
                              && (u_subband.in_last == last_previous)
                              && (u_subband.in_tag == tag_previous));
      end
      a_inv_pair : assert ((!block_upper || block_active) && (block_active || (block_pair == '0))
                           && (block_clocks != '0));
      if (block_clocks != '1) begin
        a_inv_young : assert (block_active && block_known
                              && ((32'(block_pair) * 2 + 32'(block_upper)) <= 32'(block_clocks))
                              && ((block_clocks != 3'd1) || valid_previous));
      end
      if (block_known && prior_known && (prior_subband == block_subband)) begin
        a_inv_prior_order : assert ($signed(block_frame - prior_frame) > 0);
      end
      if (valid_previous) begin
        a_inv_sent : assert ((index_previous == {!block_upper, block_pair - HALF_W'(!block_upper)})
                             && (tag_previous.subband == block_subband)
                             && (tag_previous.frame == block_frame)
                             && (tag_previous.empty == block_empty)
                             && (first_previous == (block_clocks == 3'd1))
                             && (!first_previous || (index_previous == '0))
                             && (last_previous == (index_previous == '1))
                             && block_known);
      end
      a_inv_active : assert (block_active == ((active_previous && !(valid_previous && last_previous))
                                              || (valid_previous && first_previous)));
      a_inv_taking : assert (u_subband.taking == active_previous);
      if (u_subband.taking) begin
        a_inv_job_tag : assert ((u_subband.job_tag.subband == block_subband)
                                && (u_subband.job_tag.frame == block_frame)
                                && (u_subband.job_tag.empty == block_empty));
      end
      if (block_active) begin
        a_inv_block_known : assert (block_known);
      end
      if (block_known) begin
        a_inv_block_seen : assert (seen[block_subband] && (last_frame[block_subband] == block_frame));
      end
      if (block_active) begin
        a_inv_block_issue : assert (($signed(block_lag) >= 0)
                                    && ($signed(block_lag) < $signed(POSITION_W'(LATE_PFB))));
      end
      if (block_active && !begin_now) begin
        a_inv_block_half : assert (!written[block_subband][block_frame[0]]);
      end
      if (!ticked_now && block_known) begin
        a_inv_block_first : assert (block_frame == '0);
      end
      if (!ticked_now && prior_known) begin
        a_inv_prior_first : assert (prior_frame == '0);
      end

      // Bank position and walk
      a_inv_started : assert (u_subband.started == ticked);
      if (timeline.tick) begin
        a_inv_next_tick : assert (run_seen && (next_position == {timeline.frame, timeline.pfb_frame} + 1'b1)
                                  && ({timeline.frame, timeline.pfb_frame} == (ticked ? position + 1'b1 : '0))
                                  && !u_subband.walk_active && !u_subband.pick_valid
                                  && (u_subband.credit == '0) && !sample_link.valid);
      end else begin
        a_inv_next : assert (next_position == (ticked ? position + 1'b1 : '0));
      end
      if (ticked) begin
        a_inv_position : assert ((u_subband.position == position)
                                 && ({u_subband.walk_frame, u_subband.walk_pfb} == position));
      end
      if (!ticked_now) begin
        a_inv_idle : assert (!stream_open);
      end
      a_inv_stream : assert (stream_open == (timeline.tick || u_subband.walk_active || u_subband.pick_valid
                                             || (u_subband.credit != '0) || sample_link.valid));

      // FIFO to the bank
      a_inv_credit : assert ((u_subband.credit <= 4'd8)
                             && (32'(u_subband.credit) == 32'(u_subband.fifo_count) + 32'(reads_flying))
                             && (u_subband.fifo_write == u_subband.fifo_read + 3'(u_subband.fifo_count)));
      a_inv_order : assert (32'(u_subband.credit) + 32'(u_subband.pick_valid) <= 32'(walk_next));
      if (u_subband.pick_valid) begin
        a_inv_pick : assert ((u_subband.pick_branch == BRANCH_W'(walk_next - 1'b1))
                             && (u_subband.pick_subband == SUBBAND_W'(u_subband.pick_branch))
                             && (u_subband.pick_half == u_subband.pick_block[0])
                             && (!u_subband.pick_use || (32'(u_subband.pick_branch) < SUBBANDS))
                             && (u_subband.pick_block
                                 == u_subband.walk_frame
                                    - FRAME_NUMBER_W'(u_subband.walk_pfb < block_start(u_subband.pick_subband)))
                             && (u_subband.pick_index
                                 == HALF_W'(TX_PFB_FRAME_W'(u_subband.walk_pfb
                                                            - block_start(u_subband.pick_subband)))));
      end
      if (u_subband.pick_valid && u_subband.pick_use) begin
        a_inv_pick_use : assert (written[u_subband.pick_subband][u_subband.pick_half]
                                 && (written_block[u_subband.pick_subband][u_subband.pick_half]
                                     == u_subband.pick_block));
      end
      if (sample_link.valid) begin
        a_inv_sample : assert ((pop_next != '0) && (sample_link.index == BRANCH_W'(pop_next - 1'b1))
                               && (sample_link.last == (sample_link.index == '1)));
      end
      a_inv_run : assert (run_seen == u_subband.run_previous);

      // Tail-valid bits
      a_inv_tail : assert (u_subband.tail_valid == tail_kept);
    end
  end

  // Read pipeline in walk order
  for (genvar stage = 1; stage <= RAM_READ_LATENCY; stage++) begin : g_read
    logic [3:0] later;

    always_comb begin
      later = '0;
      for (int next = 1; next < stage; next++) begin
        later = later + 4'(u_subband.read_valid[next]);
      end
    end

    always_ff @(posedge clk) begin
      if (reset_n && started && u_subband.read_valid[stage]) begin
        a_inv_read_branch : assert (u_subband.read_branch[stage]
                                    == BRANCH_W'(walk_next - (BRANCH_W + 1)'(u_subband.pick_valid)
                                                 - (BRANCH_W + 1)'(later) - 1'b1));
      end
    end
  end

  // Branches leave the FIFO in walk order, so the stream ends with the walk
  for (genvar entry = 0; entry < 8; entry++) begin : g_fifo
    logic [2:0] place;

    assign place = u_subband.fifo_read + 3'(entry);

    always_ff @(posedge clk) begin
      if (reset_n && started && (4'(entry) < u_subband.fifo_count)) begin
        a_inv_fifo : assert (u_subband.fifo_branch[place] == BRANCH_W'(pop_next + 9'(entry)));
      end
    end
  end

  // Samples on their way to the completed half: the input register, the
  // overlap-add stages and the completed write
  logic                      stage_valid   [STAGES];
  logic                      stage_first   [STAGES];
  logic [TX_BIN_W-1:0]       stage_index   [STAGES];
  logic [SUBBAND_W-1:0]      stage_subband [STAGES];
  logic [FRAME_NUMBER_W-1:0] stage_frame   [STAGES];
  logic                      stage_empty   [STAGES];

  always_comb begin
    stage_valid[0]   = u_subband.in_valid;
    stage_first[0]   = u_subband.in_first;
    stage_index[0]   = u_subband.in_index;
    stage_subband[0] = u_subband.in_tag.subband;
    stage_frame[0]   = u_subband.in_tag.frame;
    stage_empty[0]   = u_subband.in_tag.empty;
    for (int stage = 1; stage <= RAM_READ_LATENCY; stage++) begin
      stage_valid[stage]   = u_subband.add_valid[stage];
      stage_first[stage]   = 1'b0;
      stage_index[stage]   = {1'b0, u_subband.add_index[stage]};
      stage_subband[stage] = u_subband.add_subband[stage];
      stage_frame[stage]   = u_subband.add_frame[stage];
      stage_empty[stage]   = u_subband.add_empty[stage];
    end
    stage_valid[STAGES-1]   = u_subband.done_valid;
    stage_first[STAGES-1]   = 1'b0;
    stage_index[STAGES-1]   = {1'b0, u_subband.done_index};
    stage_subband[STAGES-1] = u_subband.done_subband;
    stage_frame[STAGES-1]   = u_subband.done_frame;
    stage_empty[STAGES-1]   = u_subband.done_empty;
  end

  // A sample in stage k left the stub k + 1 clocks ago, so it belongs to the
  // current block once that block is as old, and to the previous one before.
  // Its lag may have grown by one PFB frame a clock since it left.
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic [POSITION_W-1:0] lag;
    logic                  in_time;
    logic                  current;

    assign lag     = bank_position - (deadline_of(stage_subband[stage], stage_frame[stage])
                                      - POSITION_W'(LEAD_PFB));
    assign in_time = !ticked_now
                  || ($signed(deadline_of(stage_subband[stage], stage_frame[stage]) - position_now) > 0);
    assign current = (32'(block_clocks) >= stage + 1);

    always_ff @(posedge clk) begin
      if (reset_n && started && stage_valid[stage]) begin
        if (current) begin
          a_inv_stage_block : assert (block_known
                                      && (stage_subband[stage] == block_subband)
                                      && (stage_frame[stage] == block_frame)
                                      && (stage_empty[stage] == block_empty));
        end else begin
          a_inv_stage_prior : assert (prior_known
                                      && (stage_subband[stage] == prior_subband)
                                      && (stage_frame[stage] == prior_frame)
                                      && (stage_empty[stage] == prior_empty));
        end
        if ((stage > 0) && current && block_active) begin
          a_inv_stage_index : assert (stage_index[stage][HALF_W-1:0] < block_pair);
        end
        a_inv_stage_lag : assert (($signed(lag) >= 0)
                                  && ($signed(lag) < $signed(POSITION_W'(LATE_PFB + stage + 1))));
        a_inv_stage_frame : assert (seen[stage_subband[stage]]
                                    && ((last_frame[stage_subband[stage]] == stage_frame[stage])
                                        || (($signed(last_frame[stage_subband[stage]] - stage_frame[stage]) > 0)
                                            && !in_time)));
        if (!stage_first[stage]) begin
          a_inv_stage_half : assert (!written[stage_subband[stage]][stage_frame[stage][0]]);
        end
      end
    end
  end

  // Samples of one block stand in index order along the pipeline, the
  // upper sample of a pair one stage behind its lower one
  for (genvar newer = 0; newer < STAGES; newer++) begin : g_newer
    for (genvar older = newer + 1; older < STAGES; older++) begin : g_older
      always_ff @(posedge clk) begin
        if (reset_n && started && stage_valid[newer] && stage_valid[older]
            && ((32'(block_clocks) >= newer + 1) == (32'(block_clocks) >= older + 1))) begin
          a_inv_stage_order : assert ((stage_index[newer][HALF_W-1:0] > stage_index[older][HALF_W-1:0])
                                      || (stage_index[newer][HALF_W]
                                          && (stage_index[newer][HALF_W-1:0] == stage_index[older][HALF_W-1:0])));
        end
      end
    end
  end

  for (genvar subband = 0; subband < SUBBANDS; subband++) begin : g_subband
    for (genvar half = 0; half < 2; half++) begin : g_half
      always_ff @(posedge clk) begin
        if (reset_n && started) begin
          a_inv_ready : assert (u_subband.ready[subband][half]
                                == (written[subband][half] && !expired(SUBBAND_W'(subband), 1'(half))));
          if (written[subband][half]) begin
            a_inv_written : assert ((written_block[subband][half][0] == 1'(half))
                                    && held[subband][half]
                                    && (u_subband.ready_pair[subband][half] == written_block[subband][half][1])
                                    && seen[subband]
                                    && ((last_frame[subband] - written_block[subband][half]) <= FRAME_NUMBER_W'(1))
                                    && ($signed({written_block[subband][half] + 1'b1,
                                                 block_start(SUBBAND_W'(subband))}
                                                - (ticked ? position : '1)) >= 0)
                                    && ($signed(bank_position
                                                - (deadline_of(SUBBAND_W'(subband), written_block[subband][half])
                                                   - POSITION_W'(LEAD_PFB))) >= 0));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      // No completed half-block is read before it is written
      if (u_subband.read_issue) begin
        a_half_read_after_write : assert (written[u_subband.read_subband][u_subband.read_half]
                                          && (written_block[u_subband.read_subband][u_subband.read_half]
                                              == u_subband.pick_block));
      end

      // Every sample of a block written in time is read, and no other
      if (u_subband.pick_valid) begin
        a_half_read_whole : assert (u_subband.pick_use == expected_use);
      end

      // No half is written again before the bank has ticked past the last
      // PFB frame that reads the block it holds, whose reads end before the
      // next tick
      if (begin_now && written[begin_subband][begin_half]) begin
        a_half_write_after_read : assert ($signed(bank_position - read_end(begin_subband, begin_half)) > 0);
      end

      // The RTL's own in-time decision follows the bank position
      if (end_now) begin
        a_half_in_time : assert (u_subband.in_time == end_in_time);
      end
    end
  end

`ifdef GDC_FORMAL_TAIL
  // A block adds a kept tail only while the last block of its sub-band has
  // ended in time and was not empty
  always_ff @(posedge clk) begin
    if (reset_n && started && u_subband.add_valid[RAM_READ_LATENCY]
        && u_subband.add_tail_valid[RAM_READ_LATENCY]) begin
      a_tail_kept : assert (tail_kept[u_subband.add_subband[RAM_READ_LATENCY]]);
    end
  end

`endif
  // ===========================================================================
  // Covers
  // ===========================================================================

  logic reused;
  logic read_taken;
  logic read_wrapped;
  logic late;
  logic tail_added;
  logic flushed;
  logic dropped;
  logic cleared;

  assign reused       = begin_now && held[begin_subband][begin_half]
                     && (u_subband.in_tag.frame == written_block[begin_subband][begin_half] + 2'd2);
  assign read_taken   = u_subband.read_issue && last_taken;
  assign read_wrapped = u_subband.read_issue && (u_subband.pick_block != u_subband.walk_frame);
  assign late         = end_now && !end_in_time;
  assign tail_added   = end_now && end_in_time && !u_subband.done_empty && tail_kept[end_subband];
  assign flushed      = end_now && end_in_time && u_subband.done_empty && tail_kept[end_subband];
  assign dropped      = late && tail_kept[end_subband];
  assign cleared      = restart && (written != '0);

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      c_half_reused : cover (reused);
      c_half_read_through : cover (read_taken);
      c_half_read_wrapped : cover (read_wrapped);
      c_half_late : cover (late);
      c_half_tail_added : cover (tail_added);
      c_half_flushed : cover (flushed);
      c_half_dropped : cover (dropped);
      c_half_restart : cover (cleared);
    end
  end

  localparam int COVERS = 8;

  logic [COVERS-1:0] hits;
  logic [COVERS-1:0] covered;

  assign hits = {cleared, dropped, flushed, tail_added, late, read_wrapped, read_taken, reused};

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

`ifdef GDC_FORMAL_SCENARIO
  // ===========================================================================
  // Script
  // ===========================================================================

  // Sub-band 0 frame 0 and sub-band 2 frame 0 come before the first tick.
  // Sub-band 0 frame 1 starts at its issue slot and adds the kept tail.
  // Sub-band 2 frame 1 follows it and ends late, dropping its tail. An empty
  // sub-band 0 frame 2 then flushes the tail into the half of frame 0, and
  // RUN falls and rises once it has ended.
  logic [2:0] blocks_sent;
  logic       run_dropped;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      blocks_sent <= '0;
      run_dropped <= 1'b0;
    end else begin
      if (block_start_now) begin
        blocks_sent <= blocks_sent + 1'b1;
      end
      if (!run) begin
        run_dropped <= 1'b1;
      end
    end
  end

  logic drained;

  always_comb begin
    drained = !block_active && !u_subband.in_valid && !u_subband.done_valid && !stream_open;
    for (int stage = 1; stage <= RAM_READ_LATENCY; stage++) begin
      drained = drained && !u_subband.add_valid[stage];
    end
  end

  assign run          = !((blocks_sent == 3'd5) && drained && !run_dropped);
  assign tick_choice  = (blocks_sent >= 3'd2) && !((blocks_sent == 3'd2) && block_active);
  assign pair_choice  = 1'b1;

  always_comb begin
    start_choice   = run_seen;
    subband_choice = '0;
    frame_choice   = '0;
    empty_choice   = 1'b0;
    case (blocks_sent)
      3'd0: ;
      3'd1: subband_choice = SUBBAND_W'(2);
      3'd2: frame_choice = FRAME_NUMBER_W'(1);
      3'd3: begin
        subband_choice = SUBBAND_W'(2);
        frame_choice   = FRAME_NUMBER_W'(1);
      end
      3'd4: begin
        frame_choice = FRAME_NUMBER_W'(2);
        empty_choice = 1'b1;
      end
      default: start_choice = 1'b0;
    endcase
  end
`elsif GDC_FORMAL_TAIL
  // ===========================================================================
  // Late block followed at once by the next block of its sub-band
  // ===========================================================================

  // Sub-band 0 frame 0 comes before the first tick and keeps a tail. Frame 1
  // starts at PFB frame 9, after its deadline, and frame 2 follows its last
  // sample in the next clock, before frame 1 has reached the completed write.
  logic [2:0] blocks_sent;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      blocks_sent <= '0;
    end else if (block_start_now) begin
      blocks_sent <= blocks_sent + 1'b1;
    end
  end

  assign run            = 1'b1;
  assign tick_choice    = tail_kept[0] || (blocks_sent >= 3'd2);
  assign pair_choice    = 1'b1;
  assign subband_choice = '0;
  assign empty_choice   = 1'b0;

  always_comb begin
    start_choice = run_seen;
    frame_choice = FRAME_NUMBER_W'(blocks_sent);
    case (blocks_sent)
      3'd0: ;
      3'd1: start_choice = run_seen && ticked_now && (position_now >= POSITION_W'(9));
      3'd2: ;
      default: start_choice = 1'b0;
    endcase
  end
`else
  assign run            = run_free;
  assign tick_choice    = tick_free;
  assign start_choice   = start_free;
  assign pair_choice    = pair_free;
  assign subband_choice = subband_free;
  assign frame_choice   = frame_free;
  assign empty_choice   = empty_free;
`endif

endmodule
