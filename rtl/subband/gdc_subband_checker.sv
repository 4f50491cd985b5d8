// =============================================================================
// gdc_subband_checker.sv : assertions of the sub-band frame buffer
// =============================================================================

module gdc_subband_checker
  import gdc_pkg::*;
#(
  parameter int ADDRESS_W = 10,
  parameter int JOB_LENGTH = SUB_DEPTH
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      run,
  input logic                      in_valid,
  input logic [7:0]                in_index,
  input logic                      in_first,
  input logic                      in_last,
  input logic                      in_odd_frame,
  input logic                      start,
  input logic                      primed,
  input logic                      issue,
  input logic                      done,
  input logic                      job_begin,
  input logic                      job_active,
  input logic [SUBBAND_W-1:0]      job_subband,
  input logic [9:0]                job_ring,
  input logic [9:0]                job_count,
  input logic [SUB_BANKS-1:0]      bank_push,
  input logic [SUB_BANKS-1:0]      bank_pop,
  input logic [SUB_BANKS-1:0]      bank_full,
  input logic [ADDRESS_W-1:0]      bank_write_address [SUB_BANKS],
  input logic                      out_valid,
  input logic [9:0]                out_index,
  input logic                      out_first,
  input logic                      out_last
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  logic [7:0] expected_in_index;
  logic [9:0] expected_out_index;
  int         outstanding;

  // ===========================================================================
  // Sub-band input stream
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_in_index <= '0;
    end else if (in_valid) begin
      expected_in_index <= in_index + 8'd1;
    end
  end

  a_input_order : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) in_valid |-> in_index == expected_in_index
  );

  a_input_first : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) in_valid |-> in_first == (in_index == 8'd0)
  );

  a_input_last : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) in_valid |-> in_last == (in_index == 8'd255)
  );

  c_odd_subband_odd_frame : cover property (
    @(posedge clk) disable iff (!$sampled(rst_n))
      in_valid && in_index[0] && in_odd_frame && (int'(in_index) < SUBBANDS)
  );

  // ===========================================================================
  // Slot handshake
  // ===========================================================================

  a_start_pulse : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n && reset_done)) start |=> !start
  );

  a_start_running : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) start |-> run
  );

  a_issue_after_start : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n && reset_done)) issue |-> $past(start)
  );

  a_issue_primed : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n && reset_done)) issue |-> $past(primed)
  );

  a_issue_idle : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) issue |-> !job_active
  );

  a_job_starts : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) issue |-> job_begin
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(job_begin) - int'(done);
    end
  end

  a_done_once : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) done |-> outstanding == 1
  );

  // ===========================================================================
  // Write queues and the no-overwrite rule
  // ===========================================================================

  for (genvar bank = 0; bank < SUB_BANKS; bank++) begin : g_bank
    logic [SUBBAND_W-1:0] written_subband;
    logic [9:0]           written_slot;
    logic [9:0]           distance;

    assign written_subband = bank_write_address[bank][ADDRESS_W-1 -: SUBBAND_W];
    assign written_slot    = {bank_write_address[bank][ADDRESS_W-SUBBAND_W-1:0],
                              1'(bank) ^ written_subband[0]};
    assign distance        = written_slot - job_ring;

    a_queue_room : assert property (
      @(posedge clk) disable iff (!$sampled(rst_n))
        bank_push[bank] |-> !bank_full[bank] || bank_pop[bank]
    );

    // A slot of the job's sub-band may be rewritten only after the job read it
    a_no_overwrite : assert property (
      @(posedge clk) disable iff (!$sampled(rst_n))
        bank_pop[bank] && job_active && (written_subband == job_subband)
        |-> distance < job_count
    );
  end

  // ===========================================================================
  // Job stream
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_out_index <= '0;
    end else if (out_valid) begin
      expected_out_index <= out_last ? 10'd0 : out_index + 10'd1;
    end
  end

  a_job_order : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) out_valid |-> out_index == expected_out_index
  );

  a_job_first : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) out_valid |-> out_first == (out_index == 10'd0)
  );

  a_job_last : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n))
      out_valid |-> out_last == (out_index == 10'(JOB_LENGTH - 1))
  );

  a_job_gapless : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n && reset_done)) out_valid && !out_last |=> out_valid
  );

  a_done_with_last : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) done == (out_valid && out_last)
  );

endmodule
