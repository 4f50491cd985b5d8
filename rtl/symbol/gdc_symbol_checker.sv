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

  a_store_held: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    context_store_valid && !context_store_ready |=> context_store_valid &&
    (context_store_index == $past(context_store_index)));

  a_status_held: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    status_store_valid && !status_store_ready |=> status_store_valid);

  a_credit_after_status: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    credit_valid |-> $past(status_store_valid && status_store_ready));

  // ===========================================================================
  // Records
  // ===========================================================================

  a_record_reserved: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    record_valid |-> !record_reserved && (record_flags_reserved == '0) &&
                     !record_timing_lock && !record_carrier_lock);

endmodule
