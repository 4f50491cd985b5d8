// =============================================================================
// gdc_top.sv : channelizing PSK receiver top level
// =============================================================================

module gdc_top
  import gdc_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,

  input  logic        s_axis_tvalid,
  output logic        s_axis_tready,
  input  logic [31:0] s_axis_tdata,
  input  logic [0:0]  s_axis_tuser,

  output logic        m_axis_tvalid,
  input  logic        m_axis_tready,
  output logic [63:0] m_axis_tdata,

  input  logic        psel,
  input  logic        penable,
  input  logic        pwrite,
  input  logic [15:0] paddr,
  input  logic [31:0] pwdata,
  input  logic [3:0]  pstrb,
  input  logic [2:0]  pprot,
  output logic [31:0] prdata,
  output logic        pready,
  output logic        pslverr,

  output logic        irq
);

  localparam int FOLD_TAG_W = $bits(fold_tag_t);
  localparam int FWD_TAG_W  = $bits(fwd_tag_t);

  // ===========================================================================
  // Unit links
  // ===========================================================================

  gdc_stream_if #(.W(FOLD_W),   .INDEX_W(BRANCH_INDEX_W), .TAG_W(FOLD_TAG_W)) fold_link (.clk(clk));
  gdc_stream_if #(.W(SUB_W),    .INDEX_W(BRANCH_INDEX_W), .TAG_W(FOLD_TAG_W)) subband_link (.clk(clk));
  gdc_stream_if #(.W(SUB_W),    .INDEX_W(SUB_INDEX_W),    .TAG_W(FWD_TAG_W))  forward_link (.clk(clk));
  gdc_stream_if #(.W(SPEC_W),   .INDEX_W(BIN_W),          .TAG_W(FWD_TAG_W))  spectrum_link (.clk(clk));
  gdc_stream_if #(.W(WINDOW_W), .INDEX_W(WINDOW_INDEX_W), .TAG_W(JOB_DESC_W)) window_link (.clk(clk));
  gdc_stream_if #(.W(MF_W),     .INDEX_W(WINDOW_INDEX_W), .TAG_W(JOB_DESC_W)) mf_link (.clk(clk));
  gdc_stream_if #(.W(COND_W),   .INDEX_W(SAMPLE_INDEX_W), .TAG_W(JOB_DESC_W)) sample_link (.clk(clk));

  gdc_slot_if     slot_link (.clk(clk));
  gdc_spectrum_if pool_link (.clk(clk));
  gdc_job_if      job_link (.clk(clk));
  gdc_credit_if   credit_link (.clk(clk));
  gdc_record_if   record_link (.clk(clk));

  gdc_ctx_if cond_ctx_link (.clk(clk));
  gdc_ctx_if sym_ctx_link (.clk(clk));
  gdc_ctx_if status_ctx_link (.clk(clk));

  gdc_event_if front_event (.clk(clk));
  gdc_event_if scheduler_event (.clk(clk));
  gdc_event_if engine_event (.clk(clk));
  gdc_event_if drop_event (.clk(clk));

  gdc_access_if #(.INDEX_W(CHAN_INDEX_W),     .DATA_W(REG_W)) chan_access (.clk(clk));
  gdc_access_if #(.INDEX_W(STATUS_INDEX_W),   .DATA_W(REG_W)) status_access (.clk(clk));
  gdc_access_if #(.INDEX_W(PROFILE_INDEX_W),  .DATA_W(REG_W)) profile_access (.clk(clk));
  gdc_access_if #(.INDEX_W(PFB_COEF_INDEX_W), .DATA_W(REG_W)) coef_access (.clk(clk));
  gdc_access_if #(.INDEX_W(EVENT_INDEX_W),    .DATA_W(REG_W)) event_access (.clk(clk));

  // ===========================================================================
  // Control between the register file and the units
  // ===========================================================================

  logic                        run;
  overload_cfg_t               overload_cfg;
  loop_cfg_t                   loop_cfg;
  logic                        commit_request;
  logic                        commit_pending;
  logic                        commit_applied;
  logic                        commit_rejected;
  reject_reason_e              reject_reason;
  logic [CHANNEL_FIELD_W-1:0]  reject_index;
  logic [OVERFLOW_COUNT_W-1:0] overflow_count;
  logic                        overflow_flag;
  logic                        overload_flag;
  logic                        overflow_clear;
  logic                        overload_clear;
  logic                        event_pending;
  logic                        event_lost;
  logic                        unused_front_stopped;

  // ===========================================================================
  // Front half
  // ===========================================================================

  gdc_pfb u_pfb (
    .clk            (clk),
    .rst_n          (rst_n),
    .run            (run),
    .overload_cfg   (overload_cfg),
    .overflow_clear (overflow_clear),
    .overload_clear (overload_clear),
    .stopped        (unused_front_stopped),
    .overflow_flag  (overflow_flag),
    .overflow_count (overflow_count),
    .overload_flag  (overload_flag),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tdata   (s_axis_tdata),
    .s_axis_tuser   (s_axis_tuser[0]),
    .coef_access    (coef_access),
    .event_out      (front_event),
    .fold_out       (fold_link)
  );

  gdc_fft #(
    .POINTS        (FFT256_POINTS),
    .INVERSE       (1'b1),
    .W_IN          (FOLD_W),
    .W             (FFT256_W),
    .W_OUT         (SUB_W),
    .OUT_SHIFT     (SUB_SHIFT),
    .SHIFTS        (32'(FFT256_SHIFTS)),
    .NATURAL_ORDER (1'b1),
    .TAG_W         (FOLD_TAG_W)
  ) u_fft256 (
    .clk   (clk),
    .rst_n (rst_n),
    .in    (fold_link),
    .out   (subband_link)
  );

  gdc_subband_buffer u_subband (
    .clk        (clk),
    .rst_n      (rst_n),
    .run        (run),
    .subband_in (subband_link),
    .slot       (slot_link),
    .job_out    (forward_link)
  );

  gdc_fft #(
    .POINTS        (FFT1024_POINTS),
    .INVERSE       (1'b0),
    .W_IN          (SUB_W),
    .W             (FFT1024_W),
    .W_OUT         (SPEC_W),
    .OUT_SHIFT     (SPEC_SHIFT),
    .SHIFTS        (32'(FFT1024_SHIFTS)),
    .NATURAL_ORDER (1'b0),
    .TAG_W         (FWD_TAG_W)
  ) u_fft1024 (
    .clk   (clk),
    .rst_n (rst_n),
    .in    (forward_link),
    .out   (spectrum_link)
  );

  // ===========================================================================
  // Channel back end
  // ===========================================================================

  gdc_spectrum_select u_spectrum (
    .clk         (clk),
    .rst_n       (rst_n),
    .spectrum_in (spectrum_link),
    .pool        (pool_link),
    .job_in      (job_link),
    .profile     (profile_access),
    .window      (window_link)
  );

  gdc_fft #(
    .POINTS        (FFT128_POINTS),
    .INVERSE       (1'b1),
    .W_IN          (WINDOW_W),
    .W             (FFT128_W),
    .W_OUT         (MF_W),
    .OUT_SHIFT     (MF_SHIFT),
    .SHIFTS        (32'(FFT128_SHIFTS)),
    .NATURAL_ORDER (1'b1),
    .TAG_W         (JOB_DESC_W)
  ) u_fft128 (
    .clk   (clk),
    .rst_n (rst_n),
    .in    (window_link),
    .out   (mf_link)
  );

  gdc_condition u_condition (
    .clk   (clk),
    .rst_n (rst_n),
    .mf    (mf_link),
    .ctx   (cond_ctx_link),
    .out   (sample_link)
  );

  gdc_symbol_engine u_symbol (
    .clk            (clk),
    .rst_n          (rst_n),
    .loop_cfg       (loop_cfg),
    .samples        (sample_link),
    .symbol_context (sym_ctx_link),
    .status         (status_ctx_link),
    .credit         (credit_link),
    .records        (record_link),
    .events         (engine_event)
  );

  gdc_output u_output (
    .clk             (clk),
    .rst_n           (rst_n),
    .record_in       (record_link),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .front_event     (front_event),
    .scheduler_event (scheduler_event),
    .engine_event    (engine_event),
    .drop_event      (drop_event),
    .event_access    (event_access),
    .event_pending   (event_pending),
    .event_lost      (event_lost)
  );

  // ===========================================================================
  // Scheduler and registers
  // ===========================================================================

  gdc_scheduler u_scheduler (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (run),
    .slot            (slot_link),
    .spectrum        (pool_link),
    .job             (job_link),
    .credit          (credit_link),
    .cond_ctx        (cond_ctx_link),
    .sym_ctx         (sym_ctx_link),
    .status_ctx      (status_ctx_link),
    .chan_access     (chan_access),
    .status_access   (status_access),
    .commit_request  (commit_request),
    .commit_pending  (commit_pending),
    .commit_applied  (commit_applied),
    .commit_rejected (commit_rejected),
    .reject_reason   (reject_reason),
    .reject_index    (reject_index),
    .events          (scheduler_event)
  );

  gdc_regs u_regs (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .pprot           (pprot),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .irq             (irq),
    .run             (run),
    .overload_cfg    (overload_cfg),
    .loop_cfg        (loop_cfg),
    .commit_request  (commit_request),
    .commit_pending  (commit_pending),
    .commit_applied  (commit_applied),
    .commit_rejected (commit_rejected),
    .reject_reason   (reject_reason),
    .reject_index    (reject_index),
    .overflow_count  (overflow_count),
    .overflow_flag   (overflow_flag),
    .overload_flag   (overload_flag),
    .overflow_clear  (overflow_clear),
    .overload_clear  (overload_clear),
    .record_drop     (record_link.dropped),
    .event_pending   (event_pending),
    .event_lost      (event_lost),
    .front_event     (front_event),
    .scheduler_event (scheduler_event),
    .engine_event    (engine_event),
    .drop_event      (drop_event),
    .status_store    (status_ctx_link),
    .chan_access     (chan_access),
    .status_access   (status_access),
    .profile_access  (profile_access),
    .coef_access     (coef_access),
    .event_access    (event_access)
  );

endmodule
