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

  function automatic logic [TX_PFB_FRAME_W-1:0] block_start(logic [SUBBAND_W-1:0] subband);
    logic [SUBBAND_W-1:0] reversed;
    for (int bit_index = 0; bit_index < SUBBAND_W; bit_index++) begin
      reversed[bit_index] = subband[SUBBAND_W-1-bit_index];
    end
    return TX_PFB_FRAME_W'(reversed) << SLOT_SHIFT;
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

  // Per sub-band, blocks come in frame order and not before their issue
  // slot has started, LEAD slots ahead of their first read. Before the first
  // tick the bank stands at PFB frame -1. A block starts at most 64 frames
  // after its issue slot, so that positions compare within their wrap.
  logic [SUBBANDS-1:0]       seen;
  logic [FRAME_NUMBER_W-1:0] last_frame [SUBBANDS];
  logic [POSITION_W-1:0]     issue_position;
  logic [POSITION_W-1:0]     bank_position;

  assign issue_position = {frame_choice, block_start(subband_choice)} - POSITION_W'(LEAD_PFB);
  assign bank_position  = ticked_now ? position_now : '1;
  assign block_allowed  = (!seen[subband_choice]
                           || ($signed(frame_choice - last_frame[subband_choice]) > 0))
                       && (ticked_now ? (($signed(bank_position - issue_position) >= 0)
                                         && ($signed(bank_position - issue_position)
                                             < $signed(POSITION_W'(LATE_PFB))))
                                      : ((frame_choice == '0) && issue_position[POSITION_W-1]));

  assign block_start_now = !block_active && start_choice && block_allowed;
  assign lower_now       = block_start_now || (block_active && !block_upper && pair_choice);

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

  // RUN rises only after the drain, with no block on its way in
  logic block_inside;

  always_comb begin
    block_inside = block_active || block_start_now || u_subband.in_valid || u_subband.done_valid;
    for (int stage = 1; stage <= RAM_READ_LATENCY; stage++) begin
      block_inside = block_inside || u_subband.add_valid[stage];
    end
    if (block_inside) begin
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

  // ===========================================================================
  // Half-block reference
  // ===========================================================================

  // A half holds a block once its last sample is written before the tick of
  // its first read, and until the next block for that half begins
  logic [SUBBANDS-1:0][1:0]                     written;
  logic [SUBBANDS-1:0][1:0][FRAME_NUMBER_W-1:0] written_block;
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
  assign end_deadline  = {end_frame, block_start(end_subband)};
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

  logic [POSITION_W-1:0] block_issue;

  assign block_issue = {block_frame, block_start(block_subband)} - POSITION_W'(LEAD_PFB);

  // Next branch that the walk will pick and next branch to leave the FIFO
  logic [BRANCH_W:0] walk_next;
  logic [BRANCH_W:0] pop_next;

  assign walk_next = u_subband.walk_active ? (BRANCH_W + 1)'(u_subband.walk_branch) : (BRANCH_W + 1)'(TX_BANK_BRANCHES);
  assign pop_next  = walk_next - (BRANCH_W + 1)'(u_subband.pick_valid) - (BRANCH_W + 1)'(u_subband.credit);

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      // Input register and block in progress
      a_inv_input_valid : assert (u_subband.in_valid == valid_previous);
      if (u_subband.in_valid) begin
        a_inv_input : assert ((u_subband.in_index == index_previous)
                              && (u_subband.in_first == first_previous)
                              && (u_subband.in_last == last_previous)
                              && (u_subband.in_tag == tag_previous));
      end
      a_inv_taking : assert (u_subband.taking == active_previous);
      if (u_subband.taking) begin
        a_inv_job_tag : assert ((u_subband.job_tag.subband == block_subband)
                                && (u_subband.job_tag.frame == block_frame)
                                && (u_subband.job_tag.empty == block_empty));
      end
      if (block_active) begin
        a_inv_block_seen : assert (seen[block_subband] && (last_frame[block_subband] == block_frame));
      end
      if (block_active) begin
        a_inv_block_issue : assert (($signed(bank_position - block_issue) >= 0)
                                    && ($signed(bank_position - block_issue)
                                        < $signed(POSITION_W'(LATE_PFB + TX_FRAME_PFB_FRAMES))));
      end
      if (block_active && !begin_now) begin
        a_inv_block_half : assert (!written[block_subband][block_frame[0]]);
      end

      // Bank position and walk
      a_inv_started : assert (u_subband.started == ticked);
      if (timeline.tick) begin
        a_inv_next_tick : assert (next_position == {timeline.frame, timeline.pfb_frame} + 1'b1);
      end else begin
        a_inv_next : assert (next_position == (ticked ? position + 1'b1 : '0));
      end
      if (ticked) begin
        a_inv_position : assert ((u_subband.position == position)
                                 && ({u_subband.walk_frame, u_subband.walk_pfb} == position));
      end
      a_inv_stream : assert (stream_open == (timeline.tick || u_subband.walk_active || u_subband.pick_valid
                                             || (u_subband.credit != '0) || sample_link.valid));
      a_inv_credit : assert ((u_subband.credit <= 4'd8) && (u_subband.fifo_count <= u_subband.credit)
                             && (u_subband.fifo_write == u_subband.fifo_read + 3'(u_subband.fifo_count)));
      if (u_subband.pick_valid) begin
        a_inv_pick : assert (u_subband.pick_branch == BRANCH_W'(walk_next - 1'b1));
      end
      if (sample_link.valid) begin
        a_inv_sample : assert ((sample_link.index == BRANCH_W'(pop_next - 1'b1))
                               && (sample_link.last == (sample_link.index == '1)));
      end
      a_inv_run : assert (run_seen == u_subband.run_previous);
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

  for (genvar subband = 0; subband < SUBBANDS; subband++) begin : g_subband
    for (genvar half = 0; half < 2; half++) begin : g_half
      always_ff @(posedge clk) begin
        if (reset_n && started) begin
          a_inv_ready : assert (u_subband.ready[subband][half]
                                == (written[subband][half] && !expired(SUBBAND_W'(subband), 1'(half))));
          if (written[subband][half]) begin
            a_inv_written : assert ((written_block[subband][half][0] == 1'(half))
                                    && (u_subband.ready_pair[subband][half] == written_block[subband][half][1])
                                    && seen[subband]
                                    && ((last_frame[subband] - written_block[subband][half]) <= FRAME_NUMBER_W'(1))
                                    && ($signed({written_block[subband][half] + 1'b1,
                                                 block_start(SUBBAND_W'(subband))}
                                                - (ticked ? position : '1)) >= 0)
                                    && ($signed(bank_position
                                                - ({written_block[subband][half], block_start(SUBBAND_W'(subband))}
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

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic reused;
  logic read_taken;
  logic late;

  assign reused     = begin_now && written[begin_subband][begin_half]
                   && (u_subband.in_tag.frame == written_block[begin_subband][begin_half] + 2'd2);
  assign read_taken = u_subband.read_issue && last_taken;

  assign late       = end_now && !end_in_time;

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      c_half_reused : cover (reused);
      c_half_read_through : cover (read_taken);
      c_half_late : cover (late);
    end
  end

  logic [2:0] hits;
  logic [2:0] covered;

  assign hits = {reused, read_taken, late};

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

  // Sub-band 0 frame 0 and sub-band 2 frame 0 come before the first tick,
  // sub-band 1 frame 0 late with the bank running during it, then sub-band 0
  // frames 1 and 2, the last into the half of frame 0 once it has been read.
  // The bank stands still during the other blocks, so they come in time.
  logic [2:0] blocks_sent;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      blocks_sent <= '0;
    end else if (block_start_now) begin
      blocks_sent <= blocks_sent + 1'b1;
    end
  end

  assign run          = 1'b1;
  assign tick_choice  = (blocks_sent >= 3'd2) && (!block_active || (blocks_sent == 3'd3));
  assign pair_choice  = 1'b1;
  assign empty_choice = 1'b0;

  always_comb begin
    start_choice   = 1'b1;
    subband_choice = '0;
    frame_choice   = '0;
    case (blocks_sent)
      3'd0: ;
      3'd1: subband_choice = SUBBAND_W'(2);
      3'd2: begin
        subband_choice = SUBBAND_W'(1);
        start_choice   = ticked_now && (position_now >= POSITION_W'(1));
      end
      3'd3: frame_choice = FRAME_NUMBER_W'(1);
      3'd4: frame_choice = FRAME_NUMBER_W'(2);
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
