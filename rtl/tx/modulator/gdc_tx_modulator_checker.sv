// =============================================================================
// gdc_tx_modulator_checker.sv : transmit modulator assertions
// =============================================================================

module gdc_tx_modulator_checker
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input logic                         clk,
  input logic                         rst_n,

  input logic                         fetch_valid,
  input logic                         fetch_ready,
  input tx_job_desc_t                 fetch_desc,

  input logic                         out_valid,
  input logic [6:0]                   out_index,
  input logic                         out_first,
  input logic                         out_last,
  input logic signed [TX_MOD_W-1:0]   out_re,
  input logic signed [TX_MOD_W-1:0]   out_im,

  input logic                         retire_valid,
  input logic [TX_QUEUE_BLOCK_W:0]    retire_advance,

  input logic                         event_valid,
  input event_t                       event_entry,
  input logic                         underrun_valid,
  input logic [$clog2(TX_JOB_SAMPLES+1)-1:0] underrun_symbols,

  input logic                         pulse_req,
  input logic                         pulse_done,
  input logic                         pulse_error,

  input logic                         accept,
  input logic                         context_write,
  input logic                         shaper_start,
  input logic                         shaper_ready
);

  localparam int ACCESS_CLOCKS_MAX = 8;
  localparam int EVENTS_MAX        = 3;
  localparam int JOB_CLOCKS        = TX_JOB_SAMPLES * TX_PULSE_SPAN / TX_MOD_LANES;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!$sampled(rst_n));

  // ===========================================================================
  // Reset
  // ===========================================================================

  // An assertion that looks a clock back is disabled in the first clock after
  // reset, whose past still holds the state from before the reset edge. The
  // register is read through $sampled, because a four-state simulator reads a
  // disable condition after the clock's own updates.
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  // ===========================================================================
  // Job intake
  // ===========================================================================

  a_fetch_held : assert property (disable iff (!$sampled(rst_n && reset_done))
    fetch_valid && !fetch_ready |=> fetch_valid && $stable(fetch_desc));

  // The context port serves the job's read and its write in different clocks
  a_context_port : assert property (!(accept && context_write));

  // ===========================================================================
  // Shaper issue
  // ===========================================================================

  int unsigned start_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_age <= JOB_CLOCKS;
    end else if (shaper_start) begin
      start_age <= 1;
    end else if (start_age < JOB_CLOCKS) begin
      start_age <= start_age + 1;
    end
  end

  a_shaper_ready : assert property (shaper_start |-> shaper_ready);

  a_shaper_spacing : assert property (shaper_start |-> (start_age >= JOB_CLOCKS));

  // ===========================================================================
  // Job block
  // ===========================================================================

  a_out_first_index : assert property (out_valid |-> (out_first == (out_index == 7'd0)));

  a_out_last_index : assert property (out_valid |-> (out_last == (out_index == 7'd127)));

  a_out_consecutive : assert property (disable iff (!$sampled(rst_n && reset_done))
    out_valid && !out_last |=> out_valid && (out_index == $past(out_index) + 7'd1));

  a_out_starts_at_zero : assert property (disable iff (!$sampled(rst_n && reset_done))
    out_valid && out_last |=> !out_valid || out_first);

  a_out_zero_outside : assert property (
    out_valid && ((out_index < 7'(TX_JOB_FIRST)) || (out_index >= 7'(TX_JOB_FIRST + TX_JOB_SAMPLES)))
    |-> (out_re == '0) && (out_im == '0));

  // ===========================================================================
  // Retire report and events
  // ===========================================================================

  a_retire_after_write : assert property (disable iff (!$sampled(rst_n && reset_done))
    retire_valid |-> $past(context_write));

  a_retire_pulse : assert property (disable iff (!$sampled(rst_n && reset_done))
    retire_valid |=> !retire_valid);

  a_retire_advance : assert property (
    retire_valid |-> (retire_advance <= (TX_QUEUE_BLOCK_W + 1)'(TX_FETCH_BLOCKS)));

  a_underrun_with_retire : assert property (
    underrun_valid |-> retire_valid && (underrun_symbols != '0));

  a_event_kind : assert property (
    event_valid |-> (4'(event_entry.kind) == TX_EVENT_BURST_START)
                    || (4'(event_entry.kind) == TX_EVENT_UNDERRUN)
                    || (4'(event_entry.kind) == TX_EVENT_BURST_END));

  a_event_info : assert property (
    event_valid |-> (event_entry.info[15:CHANNEL_FIELD_W] == '0) && (event_entry.info[27:24] == '0)
                    && ((4'(event_entry.kind) != TX_EVENT_UNDERRUN) || (event_entry.info[23:16] == '0)));

  // A job posts at most three events, on consecutive clocks
  int unsigned event_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_run <= 0;
    end else begin
      event_run <= event_valid ? event_run + 1 : 0;
    end
  end

  a_event_count : assert property (event_valid |-> (event_run < EVENTS_MAX));

  a_event_order : assert property (disable iff (!$sampled(rst_n && reset_done))
    event_valid && $past(event_valid) |-> (4'(event_entry.kind) > 4'($past(event_entry.kind))));

  // ===========================================================================
  // Pulse access
  // ===========================================================================

  int unsigned access_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_age <= 0;
    end else if (pulse_req && !pulse_done) begin
      access_age <= access_age + 1;
    end else begin
      access_age <= 0;
    end
  end

  a_access_done_requested : assert property (pulse_done |-> pulse_req);

  a_access_done_pulse : assert property (disable iff (!$sampled(rst_n && reset_done))
    pulse_done |=> !pulse_done);

  a_access_no_error : assert property (pulse_done |-> !pulse_error);

  a_access_bounded : assert property (access_age <= ACCESS_CLOCKS_MAX);

endmodule
