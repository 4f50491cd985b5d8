// =============================================================================
// tb_symbol_harness.svh : symbol engine, its links and loop settings
// =============================================================================

  // ===========================================================================
  // Clock, links and the design
  // ===========================================================================

  logic      clk = 1'b0;
  logic      rst_n;
  loop_cfg_t loop_cfg;

  always #1 clk = ~clk;

  gdc_stream_if #(
    .W       (COND_W),
    .INDEX_W (6),
    .TAG_W   (JOB_DESC_W)
  ) samples (
    .clk (clk)
  );

  gdc_ctx_if    symbol_context (.clk(clk));
  gdc_ctx_if    status         (.clk(clk));
  gdc_credit_if credit         (.clk(clk));
  gdc_record_if records        (.clk(clk));
  gdc_event_if  lock_events    (.clk(clk));

  gdc_symbol_engine u_dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .loop_cfg       (loop_cfg),
    .samples        (samples),
    .symbol_context (symbol_context),
    .status         (status),
    .credit         (credit),
    .records        (records),
    .events         (lock_events)
  );

  // Links at rest, where the testbench drives them
  function automatic void idle_links();
    samples.valid             = 1'b0;
    samples.first             = 1'b0;
    samples.last              = 1'b0;
    samples.index             = '0;
    samples.re                = '0;
    samples.im                = '0;
    samples.tag               = '0;
    symbol_context.load_valid = 1'b0;
    symbol_context.load_index = '0;
    symbol_context.load_data  = '0;
    status.load_valid         = 1'b0;
    status.load_index         = '0;
    status.load_data          = '0;
    records.dropped           = 1'b0;
  endfunction

  // ===========================================================================
  // Loop settings
  // ===========================================================================

  // Loop settings by field name, so that a field unknown to the testbench stops the test
  function automatic void set_loop_field(string name, int value);
    case (name)
      "agc_reference":          loop_cfg.agc_reference          = 16'(value);
      "agc_shift":              loop_cfg.agc_shift              = 8'(value);
      "timing_kp_shift":        loop_cfg.timing_kp_shift        = 8'(value);
      "timing_ki_shift":        loop_cfg.timing_ki_shift        = 8'(value);
      "pll_kp_shift":           loop_cfg.pll_kp_shift           = 8'(value);
      "pll_ki_shift":           loop_cfg.pll_ki_shift           = 8'(value);
      "fll_shift":              loop_cfg.fll_shift              = 8'(value);
      "timing_lock_threshold":  loop_cfg.timing_lock_threshold  = 16'(value);
      "carrier_lock_threshold": loop_cfg.carrier_lock_threshold = 16'(value);
      default:                  $fatal(1, "unknown loop setting %s", name);
    endcase
  endfunction
