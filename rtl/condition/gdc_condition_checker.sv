// =============================================================================
// gdc_condition_checker.sv : conditioning unit assertions
// =============================================================================

module gdc_condition_checker
  import gdc_pkg::*;
(
  input logic                        clk,
  input logic                        rst_n,

  input logic                        mf_valid,
  input logic [6:0]                  mf_index,
  input logic                        mf_first,
  input logic                        mf_last,

  input logic                        load_req,
  input logic                        load_valid,
  input logic [CTX_BEAT_INDEX_W-1:0] load_index,
  input logic                        store_valid,
  input logic                        store_ready,
  input logic [CTX_BEAT_INDEX_W-1:0] store_index,
  input logic [CHANNEL_W-1:0]        store_channel,
  input logic [CTX_BEAT_W-1:0]       store_data,
  input logic                        job_end,
  input logic                        store_pending,
  input logic                        job_start,
  input logic                        pipeline_busy,

  input logic                        out_valid,
  input logic [5:0]                  out_index,
  input logic                        out_first
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!$sampled(rst_n));

  // ===========================================================================
  // Matched-filter stream
  // ===========================================================================

  a_mf_first_index : assert property (mf_valid |-> (mf_first == (mf_index == 7'd0)));

  a_mf_last_index : assert property (mf_valid |-> (mf_last == (mf_index == 7'd127)));

  a_mf_consecutive : assert property (disable iff (!$sampled(rst_n && reset_done))
    mf_valid && !mf_last |=> mf_valid && (mf_index == $past(mf_index) + 7'd1));

  // A job must start with sample 0
  logic mf_inside;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mf_inside <= 1'b0;
    end else if (mf_valid) begin
      mf_inside <= !mf_last;
    end
  end

  a_mf_job_starts_at_zero : assert property (mf_valid && !mf_first |-> mf_inside);

  // ===========================================================================
  // Context load
  // ===========================================================================

  // Beats of a load, in order and within the latency bound
  int unsigned load_expected;
  int unsigned load_age;
  logic        load_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_open     <= 1'b0;
      load_expected <= 0;
      load_age      <= 0;
    end else if (load_req) begin
      load_open     <= 1'b1;
      load_expected <= 0;
      load_age      <= 1;
    end else if (load_open) begin
      load_age <= load_age + 1;
      if (load_valid) begin
        load_expected <= load_expected + 1;
        load_open     <= (load_expected != COND_CTX_BEATS - 1);
      end
    end
  end

  a_load_beat_expected : assert property (load_valid |-> load_open && !load_req);

  a_load_beat_order : assert property (load_valid |-> (load_index == CTX_BEAT_INDEX_W'(load_expected)));

  a_load_beat_latency : assert property (
    load_open |-> (load_age <= COND_LOAD_LATENCY_MAX + load_expected));

  a_load_not_overlapped : assert property (load_req |-> !load_open);

  // ===========================================================================
  // Context store
  // ===========================================================================

  a_store_held : assert property (disable iff (!$sampled(rst_n && reset_done))
    store_valid && !store_ready |=> store_valid && $stable(store_index) && $stable(store_channel)
                                    && $stable(store_data));

  a_store_drained : assert property (
    job_end |-> !store_pending
                || (store_ready && (store_index == CTX_BEAT_INDEX_W'(COND_CTX_BEATS - 1))));

  // ===========================================================================
  // Job overlap
  // ===========================================================================

  // The working state serves one job at a time, so the previous job must be out
  a_previous_job_drained : assert property (job_start |-> !pipeline_busy);

  // ===========================================================================
  // Output stream
  // ===========================================================================

  a_out_first_index : assert property (out_valid |-> (out_first == (out_index == 6'd0)));

endmodule
