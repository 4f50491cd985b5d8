// =============================================================================
// gdc_tx_top.sv : channel synthesis transmitter top level
// =============================================================================

module gdc_tx_top
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input  logic         clk,
  input  logic         rst_n,

  input  logic         s_axis_tvalid,
  output logic         s_axis_tready,
  input  logic [127:0] s_axis_tdata,

  output logic         m_req_tvalid,
  input  logic         m_req_tready,
  output logic [31:0]  m_req_tdata,

  output logic         m_axis_tvalid,
  input  logic         m_axis_tready,
  output logic [31:0]  m_axis_tdata,
  output logic [0:0]   m_axis_tuser,

  input  logic         psel,
  input  logic         penable,
  input  logic         pwrite,
  input  logic [15:0]  paddr,
  input  logic [31:0]  pwdata,
  input  logic [3:0]   pstrb,
  input  logic [2:0]   pprot,
  output logic [31:0]  prdata,
  output logic         pready,
  output logic         pslverr,

  output logic         irq
);

  localparam int CHAN_POINT_W = $clog2(TX_JOB_POINTS);
  localparam int BRANCH_W     = $clog2(TX_BANK_BRANCHES);
  localparam int UNDERRUN_W   = $clog2(TX_JOB_SAMPLES + 1);

  // ===========================================================================
  // Unit links
  // ===========================================================================

  gdc_stream_if #(.W(TX_MOD_W),      .INDEX_W(CHAN_POINT_W), .TAG_W(TX_CHAN_TAG_W))  mod_link (.clk(clk));
  gdc_stream_if #(.W(TX_CHAN_BIN_W), .INDEX_W(CHAN_POINT_W), .TAG_W(TX_CHAN_TAG_W))  bin_link (.clk(clk));
  gdc_stream_if #(.W(TX_POOL_W),     .INDEX_W(TX_BIN_W),     .TAG_W(TX_BLOCK_TAG_W)) spectrum_link (.clk(clk));
  gdc_stream_if #(.W(TX_SUB_W),      .INDEX_W(TX_BIN_W),     .TAG_W(TX_BLOCK_TAG_W)) block_link (.clk(clk));
  gdc_stream_if #(.W(TX_SUB_W),      .INDEX_W(BRANCH_W),     .TAG_W(1))              subband_link (.clk(clk));

  gdc_tx_job_if      job_issue (.clk(clk));
  gdc_tx_fetch_if    fetch_link (.clk(clk));
  gdc_tx_retire_if   retire_link (.clk(clk));
  gdc_tx_done_if     done_link (.clk(clk));
  gdc_tx_inverse_if  inverse_link (.clk(clk));
  gdc_tx_timeline_if timeline_link (.clk(clk));

  gdc_event_if input_event (.clk(clk));
  gdc_event_if modulator_event (.clk(clk));
  gdc_event_if scheduler_event (.clk(clk));
  gdc_event_if subband_event (.clk(clk));
  gdc_event_if bank_event (.clk(clk));

  gdc_access_if #(.INDEX_W(CHAN_INDEX_W),        .DATA_W(REG_W)) chan_access (.clk(clk));
  gdc_access_if #(.INDEX_W(STATUS_INDEX_W),      .DATA_W(REG_W)) status_access (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PROFILE_INDEX_W),  .DATA_W(REG_W)) profile_access (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PFB_COEF_INDEX_W), .DATA_W(REG_W)) coef_access (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PULSE_INDEX_W),    .DATA_W(REG_W)) pulse_access (.clk(clk));

  // ===========================================================================
  // Control between the register file and the units
  // ===========================================================================

  logic                       run;
  logic                       running;
  logic [TX_SCALE_W-1:0]      out_scale;
  logic                       commit_request;
  logic                       commit_pending;
  logic                       commit_applied;
  logic                       commit_rejected;
  logic [3:0]                 reject_reason;
  logic [CHANNEL_FIELD_W-1:0] reject_index;
  logic [CHANNELS-1:0]        channel_enabled;
  logic                       record_drop;
  logic                       underrun_valid;
  logic [UNDERRUN_W-1:0]      underrun_symbols;
  logic                       overrun_pulse;
  logic                       clip_pulse;
  logic                       clip_flag;
  logic                       clip_clear;
  logic                       underflow_pulse;
  logic                       underflow_flag;
  logic                       underflow_clear;

  // ===========================================================================
  // Symbols and modulation
  // ===========================================================================

  gdc_tx_input u_input (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tdata    (s_axis_tdata),
    .m_req_tvalid    (m_req_tvalid),
    .m_req_tready    (m_req_tready),
    .m_req_tdata     (m_req_tdata),
    .job             (job_issue),
    .fetch           (fetch_link),
    .retire          (retire_link),
    .done            (done_link),
    .channel_enabled (channel_enabled),
    .drop_pulse      (record_drop),
    .events          (input_event)
  );

  gdc_tx_modulator u_modulator (
    .clk              (clk),
    .rst_n            (rst_n),
    .fetch            (fetch_link),
    .out              (mod_link),
    .retire           (retire_link),
    .pulse            (pulse_access),
    .event_out        (modulator_event),
    .underrun_valid   (underrun_valid),
    .underrun_symbols (underrun_symbols)
  );

  // ===========================================================================
  // Channel spectra and sub-band blocks
  // ===========================================================================

  gdc_fft #(
    .POINTS        (TX_JOB_POINTS),
    .INVERSE       (1'b0),
    .W_IN          (TX_MOD_W),
    .W             (TX_FFT128_W),
    .W_OUT         (TX_CHAN_BIN_W),
    .OUT_SHIFT     (TX_CHAN_BIN_SHIFT),
    .SHIFTS        (32'(TX_FFT128_SHIFTS)),
    .NATURAL_ORDER (1'b1),
    .TAG_W         (TX_CHAN_TAG_W),
    .ROUND_EVEN    (TX_FFT_EVEN),
    .PIPELINE      (1'b1)
  ) u_fft128 (
    .clk   (clk),
    .rst_n (rst_n),
    .in    (mod_link),
    .out   (bin_link)
  );

  gdc_tx_place u_place (
    .clk          (clk),
    .rst_n        (rst_n),
    .bins_in      (bin_link),
    .profile      (profile_access),
    .inverse      (inverse_link),
    .spectrum_out (spectrum_link)
  );

  gdc_fft #(
    .POINTS        (TX_SPEC_BINS),
    .INVERSE       (1'b1),
    .W_IN          (TX_POOL_W),
    .W             (TX_FFT1024_W),
    .W_OUT         (TX_SUB_W),
    .OUT_SHIFT     (TX_SUB_SHIFT),
    .SHIFTS        (32'(TX_FFT1024_SHIFTS)),
    .NATURAL_ORDER (1'b0),
    .TAG_W         (TX_BLOCK_TAG_W),
    .ROUND_EVEN    (TX_FFT_EVEN),
    .PIPELINE      (1'b1)
  ) u_fft1024 (
    .clk   (clk),
    .rst_n (rst_n),
    .in    (spectrum_link),
    .out   (block_link)
  );

  // ===========================================================================
  // Overlap-add and synthesis bank
  // ===========================================================================

  gdc_tx_subband u_subband (
    .clk           (clk),
    .rst_n         (rst_n),
    .run           (running),
    .block_in      (block_link),
    .timeline      (timeline_link),
    .samples_out   (subband_link),
    .overrun_event (subband_event),
    .overrun_pulse (overrun_pulse)
  );

  gdc_tx_pfb u_pfb (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (running),
    .out_scale       (out_scale),
    .timeline        (timeline_link),
    .subband_in      (subband_link),
    .coef_access     (coef_access),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tuser    (m_axis_tuser),
    .clip_pulse      (clip_pulse),
    .clip_flag       (clip_flag),
    .clip_clear      (clip_clear),
    .underflow_pulse (underflow_pulse),
    .underflow_flag  (underflow_flag),
    .underflow_clear (underflow_clear),
    .event_out       (bank_event)
  );

  // ===========================================================================
  // Scheduler and registers
  // ===========================================================================

  gdc_tx_scheduler u_scheduler (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (run),
    .timeline        (timeline_link),
    .job             (job_issue),
    .inverse         (inverse_link),
    .done            (done_link),
    .chan_access     (chan_access),
    .status_access   (status_access),
    .commit_request  (commit_request),
    .commit_pending  (commit_pending),
    .commit_applied  (commit_applied),
    .commit_rejected (commit_rejected),
    .reject_reason   (reject_reason),
    .reject_index    (reject_index),
    .channel_enabled (channel_enabled),
    .running         (running),
    .events          (scheduler_event)
  );

  gdc_tx_regs #(
    .UNDERRUN_W (UNDERRUN_W)
  ) u_regs (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .pprot            (pprot),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .irq              (irq),
    .run              (run),
    .out_scale        (out_scale),
    .commit_request   (commit_request),
    .commit_pending   (commit_pending),
    .commit_applied   (commit_applied),
    .commit_rejected  (commit_rejected),
    .reject_reason    (reject_reason),
    .reject_index     (reject_index),
    .record_drop      (record_drop),
    .underrun_valid   (underrun_valid),
    .underrun_symbols (underrun_symbols),
    .overrun_pulse    (overrun_pulse),
    .clip_pulse       (clip_pulse),
    .underflow_pulse  (underflow_pulse),
    .clip_flag        (clip_flag),
    .underflow_flag   (underflow_flag),
    .clip_clear       (clip_clear),
    .underflow_clear  (underflow_clear),
    .input_event      (input_event),
    .modulator_event  (modulator_event),
    .scheduler_event  (scheduler_event),
    .subband_event    (subband_event),
    .bank_event       (bank_event),
    .status_store     (done_link),
    .chan_access      (chan_access),
    .status_access    (status_access),
    .profile_access   (profile_access),
    .coef_access      (coef_access),
    .pulse_access     (pulse_access)
  );

endmodule
