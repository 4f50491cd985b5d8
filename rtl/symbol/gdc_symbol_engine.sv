// =============================================================================
// gdc_symbol_engine.sv : sixteen-slot AGC, timing and carrier engine
// =============================================================================

module gdc_symbol_engine
  import gdc_pkg::*;
  import gdc_symbol_pkg::*;
(
  input  logic          clk,
  input  logic          rst_n,
  input  loop_cfg_t     loop_cfg,
  gdc_stream_if.sink    samples,
  gdc_ctx_if.client     symbol_context,
  gdc_ctx_if.client     status,
  gdc_credit_if.engine  credit,
  gdc_record_if.source  records,
  gdc_event_if.source   events
);

  localparam int COUNT_W      = BUFFER_W + 1;
  localparam int ADDRESS_W    = ENGINE_SLOT_W + BUFFER_W;
  localparam int SAMPLE_W     = 2 * COND_W;
  localparam int DRAIN_W      = $clog2(DRAIN_VISITS);
  localparam int BEAT_W       = $clog2(SYM_CTX_BEATS);
  localparam int QUEUE_W      = $clog2(ENGINE_SLOTS);

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_WAIT,
    SLOT_RUN,
    SLOT_DRAIN,
    SLOT_FLUSH,
    SLOT_STORE
  } slot_phase_e;

  function automatic slot_t lowest(input logic [ENGINE_SLOTS-1:0] requests);
    slot_t choice;
    choice = '0;
    for (int slot = ENGINE_SLOTS - 1; slot >= 0; slot--) begin
      if (requests[slot]) begin
        choice = slot_t'(slot);
      end
    end
    return choice;
  endfunction

  // ===========================================================================
  // Slot bookkeeping
  // ===========================================================================

  slot_phase_e                phase [ENGINE_SLOTS];
  logic [ENGINE_SLOTS-1:0]    loaded;
  logic [ENGINE_SLOTS-1:0]    filled;
  logic [ENGINE_SLOTS-1:0]    init_pending;
  logic [COUNT_W-1:0]         written [ENGINE_SLOTS];
  logic [COUNT_W-1:0]         read_pointer [ENGINE_SLOTS];
  logic [DRAIN_W-1:0]         drain_count [ENGINE_SLOTS];
  logic [CHANNEL_W-1:0]       channel [ENGINE_SLOTS];
  logic [RATE_STEP_W-1:0]     rate_step [ENGINE_SLOTS];
  carrier_mode_t              mode [ENGINE_SLOTS];
  logic [ENGINE_SLOTS-1:0]    overload;
  logic [DROP_COUNT_W-1:0]    dropped [ENGINE_SLOTS];

  logic [ENGINE_SLOTS-1:0]    is_free;
  logic [ENGINE_SLOTS-1:0]    is_wait;
  logic [ENGINE_SLOTS-1:0]    is_flush;
  logic [ENGINE_SLOTS-1:0]    is_store;

  always_comb begin
    for (int slot = 0; slot < ENGINE_SLOTS; slot++) begin
      is_free[slot]  = (phase[slot] == SLOT_FREE);
      is_wait[slot]  = (phase[slot] == SLOT_WAIT);
      is_flush[slot] = (phase[slot] == SLOT_FLUSH);
      is_store[slot] = (phase[slot] == SLOT_STORE);
    end
  end

  // ===========================================================================
  // Sample buffer fill
  // ===========================================================================

  // verilator lint_off UNUSEDSIGNAL
  job_desc_t            descriptor;
  // verilator lint_on UNUSEDSIGNAL
  logic                 fill_first;
  slot_t                free_slot;
  slot_t                fill_slot;
  slot_t                write_slot;

  assign descriptor = job_desc_t'(samples.tag);
  assign fill_first = samples.valid && samples.first;
  assign free_slot  = lowest(is_free);
  assign write_slot = samples.first ? free_slot : fill_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_slot <= '0;
    end else if (fill_first) begin
      fill_slot <= free_slot;
    end
  end

  // ===========================================================================
  // Visit token
  // ===========================================================================

  logic [ENGINE_SLOTS-1:0] hold;
  slot_t                   visit_slot;
  logic                    visit_run;
  logic                    visit_read;
  logic                    visit_last;
  logic                    visit_drain_done;

  assign visit_run        = (phase[visit_slot] == SLOT_RUN);
  assign visit_read       = visit_run && !hold[visit_slot];
  assign visit_last       = visit_read && (read_pointer[visit_slot] == written[visit_slot] - 1'b1);
  assign visit_drain_done = (phase[visit_slot] == SLOT_DRAIN) &&
                            (drain_count[visit_slot] == DRAIN_W'(DRAIN_VISITS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      visit_slot <= '0;
    end else begin
      visit_slot <= visit_slot + 1'b1;
    end
  end

  logic [SAMPLE_W-1:0] buffer_data;

  gdc_ram_1r1w #(
    .DEPTH (ENGINE_SLOTS * ENGINE_BUF_DEPTH),
    .WIDTH (SAMPLE_W),
    .MACRO ("128x64")
  ) u_buffer (
    .clk           (clk),
    .write_enable  (samples.valid),
    .write_address ({write_slot, samples.index}),
    .write_data    ({samples.im, samples.re}),
    .read_enable   (visit_read),
    .read_address  (ADDRESS_W'({visit_slot, read_pointer[visit_slot][BUFFER_W-1:0]})),
    .read_data     (buffer_data)
  );

  // ===========================================================================
  // Context loads
  // ===========================================================================

  // Slots waiting for a context, in request order
  slot_t                  load_queue [ENGINE_SLOTS];
  logic [QUEUE_W:0]       load_head;
  logic [QUEUE_W:0]       load_tail;
  logic [QUEUE_W:0]       request_next;
  logic [CTX_BEAT_W-1:0]  staging [SYM_CTX_BEATS];
  logic                   load_complete;
  slot_t                  load_complete_slot;
  logic                   load_last_beat;

  assign load_last_beat = symbol_context.load_valid &&
                          (symbol_context.load_index == CTX_BEAT_INDEX_W'(SYM_CTX_BEATS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_head     <= '0;
      load_tail     <= '0;
      request_next  <= '0;
      load_complete <= 1'b0;
    end else begin
      if (symbol_context.load_req && symbol_context.store_ready) begin
        request_next <= request_next + 1'b1;
      end
      if (fill_first && !descriptor.restart) begin
        load_tail <= load_tail + 1'b1;
      end
      load_complete <= load_last_beat;
      if (load_last_beat) begin
        load_head <= load_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_first && !descriptor.restart) begin
      load_queue[load_tail[QUEUE_W-1:0]] <= free_slot;
    end
    if (symbol_context.load_valid) begin
      staging[symbol_context.load_index[BEAT_W-1:0]] <= symbol_context.load_data;
    end
    load_complete_slot <= load_queue[load_head[QUEUE_W-1:0]];
  end

  assign symbol_context.load_req     = (request_next != load_tail);
  assign symbol_context.load_channel = channel[load_queue[request_next[QUEUE_W-1:0]]];

  // ===========================================================================
  // Slot state load, from the context or restart values
  // ===========================================================================

  logic                     state_load;
  slot_t                    state_slot;
  logic                     init_grant;
  slot_t                    init_slot;
  logic signed [GAIN_W-1:0] load_gain;
  timing_state_t            load_timing;
  carrier_state_t           load_carrier;
  logic [DROP_COUNT_W-1:0]  load_dropped;

  // A restart yields for one clock to a completing context, which comes at
  // most once in eight clocks
  assign init_grant = !load_complete && (init_pending != '0);
  assign init_slot  = lowest(init_pending);
  assign state_load = load_complete || init_grant;
  assign state_slot = load_complete ? load_complete_slot : init_slot;

  always_comb begin
    load_gain    = '0;
    load_timing  = '0;
    load_carrier = '0;
    load_dropped = '0;
    if (load_complete) begin
      load_gain                   = staging[0][21:0];
      load_timing.eta             = staging[0][47:22];
      load_timing.hold            = staging[0][48];
      load_timing.parity          = staging[0][49];
      load_timing.sequence_number = staging[0][61:50];
      load_timing.restart_pending = staging[0][62];
      load_timing.nudge_down      = staging[0][63];
      load_timing.integral        = staging[1][21:0];
      load_timing.control         = staging[1][43:22];
      load_timing.skip_seen       = staging[1][44];
      load_timing.stuff_seen      = staging[1][45];
      load_dropped                = staging[1][61:46];
      load_timing.window[0]       = staging[2][35:0];
      load_carrier.phase          = staging[2][59:36];
      load_timing.window[1]       = staging[3][35:0];
      load_carrier.timing_lock    = staging[2][60];
      load_carrier.timing_dwell   = {staging[3][63:61], staging[2][63:61]};
      load_carrier.frequency      = staging[3][59:36];
      load_carrier.carrier_lock   = staging[3][60];
      load_timing.window[2]       = staging[4][35:0];
      load_carrier.previous.re    = staging[4][53:36];
      load_carrier.folded[7:0]    = staging[4][61:54];
      load_timing.window[3]       = staging[5][35:0];
      load_carrier.previous.im    = staging[5][53:36];
      load_carrier.folded[15:8]   = staging[5][61:54];
      load_timing.nudges          = {staging[5][63:62], staging[4][63:62]};
      load_timing.middle          = staging[6][35:0];
      load_carrier.lock_metric    = staging[6][51:36];
      load_carrier.dwell          = staging[6][57:52];
      load_carrier.acquire[11:8]  = staging[6][61:58];
      load_timing.previous        = staging[7][35:0];
      load_carrier.timing_metric  = staging[7][55:36];
      load_carrier.acquire[7:0]   = staging[7][63:56];
    end else begin
      load_timing.restart_pending = 1'b1;
      load_timing.nudges          = NUDGE_COUNT_W'(TIMING_NUDGES);
    end
  end

  // ===========================================================================
  // Loops
  // ===========================================================================

  logic                   step_1;
  logic                   read_1;
  slot_t                  slot_1;
  logic [RATE_STEP_W-1:0] rate_step_1;
  logic                   read_2;
  slot_t                  slot_2;
  logic                   read_3;
  slot_t                  slot_3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_1 <= 1'b0;
      read_1 <= 1'b0;
      read_2 <= 1'b0;
      read_3 <= 1'b0;
    end else begin
      step_1 <= visit_run;
      read_1 <= visit_read;
      read_2 <= read_1;
      read_3 <= read_2;
    end
  end

  always_ff @(posedge clk) begin
    slot_1      <= visit_slot;
    rate_step_1 <= rate_step[visit_slot];
    slot_2      <= slot_1;
    slot_3      <= slot_2;
  end

  agc_sample_t              scaled;
  logic                     symbol_valid;
  slot_t                    symbol_slot;
  agc_sample_t              symbol;
  agc_sample_t              symbol_middle;
  symbol_meta_t             symbol_meta;
  logic                     soft_valid;
  slot_t                    soft_slot;
  logic signed [SOFT_W-1:0] soft_i;
  logic signed [SOFT_W-1:0] soft_q;
  symbol_meta_t             soft_meta;
  logic                     soft_timing_lock;
  logic                     soft_carrier_lock;
  slot_t                    store_slot;
  logic signed [GAIN_W-1:0] store_gain;
  timing_state_t            store_timing;
  carrier_state_t           store_carrier;

  // Timing flag and metric of the interpolant's slot
  logic                              timing_flag;
  logic signed [TIMING_METRIC_W-1:0] timing_metric;

  gdc_agc u_agc (
    .clk          (clk),
    .rst_n        (rst_n),
    .reference    (loop_cfg.agc_reference),
    .shift        (loop_cfg.agc_shift),
    .sample_valid (read_3),
    .sample_slot  (slot_3),
    .sample       (cond_sample_t'(buffer_data)),
    .scaled       (scaled),
    .load_valid   (state_load),
    .load_slot    (state_slot),
    .load_gain    (load_gain),
    .store_slot   (store_slot),
    .store_gain   (store_gain)
  );

  gdc_timing u_timing (
    .clk           (clk),
    .rst_n         (rst_n),
    .kp_shift      (loop_cfg.timing_kp_shift),
    .ki_shift      (loop_cfg.timing_ki_shift),
    .step_valid    (step_1),
    .step_read     (read_1),
    .step_slot     (slot_1),
    .rate_step     (rate_step_1),
    .hold          (hold),
    .scaled        (scaled),
    .symbol_valid  (symbol_valid),
    .symbol_slot   (symbol_slot),
    .symbol        (symbol),
    .symbol_middle (symbol_middle),
    .symbol_meta   (symbol_meta),
    .timing_flag   (timing_flag),
    .timing_metric (timing_metric),
    .load_valid    (state_load),
    .load_slot     (state_slot),
    .load_state    (load_timing),
    .store_slot    (store_slot),
    .store_state   (store_timing)
  );

  gdc_carrier u_carrier (
    .clk               (clk),
    .rst_n             (rst_n),
    .kp_shift          (loop_cfg.pll_kp_shift),
    .ki_shift          (loop_cfg.pll_ki_shift),
    .fll_shift         (loop_cfg.fll_shift),
    .timing_threshold  (loop_cfg.timing_lock_threshold),
    .carrier_threshold (loop_cfg.carrier_lock_threshold),
    .symbol_valid      (symbol_valid),
    .symbol_slot       (symbol_slot),
    .symbol            (symbol),
    .symbol_middle     (symbol_middle),
    .symbol_mode       (mode[symbol_slot]),
    .symbol_meta       (symbol_meta),
    .timing_flag       (timing_flag),
    .timing_metric     (timing_metric),
    .soft_valid        (soft_valid),
    .soft_slot         (soft_slot),
    .soft_i            (soft_i),
    .soft_q            (soft_q),
    .soft_meta         (soft_meta),
    .soft_timing_lock  (soft_timing_lock),
    .soft_carrier_lock (soft_carrier_lock),
    .load_valid        (state_load),
    .load_slot         (state_slot),
    .load_state        (load_carrier),
    .store_slot        (store_slot),
    .store_state       (store_carrier)
  );

  // ===========================================================================
  // Records
  // ===========================================================================

  // Each slot holds back its latest record until the next one or the job's
  // end, because job_end must ride on the last record
  record_t                 held [ENGINE_SLOTS];
  logic [ENGINE_SLOTS-1:0] held_valid;
  record_t                 fresh;
  logic                    flush_grant;
  slot_t                   flush_slot;
  slot_t                   output_slot;

  always_comb begin
    fresh                    = '0;
    fresh.channel            = CHANNEL_FIELD_W'(channel[soft_slot]);
    fresh.sequence_number    = soft_meta.sequence_number;
    fresh.flags.restart      = soft_meta.restart;
    fresh.flags.skip         = soft_meta.skip;
    fresh.flags.stuff        = soft_meta.stuff;
    fresh.flags.overload     = overload[soft_slot];
    fresh.flags.timing_lock  = soft_timing_lock;
    fresh.flags.carrier_lock = soft_carrier_lock;
    fresh.soft_i             = soft_i;
    fresh.soft_q             = soft_q;
  end

  assign flush_grant = !soft_valid && (is_flush != '0);
  assign flush_slot  = lowest(is_flush);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid      <= '0;
      records.valid   <= 1'b0;
      records.job_end <= 1'b0;
    end else begin
      records.valid   <= 1'b0;
      records.job_end <= 1'b0;
      if (soft_valid) begin
        records.valid         <= held_valid[soft_slot];
        held_valid[soft_slot] <= 1'b1;
      end else if (flush_grant) begin
        records.valid          <= held_valid[flush_slot];
        records.job_end        <= held_valid[flush_slot];
        held_valid[flush_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (soft_valid) begin
      records.record  <= held[soft_slot];
      held[soft_slot] <= fresh;
      output_slot     <= soft_slot;
    end else begin
      records.record  <= held[flush_slot];
      output_slot     <= flush_slot;
    end
  end

  // ===========================================================================
  // Context and status stores
  // ===========================================================================

  logic                  store_active;
  logic [BEAT_W:0]       store_beat;
  logic                  store_context_done;
  logic                  store_status_done;
  logic [CTX_BEAT_W-1:0] store_data;
  logic [STATUS_W-1:0]   status_data;

  assign store_context_done = store_active && (store_beat == (BEAT_W + 1)'(SYM_CTX_BEATS));
  assign store_status_done  = store_context_done && status.store_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_active <= 1'b0;
      store_slot   <= '0;
      store_beat   <= '0;
      credit.valid <= 1'b0;
    end else begin
      credit.valid <= store_status_done;
      if (!store_active) begin
        if (is_store != '0) begin
          store_active <= 1'b1;
          store_slot   <= lowest(is_store);
          store_beat   <= '0;
        end
      end else if (store_status_done) begin
        store_active <= 1'b0;
      end else if (!store_context_done && symbol_context.store_ready) begin
        store_beat <= store_beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    credit.channel <= channel[store_slot];
  end

  always_comb begin
    store_data = '0;
    case (store_beat[BEAT_W-1:0])
      BEAT_W'(0): store_data = {store_timing.nudge_down, store_timing.restart_pending,
                                store_timing.sequence_number, store_timing.parity,
                                store_timing.hold, store_timing.eta, store_gain};
      BEAT_W'(1): store_data = {2'b00, dropped[store_slot], store_timing.stuff_seen,
                                store_timing.skip_seen, store_timing.control,
                                store_timing.integral};
      BEAT_W'(2): store_data = {store_carrier.timing_dwell[2:0], store_carrier.timing_lock,
                                store_carrier.phase, store_timing.window[0]};
      BEAT_W'(3): store_data = {store_carrier.timing_dwell[5:3], store_carrier.carrier_lock,
                                store_carrier.frequency, store_timing.window[1]};
      BEAT_W'(4): store_data = {store_timing.nudges[1:0], store_carrier.folded[7:0],
                                store_carrier.previous.re, store_timing.window[2]};
      BEAT_W'(5): store_data = {store_timing.nudges[3:2], store_carrier.folded[15:8],
                                store_carrier.previous.im, store_timing.window[3]};
      BEAT_W'(6): store_data = {2'b00, store_carrier.acquire[11:8], store_carrier.dwell,
                                store_carrier.lock_metric, store_timing.middle};
      default:    store_data = {store_carrier.acquire[7:0], store_carrier.timing_metric,
                                store_timing.previous};
    endcase
  end

  assign status_data = {dropped[store_slot],
                        store_carrier.frequency[CARRIER_W-1 -: 16],
                        16'(store_gain >>> 8),
                        14'h0000,
                        store_carrier.carrier_lock,
                        store_carrier.timing_lock};

  assign symbol_context.store_valid   = store_active && !store_context_done;
  assign symbol_context.store_channel = channel[store_slot];
  assign symbol_context.store_index   = CTX_BEAT_INDEX_W'(store_beat);
  assign symbol_context.store_data    = store_data;

  assign status.load_req      = 1'b0;
  assign status.load_channel  = '0;
  assign status.store_valid   = store_context_done;
  assign status.store_channel = channel[store_slot];
  assign status.store_index   = '0;
  assign status.store_data    = status_data;

  // ===========================================================================
  // Lock-change events
  // ===========================================================================

  // The flags of the loaded context, or 0 for a restart, are compared with the
  // stored ones. Stores are at least nine clocks apart, so the two events of
  // one store always leave before the next.
  logic [1:0]           start_lock [ENGINE_SLOTS];
  logic [1:0]           end_lock;
  logic [1:0]           lock_pending;
  logic [1:0]           lock_value;
  logic [CHANNEL_W-1:0] lock_channel;
  logic                 lock_carrier;

  assign end_lock = {store_carrier.carrier_lock, store_carrier.timing_lock};

  always_ff @(posedge clk) begin
    if (state_load) begin
      start_lock[state_slot] <= {load_carrier.carrier_lock, load_carrier.timing_lock};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_pending <= '0;
    end else if (store_status_done) begin
      lock_pending <= end_lock ^ start_lock[store_slot];
    end else if (lock_pending[0]) begin
      lock_pending[0] <= 1'b0;
    end else begin
      lock_pending[1] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (store_status_done) begin
      lock_value   <= end_lock;
      lock_channel <= channel[store_slot];
    end
  end

  assign lock_carrier        = !lock_pending[0];
  assign events.valid        = |lock_pending;
  assign events.entry.kind   = EVENT_LOCK_CHANGE;
  assign events.entry.info   = {14'd0, lock_value[lock_carrier], lock_carrier, 1'b0,
                                CHANNEL_FIELD_W'(lock_channel)};

  // ===========================================================================
  // Slot phases and per-slot counters
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < ENGINE_SLOTS; slot++) begin
        phase[slot] <= SLOT_FREE;
      end
      loaded       <= '0;
      filled       <= '0;
      init_pending <= '0;
    end else begin
      for (int slot = 0; slot < ENGINE_SLOTS; slot++) begin
        case (phase[slot])
          SLOT_FREE: begin
            if (fill_first && (free_slot == slot_t'(slot))) begin
              phase[slot]        <= SLOT_WAIT;
              loaded[slot]       <= 1'b0;
              filled[slot]       <= samples.last;
              init_pending[slot] <= descriptor.restart;
            end
          end
          SLOT_WAIT: begin
            if (samples.valid && samples.last && (write_slot == slot_t'(slot))) begin
              filled[slot] <= 1'b1;
            end
            if (state_load && (state_slot == slot_t'(slot))) begin
              loaded[slot]       <= 1'b1;
              init_pending[slot] <= 1'b0;
            end
            if (loaded[slot] && filled[slot]) begin
              phase[slot] <= SLOT_RUN;
            end
          end
          SLOT_RUN: begin
            if (visit_last && (visit_slot == slot_t'(slot))) begin
              phase[slot] <= SLOT_DRAIN;
            end
          end
          SLOT_DRAIN: begin
            if (visit_drain_done && (visit_slot == slot_t'(slot))) begin
              phase[slot] <= SLOT_FLUSH;
            end
          end
          SLOT_FLUSH: begin
            if (flush_grant && (flush_slot == slot_t'(slot))) begin
              phase[slot] <= SLOT_STORE;
            end
          end
          default: begin
            if (store_status_done && (store_slot == slot_t'(slot))) begin
              phase[slot] <= SLOT_FREE;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < ENGINE_SLOTS; slot++) begin
      if (fill_first && is_free[slot] && (free_slot == slot_t'(slot))) begin
        channel[slot]      <= descriptor.channel;
        rate_step[slot]    <= descriptor.rate_step;
        mode[slot]         <= carrier_mode(descriptor.mod);
        overload[slot]     <= descriptor.overload;
        written[slot]      <= COUNT_W'(1);
        read_pointer[slot] <= '0;
      end else if (samples.valid && (write_slot == slot_t'(slot))) begin
        written[slot] <= written[slot] + 1'b1;
      end
      if (visit_read && (visit_slot == slot_t'(slot))) begin
        read_pointer[slot] <= read_pointer[slot] + 1'b1;
      end
      if (visit_last && (visit_slot == slot_t'(slot))) begin
        drain_count[slot] <= '0;
      end else if ((phase[slot] == SLOT_DRAIN) && (visit_slot == slot_t'(slot))) begin
        drain_count[slot] <= drain_count[slot] + 1'b1;
      end
      if (state_load && (state_slot == slot_t'(slot))) begin
        dropped[slot] <= load_dropped;
      end else if (records.valid && records.dropped && (output_slot == slot_t'(slot)) &&
                   (dropped[slot] != '1)) begin
        dropped[slot] <= dropped[slot] + 1'b1;
      end
    end
  end

endmodule
