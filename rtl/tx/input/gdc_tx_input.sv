// =============================================================================
// gdc_tx_input.sv : symbol records, queues, windows and block requests
// =============================================================================

module gdc_tx_input
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,

  input  logic                    s_axis_tvalid,
  output logic                    s_axis_tready,
  input  logic [TX_RECORD_W-1:0]  s_axis_tdata,

  output logic                    m_req_tvalid,
  input  logic                    m_req_tready,
  output logic [TX_REQUEST_W-1:0] m_req_tdata,

  gdc_tx_job_if.sink              job,
  gdc_tx_fetch_if.source          fetch,
  gdc_tx_retire_if.sink           retire,
  gdc_tx_done_if.source           done,

  input  logic [CHANNELS-1:0]     channel_enabled,
  output logic                    drop_pulse,
  gdc_event_if.source             events
);

  localparam int SLOT_W            = TX_QUEUE_BLOCK_W;
  localparam int QUEUE_DEPTH       = CHANNELS * TX_QUEUE_BLOCKS;
  localparam int QUEUE_ADDRESS_W   = CHANNEL_W + SLOT_W;
  localparam bit QUEUE_DISTRIBUTED = 1'b1;
  localparam int QUEUE_LATENCY     = ram_read_latency(QUEUE_DISTRIBUTED);
  localparam int STATE_LATENCY     = RAM_READ_LATENCY;
  localparam int FORWARD           = STATE_LATENCY + 1;
  localparam int JOB_INDEX_W       = $clog2(TX_FETCH_BLOCKS);
  localparam int RETIRE_ENTRIES    = 4;
  localparam int RETIRE_PATIENCE   = 256;
  localparam int RETIRE_COUNT_W    = $clog2(RETIRE_ENTRIES + 1);
  localparam int POST_TASKS        = 4;
  localparam int LATE_ENTRIES      = 4;
  localparam int LATE_PATIENCE     = 8;
  localparam int LATE_HELD_W       = $clog2(LATE_ENTRIES + 1);
  localparam int TASK_COUNT_W      = $clog2(POST_TASKS + 1);
  localparam int FIFO_COUNT_W      = $clog2(TX_REQUEST_FIFO_DEPTH + 1);
  localparam int REQUESTS_W        = TX_QUEUE_BLOCK_W + 1;
  localparam int LEVEL_W           = TX_QUEUE_BLOCK_W + 1;

  localparam logic [TX_COUNT_W-1:0] COUNT_MAX = '1;

  typedef enum logic [1:0] {
    OP_NONE,
    OP_RECORD,
    OP_JOB,
    OP_RETIRE
  } op_e;

  // Window state of one channel. The next-request number is kept as its
  // distance from the base, 0 to 8, so that a job end needs no wide add.
  // Blocks written while the channel's job is in flight are marked late,
  // because that job saw them absent.
  typedef struct packed {
    logic                       busy;
    logic [TX_QUEUE_BLOCKS-1:0] late;
    logic [TX_COUNT_W-1:0]      drop_count;
    logic [TX_QUEUE_BLOCKS-1:0] present;
    logic [TX_GENERATION_W-1:0] generation;
    logic [REQUESTS_W-1:0]      ahead;
    logic [TX_SEQUENCE_W-1:0]   base;
  } window_t;

  localparam int STATE_W = $bits(window_t);

  // Operation in the state pipeline
  typedef struct packed {
    logic [CHANNEL_FIELD_W-1:0] channel;
    logic                       in_range;
    logic [TX_GENERATION_W-1:0] generation;
    logic [TX_SEQUENCE_W-1:0]   sequence_number;
    tx_block_t                  block;
    logic [TX_QUEUE_BLOCK_W:0]  advance;
    logic                       running;
    logic [TX_COUNT_W-1:0]      underrun_count;
    logic [FRAME_NUMBER_W-1:0]  start_frame;
  } op_t;

  function automatic logic [LEVEL_W-1:0] ones(input logic [TX_QUEUE_BLOCKS-1:0] bits);
    logic [LEVEL_W-1:0] total;
    total = '0;
    for (int i = 0; i < TX_QUEUE_BLOCKS; i++) begin
      total = total + LEVEL_W'(bits[i]);
    end
    return total;
  endfunction

  // ===========================================================================
  // Slot arbiter
  // ===========================================================================

  logic                   record_enable;
  logic                   retire_slot;
  logic                   job_slot;
  logic [JOB_INDEX_W-1:0] job_index;
  logic                   job_start;
  logic                   retire_starving;
  logic                   retire_room;
  logic                   late_waited;
  logic [LATE_HELD_W-1:0] late_held;
  logic                   job_pending;
  logic                   job_room;

  gdc_tx_input_arbiter #(
    .JOB_SLOTS (TX_FETCH_BLOCKS)
  ) u_arbiter (
    .clk             (clk),
    .rst_n           (rst_n),
    .retire_starving (retire_starving),
    .retire_room     (retire_room || late_waited),
    .job_pending     (job_pending),
    .job_room        (job_room),
    .record_enable   (record_enable),
    .retire_slot     (retire_slot),
    .job_slot        (job_slot),
    .job_index       (job_index),
    .job_start       (job_start)
  );

  // The enable is registered and the reset term is the only logic after it
  assign s_axis_tready = rst_n && record_enable;

  // ===========================================================================
  // Retire buffer
  // ===========================================================================

  // A job end enters the pipeline in any clock without a record transfer and
  // in the three later clocks of a job, which use only the queue RAM. A clock
  // is taken from the records for it only after RETIRE_PATIENCE clocks
  // without such a chance. A late drop that has waited LATE_PATIENCE clocks
  // for the drop port takes a clock in the same way, and the job end, if one
  // waits and has room, enters in it.

  logic [RETIRE_COUNT_W-1:0]  retire_count;
  logic                       retire_waited;
  logic [CHANNEL_W-1:0]       retire_channel;
  logic [TX_QUEUE_BLOCK_W:0]  retire_advance;
  logic                       retire_running;
  logic [TX_COUNT_W-1:0]      retire_underruns;
  logic [FRAME_NUMBER_W-1:0]  retire_start_frame;
  logic                       record_fire;
  logic                       retire_take;

  assign record_fire     = s_axis_tvalid && s_axis_tready;
  assign retire_take     = (retire_count != '0) && retire_room && !record_fire
                        && !(job_slot && (job_index == '0));
  assign retire_starving = (retire_waited || late_waited) && !retire_slot;

  gdc_tx_input_retire_buffer #(
    .ENTRIES  (RETIRE_ENTRIES),
    .PATIENCE (RETIRE_PATIENCE)
  ) u_retire_buffer (
    .clk                 (clk),
    .rst_n               (rst_n),
    .retire              (retire),
    .take                (retire_take),
    .count               (retire_count),
    .waited              (retire_waited),
    .head_channel        (retire_channel),
    .head_advance        (retire_advance),
    .head_running        (retire_running),
    .head_underrun_count (retire_underruns),
    .head_start_frame    (retire_start_frame)
  );

  // ===========================================================================
  // Job register
  // ===========================================================================

  tx_job_desc_t job_desc;
  tx_job_desc_t fetch_desc;
  logic         job_held;
  logic         job_started;
  logic         job_active;
  logic         job_taken;
  logic         fetch_valid;

  assign job.ready   = rst_n && !job_held;
  assign job_pending = job_held && !job_started;
  assign job_room    = !fetch_valid && !job_active;

  always_ff @(posedge clk) begin
    if (job.valid && job.ready) begin
      job_desc <= job.desc;
    end
  end

  // ===========================================================================
  // Pipeline entry
  // ===========================================================================

  // Reserved fields of the record are ignored
  // verilator lint_off UNUSEDSIGNAL
  tx_record_t record_in;
  // verilator lint_on UNUSEDSIGNAL
  op_e        entry_kind;
  op_t        entry;

  assign record_in = tx_record_t'(s_axis_tdata);

  always_comb begin
    entry_kind = OP_NONE;
    entry      = '0;
    if (record_fire) begin
      entry_kind            = OP_RECORD;
      entry.channel         = record_in.channel;
      entry.in_range        = (32'(record_in.channel) < CHANNELS);
      entry.generation      = record_in.generation;
      entry.sequence_number = record_in.sequence_number;
      entry.block           = '{end_of_burst: record_in.end_of_burst, symbols: record_in.symbols};
    end else if (job_slot && (job_index == '0)) begin
      entry_kind     = OP_JOB;
      entry.channel  = CHANNEL_FIELD_W'(job_desc.channel);
      entry.in_range = 1'b1;
    end else if (retire_take) begin
      entry_kind           = OP_RETIRE;
      entry.channel        = CHANNEL_FIELD_W'(retire_channel);
      entry.in_range       = 1'b1;
      entry.advance        = retire_advance;
      entry.running        = retire_running;
      entry.underrun_count = retire_underruns;
      entry.start_frame    = retire_start_frame;
    end
  end

  // ===========================================================================
  // State read
  // ===========================================================================

  // Stage 0 issues the state read, stage STATE_LATENCY updates the state.
  // A channel whose known bit is clear has not been written since reset and
  // reads as the reset state, which replaces a clearing walk of the RAM.

  op_e                  stage_kind    [STATE_LATENCY+1];
  op_t                  stage         [STATE_LATENCY+1];
  logic                 stage_job_read  [STATE_LATENCY+1];
  logic [JOB_INDEX_W-1:0] stage_job_index [STATE_LATENCY+1];
  logic                 stage_known   [1:STATE_LATENCY];
  logic                 stage_enabled [1:STATE_LATENCY];
  logic [CHANNELS-1:0]  known;
  logic [CHANNEL_W-1:0] issue_channel;
  logic                 state_read;
  window_t              state_read_data;

  assign issue_channel = CHANNEL_W'(stage[0].channel);
  assign state_read    = (stage_kind[0] != OP_NONE) && stage[0].in_range;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s <= STATE_LATENCY; s++) begin
        stage_kind[s]     <= OP_NONE;
        stage_job_read[s] <= 1'b0;
      end
    end else begin
      stage_kind[0]     <= entry_kind;
      stage_job_read[0] <= job_slot;
      for (int s = 1; s <= STATE_LATENCY; s++) begin
        stage_kind[s]     <= stage_kind[s-1];
        stage_job_read[s] <= stage_job_read[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage[0]           <= entry;
    stage_job_index[0] <= job_index;
    stage_known[1]   <= known[issue_channel];
    stage_enabled[1] <= channel_enabled[issue_channel];
    for (int s = 1; s <= STATE_LATENCY; s++) begin
      stage[s]           <= stage[s-1];
      stage_job_index[s] <= stage_job_index[s-1];
    end
    for (int s = 2; s <= STATE_LATENCY; s++) begin
      stage_known[s]   <= stage_known[s-1];
      stage_enabled[s] <= stage_enabled[s-1];
    end
  end

  // ===========================================================================
  // State update
  // ===========================================================================

  op_e                        update_kind;
  op_t                        update;
  window_t                    current;
  window_t                    updated;
  logic                       state_write;
  logic [SLOT_W-1:0]          record_slot;
  logic [TX_SEQUENCE_W-1:0]   record_offset;
  logic                       record_drop;
  logic                       record_accept;
  tx_drop_reason_e            record_reason;
  logic [TX_SEQUENCE_W-1:0]   retire_base;
  logic [REQUESTS_W:0]        retire_gap;
  logic [REQUESTS_W-1:0]      retire_kept;
  logic [REQUESTS_W-1:0]      retire_due;
  logic [REQUESTS_W-1:0]      room_capped;
  logic [REQUESTS_W-1:0]      retire_requests;
  logic [FIFO_COUNT_W-1:0]    fifo_room;
  logic [FIFO_COUNT_W-1:0]    fifo_committed;
  logic [SLOT_W-1:0]          fetch_base_slot;
  logic [TX_SEQUENCE_W-1:0]   fetch_base;
  logic [TX_FETCH_BLOCKS-1:0] job_present;
  logic [TX_QUEUE_BLOCKS-1:0] retire_passed;
  logic [TX_QUEUE_BLOCKS-1:0] late_passed;
  logic [LEVEL_W-1:0]         late_count;
  logic [TX_COUNT_W:0]        late_total;

  // Results of the last FORWARD updates, youngest in entry 0. Entry 0 is
  // being written into the RAM, so none of them is in the word just read.
  logic                 recent_valid   [FORWARD];
  logic [CHANNEL_W-1:0] recent_channel [FORWARD];
  window_t              recent_state   [FORWARD];

  logic update_in_state;
  logic update_enabled;

  assign update_kind     = stage_kind[STATE_LATENCY];
  assign update          = stage[STATE_LATENCY];
  assign update_in_state = (update_kind != OP_NONE) && update.in_range;
  assign update_enabled  = update.in_range && stage_enabled[STATE_LATENCY];

  // Channel matches against the forwarded words are found one clock ahead,
  // which keeps the compares off the update path
  logic [FORWARD-1:0]   forward_match;
  logic [CHANNEL_W-1:0] ahead_channel;

  assign ahead_channel = CHANNEL_W'(stage[STATE_LATENCY-1].channel);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_match <= '0;
    end else begin
      forward_match[0] <= state_write && (CHANNEL_W'(update.channel) == ahead_channel);
      for (int k = 1; k < FORWARD; k++) begin
        forward_match[k] <= recent_valid[k-1] && (recent_channel[k-1] == ahead_channel);
      end
    end
  end

  always_comb begin
    current = stage_known[STATE_LATENCY] ? state_read_data : '0;
    for (int k = FORWARD - 1; k >= 0; k--) begin
      if (forward_match[k]) begin
        current = recent_state[k];
      end
    end
  end

  // Record checks in the order of their reasons
  assign record_slot   = update.sequence_number[SLOT_W-1:0];
  assign record_offset = update.sequence_number - current.base;

  always_comb begin
    record_drop   = 1'b1;
    record_reason = TX_DROP_DISABLED;
    if (!update_enabled) begin
      record_reason = TX_DROP_DISABLED;
    end else if (update.generation != current.generation) begin
      record_reason = TX_DROP_GENERATION;
    end else if (record_offset >= TX_SEQUENCE_W'(TX_QUEUE_BLOCKS)) begin
      record_reason = TX_DROP_WINDOW;
    end else if (current.present[record_slot]) begin
      record_reason = TX_DROP_DUPLICATE;
    end else begin
      record_drop = 1'b0;
    end
  end

  assign record_accept = (update_kind == OP_RECORD) && !record_drop;

  // Retire: move the base, then count the requests that fit
  assign retire_base     = current.base + TX_SEQUENCE_W'(update.advance);
  assign retire_gap      = {1'b0, current.ahead} - {1'b0, update.advance};
  assign retire_kept     = retire_gap[REQUESTS_W] ? '0 : retire_gap[REQUESTS_W-1:0];
  assign retire_due      = REQUESTS_W'(TX_QUEUE_BLOCKS) - retire_kept;
  assign fifo_room       = FIFO_COUNT_W'(TX_REQUEST_FIFO_DEPTH) - fifo_committed;
  assign room_capped     = (fifo_room >= FIFO_COUNT_W'(TX_QUEUE_BLOCKS))
                         ? REQUESTS_W'(TX_QUEUE_BLOCKS) : REQUESTS_W'(fifo_room);
  assign retire_requests = (retire_due <= room_capped) ? retire_due : room_capped;

  // Late blocks that the job end passes were never fetched, so each is
  // dropped for the window and counted
  always_comb begin
    for (int s = 0; s < TX_QUEUE_BLOCKS; s++) begin
      retire_passed[s] = 32'(SLOT_W'(SLOT_W'(s) - current.base[SLOT_W-1:0])) < 32'(update.advance);
    end
  end

  assign late_passed = current.late & current.present & retire_passed;
  assign late_count  = ones(late_passed);
  assign late_total  = {1'b0, current.drop_count} + (TX_COUNT_W + 1)'(late_count);

  always_comb begin
    updated     = current;
    state_write = 1'b0;
    case (update_kind)
      OP_RECORD: begin
        state_write = update.in_range;
        if (record_drop) begin
          if (current.drop_count != COUNT_MAX) begin
            updated.drop_count = current.drop_count + 1'b1;
          end
        end else begin
          updated.present[record_slot] = 1'b1;
          if (current.busy && (record_offset < TX_SEQUENCE_W'(TX_FETCH_BLOCKS))) begin
            updated.late[record_slot] = 1'b1;
          end
        end
      end
      OP_JOB: begin
        state_write  = 1'b1;
        updated.busy = 1'b1;
        updated.late = '0;
        if (job_desc.restart) begin
          updated.base         = current.base + TX_SEQUENCE_W'(current.ahead);
          updated.ahead        = '0;
          updated.generation   = current.generation + 1'b1;
          updated.present      = '0;
          updated.drop_count   = '0;
        end
      end
      OP_RETIRE: begin
        state_write          = 1'b1;
        updated.base         = retire_base;
        updated.ahead        = retire_kept + retire_requests;
        updated.present      = current.present & ~retire_passed;
        updated.busy         = 1'b0;
        updated.late         = '0;
        updated.drop_count   = late_total[TX_COUNT_W] ? COUNT_MAX : late_total[TX_COUNT_W-1:0];
      end
      default: begin
      end
    endcase
  end

  // Present flags of the fetched blocks, entry i for block base + i
  always_comb begin
    for (int i = 0; i < TX_FETCH_BLOCKS; i++) begin
      job_present[i] = updated.present[SLOT_W'(updated.base[SLOT_W-1:0] + SLOT_W'(i))];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < FORWARD; k++) begin
        recent_valid[k] <= 1'b0;
      end
    end else begin
      recent_valid[0] <= state_write;
      for (int k = 1; k < FORWARD; k++) begin
        recent_valid[k] <= recent_valid[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    recent_channel[0] <= CHANNEL_W'(update.channel);
    recent_state[0]   <= updated;
    for (int k = 1; k < FORWARD; k++) begin
      recent_channel[k] <= recent_channel[k-1];
      recent_state[k]   <= recent_state[k-1];
    end
  end

  // ===========================================================================
  // Window state RAM and known bits
  // ===========================================================================

  logic [STATE_W-1:0] state_ram_data;

  gdc_ram_1r1w #(
    .DEPTH (CHANNELS),
    .WIDTH (STATE_W),
    .MACRO ("128x64")
  ) u_state_ram (
    .clk           (clk),
    .write_enable  (recent_valid[0]),
    .write_address (recent_channel[0]),
    .write_data    (recent_state[0]),
    .read_enable   (state_read),
    .read_address  (issue_channel),
    .read_data     (state_ram_data)
  );

  assign state_read_data = window_t'(state_ram_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known <= '0;
    end else if (recent_valid[0]) begin
      known[recent_channel[0]] <= 1'b1;
    end
  end

  // ===========================================================================
  // Queue RAM
  // ===========================================================================

  logic                       queue_enable;
  logic                       queue_write;
  logic [QUEUE_ADDRESS_W-1:0] queue_address;
  tx_block_t                  queue_data;
  logic [TX_BLOCK_W-1:0]      queue_read_data;
  logic                       queue_job_read;
  logic [JOB_INDEX_W-1:0]     queue_job_index;
  logic [SLOT_W-1:0]          queue_job_slot;
  logic [CHANNEL_W-1:0]       queue_job_channel;

  // The job's first read follows its own state update, and the later reads
  // use the base and channel held from it
  assign queue_job_read  = stage_job_read[STATE_LATENCY];
  assign queue_job_index = stage_job_index[STATE_LATENCY];
  assign queue_job_slot  = (queue_job_index == '0)
                         ? updated.base[SLOT_W-1:0]
                         : SLOT_W'(fetch_base_slot + SLOT_W'(queue_job_index));
  assign queue_job_channel = (queue_job_index == '0)
                           ? CHANNEL_W'(update.channel) : fetch_desc.channel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_enable <= 1'b0;
      queue_write  <= 1'b0;
    end else begin
      queue_enable <= record_accept || queue_job_read;
      queue_write  <= record_accept;
    end
  end

  always_ff @(posedge clk) begin
    queue_address <= queue_job_read
                   ? {queue_job_channel, queue_job_slot}
                   : {CHANNEL_W'(update.channel), record_slot};
    queue_data    <= update.block;
  end

  gdc_ram_sp #(
    .DEPTH       (QUEUE_DEPTH),
    .WIDTH       (TX_BLOCK_W),
    .MACRO       ("2048x39"),
    .DISTRIBUTED (QUEUE_DISTRIBUTED)
  ) u_queue_ram (
    .clk        (clk),
    .enable     (queue_enable),
    .write      (queue_write),
    .address    (queue_address),
    .write_data (queue_data),
    .read_data  (queue_read_data)
  );

  // ===========================================================================
  // Fetch
  // ===========================================================================

  logic                       return_valid [QUEUE_LATENCY+1];
  logic [JOB_INDEX_W-1:0]     return_index [QUEUE_LATENCY+1];
  logic [JOB_INDEX_W-1:0]     read_index;
  logic                       job_first_update;
  logic                       last_block;

  logic [TX_FETCH_BLOCKS-1:0] fetch_present;
  tx_block_t                  fetch_blocks [TX_FETCH_BLOCKS];

  assign job_first_update = (update_kind == OP_JOB);
  assign last_block       = return_valid[QUEUE_LATENCY]
                         && (return_index[QUEUE_LATENCY] == JOB_INDEX_W'(TX_FETCH_BLOCKS - 1));
  assign job_taken        = job_first_update;

  // The tag follows the queue read through the RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s <= QUEUE_LATENCY; s++) begin
        return_valid[s] <= 1'b0;
      end
    end else begin
      return_valid[0] <= queue_job_read;
      for (int s = 1; s <= QUEUE_LATENCY; s++) begin
        return_valid[s] <= return_valid[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    return_index[0] <= queue_job_index;
    for (int s = 1; s <= QUEUE_LATENCY; s++) begin
      return_index[s] <= return_index[s-1];
    end
  end

  assign read_index = return_index[QUEUE_LATENCY];

  always_ff @(posedge clk) begin
    if (job_first_update) begin
      fetch_desc      <= job_desc;
      fetch_base      <= updated.base;
      fetch_base_slot <= updated.base[SLOT_W-1:0];
      fetch_present   <= job_present;
    end
    if (return_valid[QUEUE_LATENCY]) begin
      fetch_blocks[read_index] <= fetch_present[read_index]
                                ? tx_block_t'(queue_read_data) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_held    <= 1'b0;
      job_started <= 1'b0;
      job_active  <= 1'b0;
      fetch_valid <= 1'b0;
    end else begin
      if (job.valid && job.ready) begin
        job_held <= 1'b1;
      end else if (job_taken) begin
        job_held <= 1'b0;
      end
      if (job_start) begin
        job_started <= 1'b1;
      end else if (job_taken) begin
        job_started <= 1'b0;
      end
      if (job_start) begin
        job_active <= 1'b1;
      end else if (last_block) begin
        job_active <= 1'b0;
      end
      if (last_block) begin
        fetch_valid <= 1'b1;
      end else if (fetch.ready) begin
        fetch_valid <= 1'b0;
      end
    end
  end

  assign fetch.valid         = fetch_valid;
  assign fetch.desc          = fetch_desc;
  assign fetch.base_sequence = fetch_base;
  assign fetch.present       = fetch_present;
  assign fetch.blocks        = fetch_blocks;

  // ===========================================================================
  // Done, drops and events
  // ===========================================================================

  logic                 done_valid;
  logic [CHANNEL_W-1:0] done_channel;
  tx_status_t           done_status;
  logic                 drop_valid;
  event_t               drop_event;
  logic                 record_dropped;
  logic                 late_valid;
  logic                 late_post;
  logic [CHANNEL_W-1:0] late_channel;
  logic                 late_push;
  logic [LEVEL_W-1:0]   late_push_count;

  // A late drop takes the drop port in any clock that no dropped record needs
  assign record_dropped = (update_kind == OP_RECORD) && record_drop;
  assign late_post      = late_valid && !record_dropped;

  gdc_tx_input_late_queue #(
    .ENTRIES  (LATE_ENTRIES),
    .PATIENCE (LATE_PATIENCE)
  ) u_late_queue (
    .clk          (clk),
    .rst_n        (rst_n),
    .push         (late_push),
    .push_channel (done_channel),
    .push_count   (late_push_count),
    .post         (late_post),
    .slot         (retire_slot),
    .valid        (late_valid),
    .head_channel (late_channel),
    .held         (late_held),
    .waited       (late_waited)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      drop_valid <= 1'b0;
      late_push  <= 1'b0;
    end else begin
      done_valid <= (update_kind == OP_RETIRE);
      late_push  <= (update_kind == OP_RETIRE) && (late_count != '0);
      drop_valid <= record_dropped || late_post;
    end
  end

  tx_status_t status_next;
  event_t     event_next;

  always_comb begin
    status_next                = '0;
    status_next.running        = update.running;
    status_next.level          = 4'(ones(updated.present));
    status_next.underrun_count = update.underrun_count;
    status_next.drop_count     = updated.drop_count;
    status_next.start_frame    = update.start_frame;
    status_next.generation     = updated.generation;

    event_next             = '0;
    event_next.kind        = event_type_e'(TX_EVENT_RECORD_DROP);
    if (record_dropped) begin
      event_next.info[10:0]  = update.channel;
      event_next.info[13:12] = record_reason;
    end else begin
      event_next.info[10:0]  = CHANNEL_FIELD_W'(late_channel);
      event_next.info[13:12] = TX_DROP_WINDOW;
    end
  end

  always_ff @(posedge clk) begin
    done_channel    <= CHANNEL_W'(update.channel);
    done_status     <= status_next;
    late_push_count <= late_count;
    drop_event   <= event_next;
  end

  assign done.valid    = done_valid;
  assign done.channel  = done_channel;
  assign done.status   = done_status;
  assign events.valid  = drop_valid;
  assign events.entry  = drop_event;
  assign drop_pulse    = drop_valid;

  // ===========================================================================
  // Request posting
  // ===========================================================================

  logic                       task_valid;
  logic [CHANNEL_W-1:0]       task_channel;
  logic [TX_GENERATION_W-1:0] task_generation;
  logic [TX_SEQUENCE_W-1:0]   task_base;
  logic [REQUESTS_W-1:0]      task_kept;
  logic [TX_SEQUENCE_W-1:0]   task_first;
  logic [REQUESTS_W-1:0]      task_count;
  logic [TASK_COUNT_W-1:0]    tasks_held;
  logic [TASK_COUNT_W-1:0]    retires_in_flight;
  logic                       request_valid;
  tx_request_t                request;
  logic [FIFO_COUNT_W-1:0]    fifo_held;
  logic                       request_fire;

  assign request_fire = m_req_tvalid && m_req_tready;
  assign task_first   = task_base + TX_SEQUENCE_W'(task_kept);
  assign retire_room  = (32'(tasks_held) + 32'(retires_in_flight) < POST_TASKS)
                     && (32'(late_held) + 32'(retires_in_flight) < LATE_ENTRIES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      task_valid <= 1'b0;
    end else begin
      task_valid <= (update_kind == OP_RETIRE);
    end
  end

  always_ff @(posedge clk) begin
    task_channel    <= CHANNEL_W'(update.channel);
    task_generation <= current.generation;
    task_base       <= retire_base;
    task_kept       <= retire_kept;
    task_count      <= retire_requests;
  end

  // Every request is counted from the retire that promises it until the host
  // takes it, so the poster never finds the FIFO full
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_committed    <= '0;
      retires_in_flight <= '0;
    end else begin
      fifo_committed <= fifo_committed
                      + ((update_kind == OP_RETIRE) ? FIFO_COUNT_W'(retire_requests) : '0)
                      - FIFO_COUNT_W'(request_fire);
      retires_in_flight <= retires_in_flight + TASK_COUNT_W'(retire_take)
                         - TASK_COUNT_W'(task_valid);
    end
  end

  gdc_tx_input_poster #(
    .TASKS (POST_TASKS)
  ) u_poster (
    .clk             (clk),
    .rst_n           (rst_n),
    .task_valid      (task_valid),
    .task_channel    (task_channel),
    .task_generation (task_generation),
    .task_first      (task_first),
    .task_count      (task_count),
    .tasks_held      (tasks_held),
    .request_valid   (request_valid),
    .request         (request)
  );

  gdc_stream_fifo #(
    .DEPTH     (TX_REQUEST_FIFO_DEPTH),
    .WIDTH     (TX_REQUEST_W),
    .OUT_DEPTH (4)
  ) u_request_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (request_valid),
    .in_data   (request),
    .held      (fifo_held),
    .out_valid (m_req_tvalid),
    .out_ready (m_req_tready),
    .out_data  (m_req_tdata)
  );

endmodule
