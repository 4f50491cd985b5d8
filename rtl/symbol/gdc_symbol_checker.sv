// =============================================================================
// gdc_symbol_checker.sv : symbol engine handshake and slot assertions
// =============================================================================

module gdc_symbol_checker
  import gdc_pkg::*;
  import gdc_symbol_pkg::*;
(
  input logic                        clk,
  input logic                        rst_n,

  // Boundary
  input logic                        sample_valid,
  input logic                        sample_first,
  input logic                        sample_last,
  input logic [BUFFER_W-1:0]         sample_index,
  input logic                        load_req,
  input logic                        load_valid,
  input logic [CTX_BEAT_INDEX_W-1:0] load_index,
  input logic                        context_store_valid,
  input logic                        context_store_ready,
  input logic [CTX_BEAT_INDEX_W-1:0] context_store_index,
  input logic                        status_store_valid,
  input logic                        status_store_ready,
  input logic                        credit_valid,
  input logic                        record_valid,
  input logic                        record_reserved,
  input logic [1:0]                  record_flags_reserved,
  input logic                        record_timing_lock,
  input logic                        record_carrier_lock,
  input logic                        record_restart,
  input logic [15:0]                 timing_threshold,
  input logic [15:0]                 carrier_threshold,

  // Symbol-rate loops
  input logic                        symbol_valid,
  input slot_t                       symbol_slot,
  input logic                        soft_valid,
  input slot_t                       soft_slot,

  // Carrier loop writes
  input logic                        frequency_write,
  input fold_order_t                 frequency_order,
  input logic signed [CARRIER_W-1:0] frequency_value,
  input logic                        fll_stage_valid,
  input logic                        fll_stage_locked,
  input logic signed [CARRIER_W-1:0] fll_term,

  // Timing NCO decision
  input logic                        nco_step,
  input logic                        nco_interpolate,
  input logic                        nco_stuff,
  input logic signed [ETA_W:0]       nco_step_size,

  // AGC visits and gain updates
  input logic                        agc_sample_valid,
  input slot_t                       agc_sample_slot,
  input logic                        gain_update,
  input slot_t                       gain_update_slot,

  // Slot bookkeeping
  input logic [ENGINE_SLOTS-1:0]     is_free,
  input logic [ENGINE_SLOTS-1:0]     is_wait,
  input logic [ENGINE_SLOTS-1:0]     is_store,
  input logic                        fill_first,
  input logic                        state_load,
  input slot_t                       state_slot,
  input slot_t                       store_slot,
  input logic                        store_active
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  // ===========================================================================
  // Sample stream
  // ===========================================================================

  logic                in_job;
  logic [BUFFER_W-1:0] next_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_job     <= 1'b0;
      next_index <= '0;
    end else if (sample_valid) begin
      in_job     <= !sample_last;
      next_index <= sample_index + 1'b1;
    end
  end

  a_free_slot: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    fill_first |-> (is_free != '0));

  a_first_opens_job: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    sample_valid |-> (sample_first == !in_job));

  a_index_order: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    sample_valid && !sample_first |-> (sample_index == next_index));

  a_first_index: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    sample_valid && sample_first |-> (sample_index == '0));

  // ===========================================================================
  // Context port
  // ===========================================================================

  int loads_open;
  logic [CTX_BEAT_INDEX_W-1:0] beat_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loads_open    <= 0;
      beat_expected <= '0;
    end else begin
      loads_open <= loads_open + int'(load_req && context_store_ready)
                    - int'(load_valid && (load_index == CTX_BEAT_INDEX_W'(SYM_CTX_BEATS - 1)));
      if (load_valid) begin
        beat_expected <= (load_index == CTX_BEAT_INDEX_W'(SYM_CTX_BEATS - 1)) ? '0 :
                         load_index + 1'b1;
      end
    end
  end

  a_load_requested: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    load_valid |-> (loads_open > 0) || (load_req && context_store_ready));

  a_load_order: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    load_valid |-> (load_index == beat_expected));

  a_load_into_waiting_slot: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    state_load |-> is_wait[state_slot]);

  a_store_from_stored_slot: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    store_active |-> is_store[store_slot]);

  a_store_held: assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    context_store_valid && !context_store_ready |=> context_store_valid &&
    (context_store_index == $past(context_store_index)));

  a_status_held: assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    status_store_valid && !status_store_ready |=> status_store_valid);

  a_credit_after_status: assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    credit_valid |-> $past(status_store_valid && status_store_ready));

  // ===========================================================================
  // Records
  // ===========================================================================

  a_record_reserved: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    record_valid |-> !record_reserved && (record_flags_reserved == '0));

  // A restart clears both flags, and the first record carries them cleared
  a_restart_unlocked: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    record_valid && record_restart |-> !record_timing_lock && !record_carrier_lock);

  a_timing_lock_off: assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    record_valid && $stable(timing_threshold) && (timing_threshold == '0) |->
    !record_timing_lock);

  a_carrier_lock_off: assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    record_valid && $stable(carrier_threshold) && (carrier_threshold == '0) |->
    !record_carrier_lock);

  // ===========================================================================
  // Symbol-rate loop spacing
  // ===========================================================================

  // The carrier loop, the differential product and the lock metrics write
  // back up to 21 clocks after the interpolant, so two on-time interpolants
  // of one slot must be two visits apart
  localparam int SYMBOL_SPACING = 2 * ENGINE_SLOTS;

  int unsigned symbol_clock [ENGINE_SLOTS];
  logic [ENGINE_SLOTS-1:0] symbol_seen;
  int unsigned clock_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clock_count <= 0;
      symbol_seen <= '0;
    end else begin
      clock_count <= clock_count + 1;
      if (symbol_valid) begin
        symbol_clock[symbol_slot] <= clock_count;
        symbol_seen[symbol_slot]  <= 1'b1;
      end
    end
  end

  a_symbol_spacing: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    symbol_valid && symbol_seen[symbol_slot] |->
    (clock_count - symbol_clock[symbol_slot] >= SYMBOL_SPACING));

  // Soft symbols leave the carrier loop in interpolant order, fourteen
  // clocks after the interpolant
  localparam int SOFT_DELAY = 14;

  logic  symbol_line_valid [SOFT_DELAY];
  slot_t symbol_line_slot [SOFT_DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < SOFT_DELAY; stage++) begin
        symbol_line_valid[stage] <= 1'b0;
      end
    end else begin
      symbol_line_valid[0] <= symbol_valid;
      for (int stage = 1; stage < SOFT_DELAY; stage++) begin
        symbol_line_valid[stage] <= symbol_line_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    symbol_line_slot[0] <= symbol_slot;
    for (int stage = 1; stage < SOFT_DELAY; stage++) begin
      symbol_line_slot[stage] <= symbol_line_slot[stage-1];
    end
  end

  a_soft_follows_symbol: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    soft_valid == symbol_line_valid[SOFT_DELAY-1]);

  a_soft_slot: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    soft_valid |-> (soft_slot == symbol_line_slot[SOFT_DELAY-1]));

  // ===========================================================================
  // AGC gain updates
  // ===========================================================================

  // Every gain update closes the AGC pipeline of one sample visit eight clocks
  // earlier and writes the gain of that visit's slot. An update with no visit
  // behind it writes a gain that no sample produced.
  localparam int GAIN_UPDATE_DELAY = 8;

  logic  visit_line_valid [GAIN_UPDATE_DELAY];
  slot_t visit_line_slot [GAIN_UPDATE_DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < GAIN_UPDATE_DELAY; stage++) begin
        visit_line_valid[stage] <= 1'b0;
      end
    end else begin
      visit_line_valid[0] <= agc_sample_valid;
      for (int stage = 1; stage < GAIN_UPDATE_DELAY; stage++) begin
        visit_line_valid[stage] <= visit_line_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    visit_line_slot[0] <= agc_sample_slot;
    for (int stage = 1; stage < GAIN_UPDATE_DELAY; stage++) begin
      visit_line_slot[stage] <= visit_line_slot[stage-1];
    end
  end

  a_gain_update_from_visit: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    gain_update == visit_line_valid[GAIN_UPDATE_DELAY-1]);

  a_gain_update_slot: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    gain_update |-> (gain_update_slot == visit_line_slot[GAIN_UPDATE_DELAY-1]));

  // ===========================================================================
  // Carrier loop
  // ===========================================================================

  // The loop frequency stays within half the point spacing per symbol
  a_frequency_range: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    frequency_write |->
    (frequency_value < (CARRIER_W'(1) <<< (CARRIER_W - 1 - int'(frequency_order)))) &&
    (frequency_value >= -(CARRIER_W'(1) <<< (CARRIER_W - 1 - int'(frequency_order)))));

  a_fll_off_in_tracking: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    fll_stage_valid && fll_stage_locked |-> (fll_term == '0));

  // ===========================================================================
  // Skips and stuffs at the rate-offset limit
  // ===========================================================================

  // Near two samples per symbol a skip or a stuff comes only from a rate
  // offset, and the limit is 200 ppm of the unit step. The step size holds
  // the timing-loop output as well as rate_step, so an offset carried by the
  // samples counts as much as one in rate_step.
  localparam int                    NCO_ONE      = 1 << 24;
  localparam int                    OFFSET_LIMIT = NCO_ONE / 5000;
  localparam logic signed [ETA_W:0] SKIP_HIGH    = (ETA_W + 1)'(NCO_ONE - OFFSET_LIMIT);
  localparam logic signed [ETA_W:0] SKIP_LOW     = (ETA_W + 1)'(NCO_ONE / 4 * 3);
  localparam logic signed [ETA_W:0] STUFF_LOW    = (ETA_W + 1)'(NCO_ONE + OFFSET_LIMIT);

  // The decision comes one clock after its step size
  logic signed [ETA_W:0] decision_step_size;

  always_ff @(posedge clk) begin
    decision_step_size <= nco_step_size;
  end

  c_farrow_skip_limit: cover property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    nco_step && !nco_interpolate
    && (decision_step_size <= SKIP_HIGH) && (decision_step_size > SKIP_LOW));

  c_farrow_stuff_limit: cover property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    nco_step && nco_stuff && (decision_step_size >= STUFF_LOW));

endmodule
