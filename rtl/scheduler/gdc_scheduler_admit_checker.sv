// =============================================================================
// gdc_scheduler_admit_checker.sv : load check invariants
// =============================================================================

module gdc_scheduler_admit_checker
  import gdc_pkg::*;
#(
  parameter int POOL   = SPEC_POOL,
  parameter int TIME_W = 24
) (
  input logic              clk,
  input logic              rst_n,
  input logic              start,
  input logic              done,
  input logic              idle,
  input logic              stepping,
  input logic              clamping,
  input logic [TIME_W-1:0] release_time [POOL],
  input logic [TIME_W-1:0] carried      [POOL],
  input logic [TIME_W-1:0] engine_free,
  input logic [TIME_W-1:0] claim_time,
  input logic [TIME_W-1:0] ready_time
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  localparam int DURATION = 4 * SLOTS + 16;
  localparam int AGE_W    = $clog2(DURATION + 2);

  // ===========================================================================
  // Model state
  // ===========================================================================

  logic             release_sorted;
  logic             carried_sorted;
  logic             carried_changed;
  logic [AGE_W-1:0] age;

  always_comb begin
    release_sorted  = 1'b1;
    carried_sorted  = 1'b1;
    for (int index = 0; index < POOL - 1; index++) begin
      release_sorted = release_sorted && (release_time[index] <= release_time[index+1]);
      carried_sorted = carried_sorted && (carried[index] <= carried[index+1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (idle) begin
      age <= '0;
    end else if (age != '1) begin
      age <= age + 1'b1;
    end
  end

  logic [TIME_W-1:0] carried_seen [POOL];

  always_ff @(posedge clk) begin
    carried_seen <= carried;
  end

  always_comb begin
    carried_changed = 1'b0;
    for (int index = 0; index < POOL; index++) begin
      carried_changed = carried_changed || (carried[index] != carried_seen[index]);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_admit_start_idle: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    start |-> idle);

  a_admit_release_order: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    release_sorted);

  a_admit_carried_order: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    carried_sorted);

  a_admit_engine_after_release: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    engine_free >= release_time[POOL-1]);

  a_admit_no_wrap: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    !engine_free[TIME_W-1] && !release_time[POOL-1][TIME_W-1]);

  a_admit_slot_times: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    stepping |-> ready_time - claim_time == TIME_W'(ADMIT_READY_CLOCKS - ADMIT_CLAIM_CLOCKS));

  a_admit_carried_at_clamp: assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    carried_changed |-> $past(clamping));

  a_admit_duration: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    age <= AGE_W'(DURATION));

  a_admit_done_pulse: assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    done |=> !done);

endmodule
