// =============================================================================
// gdc_spectrum_select_checker.sv : spectrum pool and descriptor assertions
// =============================================================================

module gdc_spectrum_select_checker
  import gdc_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,

  input logic [SPEC_POOL-1:0]  buffer_write,
  input logic [SPEC_POOL-1:0]  buffer_read,
  input logic                  complete,
  input logic [SPEC_BUF_W-1:0] complete_buffer,
  input logic                  overrun,
  input logic                  release_valid,
  input logic [SPEC_BUF_W-1:0] release_buffer,

  input logic                  job_valid,
  input logic                  job_ready,
  input job_desc_t             job_desc,

  input logic                  profile_req,
  input logic                  profile_done
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  // A read waits out the current window, takes one free clock and returns
  // after the RAM latency
  localparam int ACCESS_CLOCKS_MAX = PROFILE_BINS + RAM_READ_LATENCY + 2;
  localparam int ACCESS_COUNT_W    = $clog2(ACCESS_CLOCKS_MAX + 2);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!$sampled(rst_n));

  // ===========================================================================
  // Ownership seen at the pool interface
  // ===========================================================================

  logic [SPEC_POOL-1:0] held;
  logic [SPEC_POOL-1:0] released;

  always_comb begin
    released = '0;
    if (release_valid) begin
      released[release_buffer] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int buffer = 0; buffer < SPEC_POOL; buffer++) begin
        if (complete && (complete_buffer == SPEC_BUF_W'(buffer))) begin
          held[buffer] <= 1'b1;
        end else if (released[buffer]) begin
          held[buffer] <= 1'b0;
        end
      end
    end
  end

  a_read_complete_only : assert property ((buffer_read & ~held) == '0);

  a_no_write_when_held : assert property ((buffer_write & held & ~released) == '0);

  a_release_held_only : assert property (release_valid |-> held[release_buffer]);

  a_complete_not_held : assert property (complete |-> !held[complete_buffer]);

  a_one_write : assert property ($onehot0(buffer_write));

  a_one_read : assert property ($onehot0(buffer_read));

  // ===========================================================================
  // Descriptor handshake
  // ===========================================================================

  a_desc_held : assert property (disable iff (!$sampled(rst_n && reset_done))
    job_valid && !job_ready |=> job_valid && $stable(job_desc));

  // ===========================================================================
  // Profile access
  // ===========================================================================

  logic [ACCESS_COUNT_W-1:0] access_clocks;

  always_ff @(posedge clk) begin
    if (!rst_n || !profile_req || profile_done) begin
      access_clocks <= '0;
    end else if (access_clocks <= ACCESS_COUNT_W'(ACCESS_CLOCKS_MAX)) begin
      access_clocks <= access_clocks + 1'b1;
    end
  end

  a_profile_req_held : assert property (disable iff (!$sampled(rst_n && reset_done))
    profile_req && !profile_done |=> profile_req);

  a_profile_done_pulse : assert property (disable iff (!$sampled(rst_n && reset_done))
    profile_done |=> !profile_done);

  a_profile_done_on_req : assert property (profile_done |-> profile_req);

  a_profile_bound : assert property (
    profile_req |-> (access_clocks <= ACCESS_COUNT_W'(ACCESS_CLOCKS_MAX)));

  // ===========================================================================
  // Corner cases
  // ===========================================================================

  logic accepted;

  assign accepted = job_valid && job_ready;

  c_odd_shift_odd_frame : cover property (accepted && job_desc.bin_offset[0] && job_desc.frame[0]);

  c_wrap_past_bin_0 : cover property (
    accepted && !job_desc.bin_offset[BIN_OFFSET_W-1]
    && (job_desc.bin_offset < BIN_OFFSET_W'(PROFILE_BINS / 2)));

  c_wrap_past_bin_1023 : cover property (
    accepted && job_desc.bin_offset[BIN_OFFSET_W-1]
    && (job_desc.bin_offset >= -BIN_OFFSET_W'(PROFILE_BINS / 2)));

  c_pool_overrun : cover property (overrun);

  c_access_held_off : cover property (
    profile_done && (access_clocks > ACCESS_COUNT_W'(PROFILE_BINS / 2)));

endmodule
