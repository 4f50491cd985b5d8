// =============================================================================
// gdc_tx_top_checker.sv : transmitter port and event assertions
// =============================================================================

module gdc_tx_top_checker #(
  parameter int SOURCES = 5
) (
  input logic               clk,
  input logic               rst_n,

  input logic               s_axis_tready,
  input logic               m_req_tvalid,
  input logic               m_req_tready,
  input logic [31:0]        m_req_tdata,
  input logic               m_axis_tvalid,
  input logic               m_axis_tready,
  input logic [31:0]        m_axis_tdata,
  input logic [0:0]         m_axis_tuser,
  input logic               pready,

  input logic [SOURCES-1:0] event_valid,
  input logic [3:0]         event_kind [SOURCES]
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  // An assertion that looks a clock back is disabled in the first clock after
  // reset, whose past still holds the state from before the reset edge. The
  // register is read through $sampled, because a four-state simulator reads a
  // disable condition after the clock's own updates.
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  a_no_record_ready_in_reset : assert property (@(posedge clk) !rst_n |-> !s_axis_tready);
  a_no_request_in_reset      : assert property (@(posedge clk) !rst_n |-> !m_req_tvalid);
  a_no_sample_in_reset       : assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);
  a_no_ready_in_reset        : assert property (@(posedge clk) !rst_n |-> !pready);

  // ===========================================================================
  // AXI4-Stream masters hold a transfer until it is taken
  // ===========================================================================

  a_request_held : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    m_req_tvalid && !m_req_tready |=> m_req_tvalid && $stable(m_req_tdata));

  a_sample_held : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata)
                                        && $stable(m_axis_tuser));

  // ===========================================================================
  // Events carry a defined kind
  // ===========================================================================

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    a_event_kind : assert property (@(posedge clk) disable iff (!rst_n)
      event_valid[source] |-> (event_kind[source] >= 4'd1) && (event_kind[source] <= 4'd9));
  end

endmodule
