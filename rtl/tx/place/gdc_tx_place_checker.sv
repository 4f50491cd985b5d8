// =============================================================================
// gdc_tx_place_checker.sv : placement pipeline and pool assertions
// =============================================================================

module gdc_tx_place_checker
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input logic                     clk,
  input logic                     rst_n,

  input logic                     in_valid,
  input logic                     in_first,
  input logic                     in_last,
  input logic [6:0]               in_bin,
  input logic                     taking,

  input logic                     phase,
  input logic                     pick_odd,
  input logic                     pick_normal,
  input logic                     pick_even,
  input logic                     slot_valid,
  input logic                     slot_bank,
  input logic [TX_POOL_BUF_W-1:0] slot_spectrum,
  input logic                     write_slot,
  input logic                     write_bank,
  input logic [TX_POOL_BUF_W-1:0] write_spectrum,

  input logic                     reader_uses,
  input logic [TX_POOL_BUF_W-1:0] reader_spectrum,
  input logic                     reader_start,
  input logic [TX_POOL_BUF_W-1:0] start_spectrum,

  input logic                     inverse_valid,
  input logic                     inverse_ready,
  input tx_inverse_desc_t         inverse_desc,
  input logic                     release_valid,
  input logic [TX_POOL_BUF_W-1:0] release_spectrum,

  input logic                     out_valid,
  input logic                     out_first,
  input logic                     out_last,
  input logic [TX_BIN_W-1:0]      out_index,

  input logic                     profile_req,
  input logic                     profile_done
);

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
  // Channel bins
  // ===========================================================================

  // The pair reorder and the bank phase rely on one bin per clock in a job
  a_first_on_bin_0 : assert property (in_valid && in_first |-> in_bin == '0);

  a_bins_contiguous : assert property (disable iff (!$sampled(rst_n && reset_done))
    in_valid && !in_last && (in_first || taking)
    |=> in_valid && !in_first && (in_bin == $past(in_bin) + 7'd1));

  a_last_on_bin_127 : assert property (in_valid && in_last && (in_first || taking) |-> in_bin == 7'd127);

  // ===========================================================================
  // Banks
  // ===========================================================================

  a_one_pick : assert property ($onehot0({pick_odd, pick_normal, pick_even}));

  a_slot_on_phase : assert property (slot_valid |-> slot_bank == phase);

  a_read_write_banks : assert property (
    slot_valid && write_slot && (slot_spectrum == write_spectrum)
    |-> slot_bank != write_bank);

  a_inverse_owns_spectrum : assert property (
    reader_uses |-> !(slot_valid && (slot_spectrum == reader_spectrum))
                 && !(write_slot && (write_spectrum == reader_spectrum)));

  // ===========================================================================
  // Pool ownership
  // ===========================================================================

  // A spectrum belongs to its inverse job from the job's start to its
  // release. No bin may be added to it then, and it is released only after
  // all of its bins have been read.
  localparam int READ_COUNT_W = TX_BIN_W + 1;

  logic [TX_POOL-1:0]      owned;
  logic [READ_COUNT_W-1:0] reads [TX_POOL];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
      for (int buffer = 0; buffer < TX_POOL; buffer++) begin
        reads[buffer] <= '0;
      end
    end else begin
      if (release_valid) begin
        owned[release_spectrum] <= 1'b0;
      end
      if (reader_start) begin
        owned[start_spectrum] <= 1'b1;
        reads[start_spectrum] <= '0;
      end else if (reader_uses) begin
        reads[reader_spectrum] <= reads[reader_spectrum] + 1'b1;
      end
    end
  end

  a_pool_write_owned : assert property (write_slot |-> !owned[write_spectrum]);

  a_pool_start_free : assert property (reader_start |-> !owned[start_spectrum]);

  a_pool_read_owned : assert property (reader_uses |-> owned[reader_spectrum]);

  a_pool_release_read : assert property (
    release_valid |-> owned[release_spectrum]
                   && (reads[release_spectrum] == READ_COUNT_W'(TX_SPEC_BINS)));

  // ===========================================================================
  // Inverse jobs and spectrum stream
  // ===========================================================================

  a_inverse_held : assert property (disable iff (!$sampled(rst_n && reset_done))
    inverse_valid && !inverse_ready |=> inverse_valid && $stable(inverse_desc));

  a_release_pulse : assert property (disable iff (!$sampled(rst_n && reset_done))
    release_valid |=> !release_valid);

  a_out_first : assert property (out_valid && out_first |-> out_index == '0);

  a_out_contiguous : assert property (disable iff (!$sampled(rst_n && reset_done))
    out_valid && !out_last |=> out_valid && (out_index == $past(out_index) + 1'b1));

  // ===========================================================================
  // Profile access
  // ===========================================================================

  a_profile_req_held : assert property (disable iff (!$sampled(rst_n && reset_done))
    profile_req && !profile_done |=> profile_req);

  a_profile_done_pulse : assert property (disable iff (!$sampled(rst_n && reset_done))
    profile_done |=> !profile_done);

  a_profile_done_on_req : assert property (profile_done |-> profile_req);

  // ===========================================================================
  // Corner cases
  // ===========================================================================

  c_swapped_job : cover property (pick_odd);

  c_normal_job : cover property (pick_normal);

  c_empty_job : cover property (inverse_valid && inverse_ready && inverse_desc.empty);

endmodule
