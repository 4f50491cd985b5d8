// =============================================================================
// gdc_tx_top_bind.sv : binds the transmitter top-level checker
// =============================================================================

bind gdc_tx_top gdc_tx_top_checker #(
  .SOURCES (5)
) u_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .s_axis_tready (s_axis_tready),
  .m_req_tvalid  (m_req_tvalid),
  .m_req_tready  (m_req_tready),
  .m_req_tdata   (m_req_tdata),
  .m_axis_tvalid (m_axis_tvalid),
  .m_axis_tready (m_axis_tready),
  .m_axis_tdata  (m_axis_tdata),
  .m_axis_tuser  (m_axis_tuser),
  .pready        (pready),
  .event_valid   ({bank_event.valid, subband_event.valid, scheduler_event.valid,
                   modulator_event.valid, input_event.valid}),
  .event_kind    ('{4'(input_event.entry.kind), 4'(modulator_event.entry.kind),
                   4'(scheduler_event.entry.kind), 4'(subband_event.entry.kind),
                   4'(bank_event.entry.kind)})
);
