// =============================================================================
// gdc_tx_input_checker.sv : symbol input handshake and window assertions
// =============================================================================

module gdc_tx_input_checker
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  parameter int RUN_LIMIT      = 8,
  parameter int WINDOW         = 128,
  parameter int WINDOW_LIMIT   = 16,
  parameter int RETIRE_ENTRIES = 4,
  parameter int POST_TASKS     = 4,
  parameter int LATE_LIMIT     = 512
) (
  input logic                               clk,
  input logic                               rst_n,

  input logic                               s_axis_tready,
  input logic                               m_req_tvalid,
  input logic                               m_req_tready,
  input logic [TX_REQUEST_W-1:0]            m_req_tdata,

  input logic                               job_valid,
  input logic                               job_ready,
  input logic                               fetch_valid,
  input logic                               fetch_ready,
  input tx_job_desc_t                       fetch_desc,
  input logic [TX_SEQUENCE_W-1:0]           fetch_base,
  input logic [TX_FETCH_BLOCKS-1:0]         fetch_present,
  input tx_block_t                          fetch_blocks [TX_FETCH_BLOCKS],
  input logic                               retire_valid,
  input logic [TX_QUEUE_BLOCK_W:0]          retire_advance,
  input logic                               done_valid,
  input logic [3:0]                         done_level,

  input logic [$clog2(RETIRE_ENTRIES+1)-1:0] retire_count,
  input logic                               retire_take,
  input logic [$clog2(POST_TASKS+1)-1:0]    tasks_held,
  input logic [$clog2(TX_REQUEST_FIFO_DEPTH+1)-1:0] fifo_held,
  input logic [$clog2(TX_REQUEST_FIFO_DEPTH+1)-1:0] fifo_committed,
  input logic                               request_valid,
  input logic [CHANNEL_FIELD_W-1:0]         request_channel,
  input logic [TX_SEQUENCE_W-1:0]           request_sequence,

  input logic                               record_fire,
  input logic                               update_record,
  input logic                               drop_pulse,
  input logic                               event_valid,
  input logic [CHANNEL_FIELD_W-1:0]         event_channel,
  input logic [1:0]                         event_reason,
  input logic                               update_valid,
  input logic                               record_accept,
  input logic                               record_enabled,
  input logic [TX_GENERATION_W-1:0]         record_generation,
  input logic [TX_SEQUENCE_W-1:0]           record_offset,
  input logic [TX_GENERATION_W-1:0]         state_generation,
  input logic [TX_QUEUE_BLOCK_W:0]          state_ahead,

  input logic                               update_retire,
  input logic                               update_restart,
  input logic [CHANNEL_W-1:0]               update_channel,
  input logic [TX_QUEUE_BLOCKS-1:0]         state_present,
  input logic [TX_QUEUE_BLOCKS-1:0]         updated_present,
  input logic [TX_COUNT_W-1:0]              state_drops,
  input logic [TX_COUNT_W-1:0]              updated_drops,

  input logic                               update_job,
  input logic [TX_QUEUE_BLOCK_W-1:0]        record_slot,
  input logic [TX_QUEUE_BLOCK_W:0]          update_advance,
  input logic [CHANNEL_W-1:0]               done_channel,
  input logic [TX_COUNT_W-1:0]              done_drops
);

  localparam int RUN_W    = $clog2(RUN_LIMIT + 2);
  localparam int LOW_COUNT_W = $clog2(WINDOW + 1);

  // ===========================================================================
  // Reset
  // ===========================================================================

  // An assertion that looks a clock back is disabled in the first clock after
  // reset, whose past still holds the state from before the reset edge. The
  // register is read through $sampled, because a four-state simulator reads a
  // disable condition after the clock's own updates.
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  a_tready_in_reset : assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  a_request_in_reset : assert property (@(posedge clk) !rst_n |-> !m_req_tvalid);

  // ===========================================================================
  // Record ready limits
  // ===========================================================================

  logic [WINDOW-1:0]   low_history;
  logic [LOW_COUNT_W-1:0] low_count;
  logic [RUN_W-1:0]    low_run;
  logic                low_now;

  assign low_now = rst_n && !s_axis_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_history <= '0;
      low_count   <= '0;
      low_run     <= '0;
    end else begin
      low_history <= {low_history[WINDOW-2:0], low_now};
      low_count   <= low_count + LOW_COUNT_W'(low_now) - LOW_COUNT_W'(low_history[WINDOW-1]);
      low_run     <= low_now ? low_run + RUN_W'(1) : '0;
    end
  end

  a_ready_run : assert property (@(posedge clk) disable iff (!rst_n)
    32'(low_run) <= RUN_LIMIT);

  a_ready_window : assert property (@(posedge clk) disable iff (!rst_n)
    32'(low_count) <= WINDOW_LIMIT);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  a_request_held : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    m_req_tvalid && !m_req_tready |=> m_req_tvalid && $stable(m_req_tdata));

  a_fetch_held : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    fetch_valid && !fetch_ready |=> fetch_valid && $stable(fetch_desc)
                                 && $stable(fetch_base) && $stable(fetch_present));

  a_job_held : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    job_valid && !job_ready |=> job_valid);

  a_retire_advance : assert property (@(posedge clk) disable iff (!rst_n)
    retire_valid |-> 32'(retire_advance) <= TX_FETCH_BLOCKS);

  a_retire_room : assert property (@(posedge clk) disable iff (!rst_n)
    retire_valid |-> (32'(retire_count) < RETIRE_ENTRIES) || retire_take);

  a_level_bound : assert property (@(posedge clk) disable iff (!rst_n)
    done_valid |-> 32'(done_level) <= TX_QUEUE_BLOCKS);

  // ===========================================================================
  // Request FIFO
  // ===========================================================================

  a_fifo_bound : assert property (@(posedge clk) disable iff (!rst_n)
    32'(fifo_held) <= TX_REQUEST_FIFO_DEPTH);

  a_fifo_no_overflow : assert property (@(posedge clk) disable iff (!rst_n)
    request_valid |-> 32'(fifo_held) < TX_REQUEST_FIFO_DEPTH);

  a_committed_covers_held : assert property (@(posedge clk) disable iff (!rst_n)
    (fifo_held <= fifo_committed)
    && (32'(fifo_committed) <= TX_REQUEST_FIFO_DEPTH));

  a_tasks_bound : assert property (@(posedge clk) disable iff (!rst_n)
    32'(tasks_held) <= POST_TASKS);

  // A channel's requests leave in rising sequence order, so none is posted
  // twice. The expected number follows every request posted since reset.
  logic [TX_SEQUENCE_W-1:0] posted_next [CHANNELS];
  logic [TX_SEQUENCE_W-1:0] posted_gap;
  logic [CHANNEL_W-1:0]     posted_channel;

  assign posted_channel = CHANNEL_W'(request_channel);
  assign posted_gap     = request_sequence - posted_next[posted_channel];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        posted_next[c] <= '0;
      end
    end else if (request_valid) begin
      posted_next[posted_channel] <= request_sequence + 1'b1;
    end
  end

  a_request_once : assert property (@(posedge clk) disable iff (!rst_n)
    request_valid |-> !posted_gap[TX_SEQUENCE_W-1]);

  a_request_channel : assert property (@(posedge clk) disable iff (!rst_n)
    request_valid |-> 32'(request_channel) < CHANNELS);

  // ===========================================================================
  // Windows
  // ===========================================================================

  a_record_in_window : assert property (@(posedge clk) disable iff (!rst_n)
    record_accept |-> record_enabled && (record_generation == state_generation)
                   && (32'(record_offset) < TX_QUEUE_BLOCKS));

  // Every record is queued or dropped at its update, and a drop is counted
  a_record_decided : assert property (@(posedge clk) disable iff (!rst_n)
    record_fire |-> ##4 update_record);

  a_drop_counted : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    update_record && !record_accept |=> drop_pulse && event_valid);

  // An absent block leaves as zero, so no stale queue word is fetched
  for (genvar index = 0; index < TX_FETCH_BLOCKS; index++) begin : g_fetch
    a_absent_zero : assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid && !fetch_present[index] |-> (fetch_blocks[index] == '0));
  end

  a_requests_in_window : assert property (@(posedge clk) disable iff (!rst_n)
    update_valid |-> 32'(state_ahead) <= TX_QUEUE_BLOCKS);

  // ===========================================================================
  // Queued blocks fetched or counted
  // ===========================================================================

  // Slots that each channel's last fetch presented. A job end may clear only
  // those, and every other slot it clears is owed one drop for the window.
  logic [TX_QUEUE_BLOCKS-1:0] fetched [CHANNELS];
  logic [TX_QUEUE_BLOCKS-1:0] fetched_now;
  logic [TX_QUEUE_BLOCKS-1:0] cleared;
  logic [TX_QUEUE_BLOCKS-1:0] unfetched;
  logic [TX_QUEUE_BLOCK_W:0]  unfetched_count;
  logic [TX_COUNT_W:0]        drops_expected;
  logic                       record_dropped_last;
  logic                       late_drop;
  logic [15:0]                late_owed;
  logic [$clog2(LATE_LIMIT+1)-1:0] late_wait;

  always_comb begin
    fetched_now = '0;
    for (int i = 0; i < TX_FETCH_BLOCKS; i++) begin
      if (fetch_present[i]) begin
        fetched_now[TX_QUEUE_BLOCK_W'(fetch_base + TX_SEQUENCE_W'(i))] = 1'b1;
      end
    end
  end

  assign cleared         = state_present & ~updated_present;
  assign unfetched       = cleared & ~fetched[update_channel];
  assign unfetched_count = (TX_QUEUE_BLOCK_W + 1)'($countones(unfetched));
  assign drops_expected  = {1'b0, state_drops} + (TX_COUNT_W + 1)'(unfetched_count);
  assign late_drop       = drop_pulse && !record_dropped_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_dropped_last <= 1'b0;
      late_owed           <= '0;
      late_wait           <= '0;
      for (int c = 0; c < CHANNELS; c++) begin
        fetched[c] <= '0;
      end
    end else begin
      record_dropped_last <= update_record && !record_accept;
      late_owed <= late_owed + (update_retire ? 16'(unfetched_count) : 16'd0)
                 - 16'(late_drop);
      late_wait <= (late_drop || (late_owed == '0)) ? '0 : late_wait + 1'b1;
      if (fetch_valid && fetch_ready) begin
        fetched[CHANNEL_W'(fetch_desc.channel)] <= fetched_now;
      end
    end
  end

  a_cleared_only_by_job_end : assert property (@(posedge clk) disable iff (!rst_n)
    update_valid && !update_retire && !update_restart |-> (cleared == '0));

  a_unfetched_counted : assert property (@(posedge clk) disable iff (!rst_n)
    update_retire |-> (updated_drops == (drops_expected[TX_COUNT_W] ? '1
                                         : drops_expected[TX_COUNT_W-1:0])));

  a_late_drop_owed : assert property (@(posedge clk) disable iff (!rst_n)
    late_drop |-> (late_owed != '0) && (event_reason == 2'(TX_DROP_WINDOW))
                  && (32'(event_channel) < CHANNELS));

  a_late_drop_posted : assert property (@(posedge clk) disable iff (!rst_n)
    32'(late_wait) < LATE_LIMIT);

  // ===========================================================================
  // Blocks held and seen, kept apart from the window state
  // ===========================================================================

  // Each channel's written blocks by slot, those its last job saw at its
  // update and its drops since the restart. A fetch presents exactly the
  // seen blocks, so a block that has left is never fetched again, and every
  // done report carries the drops of dropped records and unseen passed
  // blocks.
  logic [TX_QUEUE_BLOCKS-1:0]  shadow_held [CHANNELS];
  logic [TX_QUEUE_BLOCKS-1:0]  shadow_seen [CHANNELS];
  logic [TX_COUNT_W-1:0]       shadow_drops [CHANNELS];
  logic [TX_QUEUE_BLOCK_W-1:0] shadow_base [CHANNELS];
  logic [TX_QUEUE_BLOCKS-1:0]  shadow_passed;
  logic [TX_QUEUE_BLOCKS-1:0]  shadow_unseen;
  logic [TX_COUNT_W:0]         shadow_total;
  logic [TX_FETCH_BLOCKS-1:0]  fetch_seen;
  logic [CHANNEL_W-1:0]        fetch_channel;

  assign fetch_channel = CHANNEL_W'(fetch_desc.channel);

  always_comb begin
    for (int s = 0; s < TX_QUEUE_BLOCKS; s++) begin
      shadow_passed[s] = 32'(TX_QUEUE_BLOCK_W'(TX_QUEUE_BLOCK_W'(s) - shadow_base[update_channel]))
                       < 32'(update_advance);
    end
    shadow_unseen = shadow_held[update_channel] & shadow_passed & ~shadow_seen[update_channel];
    shadow_total  = (TX_COUNT_W + 1)'(shadow_drops[update_channel])
                  + (TX_COUNT_W + 1)'($countones(shadow_unseen));
    for (int i = 0; i < TX_FETCH_BLOCKS; i++) begin
      fetch_seen[i] = shadow_seen[fetch_channel][TX_QUEUE_BLOCK_W'(fetch_base + TX_SEQUENCE_W'(i))];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        shadow_held[c]  <= '0;
        shadow_seen[c]  <= '0;
        shadow_drops[c] <= '0;
        shadow_base[c]  <= '0;
      end
    end else begin
      if (update_valid && update_record) begin
        if (record_accept) begin
          shadow_held[update_channel][record_slot] <= 1'b1;
        end else if (shadow_drops[update_channel] != '1) begin
          shadow_drops[update_channel] <= shadow_drops[update_channel] + 1'b1;
        end
      end
      if (update_job) begin
        if (update_restart) begin
          shadow_held[update_channel]  <= '0;
          shadow_seen[update_channel]  <= '0;
          shadow_drops[update_channel] <= '0;
        end else begin
          shadow_seen[update_channel] <= shadow_held[update_channel];
        end
      end
      if (update_retire) begin
        shadow_held[update_channel]  <= shadow_held[update_channel] & ~shadow_passed;
        shadow_drops[update_channel] <= shadow_total[TX_COUNT_W] ? '1
                                      : shadow_total[TX_COUNT_W-1:0];
      end
      if (fetch_valid && fetch_ready) begin
        shadow_base[fetch_channel] <= TX_QUEUE_BLOCK_W'(fetch_base);
      end
    end
  end

  a_fetch_seen : assert property (@(posedge clk) disable iff (!rst_n)
    fetch_valid |-> (fetch_present == fetch_seen));

  a_done_drops : assert property (@(posedge clk) disable iff (!rst_n)
    done_valid |-> (done_drops == shadow_drops[done_channel]));

endmodule
