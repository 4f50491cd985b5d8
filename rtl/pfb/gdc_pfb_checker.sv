// =============================================================================
// gdc_pfb_checker.sv : assertions of the polyphase front end
// =============================================================================

module gdc_pfb_checker
  import gdc_pkg::*;
(
  input logic                      clk,
  input logic                      rst_n,
  input logic                      run,
  input logic                      stopped,
  input logic                      s_axis_tready,
  input logic                      take,
  input logic                      fifo_full,
  input logic                      fifo_empty,
  input logic                      line_write,
  input logic [PFB_FRAME_W-1:0]    frames_ahead,
  input logic                      issuing,
  input logic                      phase,
  input logic                      write_upper,
  input logic                      coef_port_busy,
  input logic                      access_req,
  input logic                      access_write,
  input logic                      access_done,
  input logic                      access_error,
  input logic                      fold_valid,
  input logic [7:0]                fold_index,
  input logic                      fold_first,
  input logic                      fold_last
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  int         issue_count;
  logic [7:0] expected_index;
  logic       fold_open;

  // ===========================================================================
  // Input and FIFO
  // ===========================================================================

  a_ready_out_of_reset : assert property (
    @(posedge clk) rst_n |-> s_axis_tready
  );

  a_ready_low_in_reset : assert property (
    @(posedge clk) !rst_n |-> !s_axis_tready
  );

  a_fifo_push : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) take |-> !fifo_full
  );

  a_fifo_pop : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) line_write |-> !fifo_empty
  );

  // ===========================================================================
  // Delay line
  // ===========================================================================

  a_no_overwrite : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) line_write |-> frames_ahead < PFB_FRAME_W'(2)
  );

  a_bank_free : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) line_write && issuing |-> write_upper == phase
  );

  a_coef_port_free : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) coef_port_busy |-> !issuing
  );

  // MAC budget
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_count <= 0;
    end else if (issuing) begin
      issue_count <= issue_count + 1;
    end else begin
      issue_count <= 0;
    end
  end

  a_mac_budget : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n && reset_done)) $fell(issuing) |-> issue_count == PFB_MAC_BUDGET
  );

  // ===========================================================================
  // Coefficient access
  // ===========================================================================

  a_done_with_request : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n && reset_done)) access_done |-> $past(access_req)
  );

  a_done_pulse : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n && reset_done)) access_done |=> !access_done
  );

  a_write_only_stopped : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n && reset_done))
      access_done && !access_error && $past(access_write) |-> $past(!run && stopped)
  );

  // ===========================================================================
  // Fold stream
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_index <= '0;
      fold_open      <= 1'b0;
    end else if (fold_valid) begin
      expected_index <= fold_index + 8'd1;
      fold_open      <= !fold_last;
    end
  end

  a_fold_order : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) fold_valid |-> fold_index == expected_index
  );

  a_fold_first : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) fold_valid |-> fold_first == (fold_index == 8'd0)
  );

  a_fold_last : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n))
      fold_valid |-> fold_last == (fold_index == 8'd255)
  );

  a_fold_start_closed : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n)) fold_valid && fold_first |-> !fold_open
  );

endmodule
