// =============================================================================
// tb_monitor_bind.sv : stream monitors bound into the conditioning unit
// =============================================================================

// Matched-filter output, the observation point of the specification
bind gdc_condition tb_stream_monitor #(
  .W      (gdc_pkg::MF_W),
  .INDEX_W(7),
  .TAG_W  (gdc_pkg::JOB_DESC_W),
  .POINT  (tb_top_pkg::POINT_MF),
  .NAME   ("mf")
) u_mf_monitor (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(mf.valid),
  .re   (mf.re),
  .im   (mf.im),
  .index(mf.index),
  .first(mf.first),
  .last (mf.last),
  .tag  (mf.tag)
);

// Conditioned samples, to tell conditioning faults from symbol-engine faults
bind gdc_condition tb_stream_monitor #(
  .W      (gdc_pkg::COND_W),
  .INDEX_W(6),
  .TAG_W  (gdc_pkg::JOB_DESC_W),
  .POINT  (tb_top_pkg::POINT_COND),
  .NAME   ("cond")
) u_cond_monitor (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(out.valid),
  .re   (out.re),
  .im   (out.im),
  .index(out.index),
  .first(out.first),
  .last (out.last),
  .tag  (out.tag)
);
