// =============================================================================
// tb_subband_harness.svh : sub-band buffer with its clock and links
// =============================================================================

  // ===========================================================================
  // Clock, links and the design
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;
  logic run;

  always #1 clk = !clk;

  gdc_stream_if #(
    .W       (SUB_W),
    .INDEX_W (8),
    .TAG_W   ($bits(fold_tag_t))
  ) subbands (
    .clk (clk)
  );

  gdc_slot_if slots (.clk(clk));

  gdc_stream_if #(
    .W       (SUB_W),
    .INDEX_W (10),
    .TAG_W   ($bits(fwd_tag_t))
  ) jobs (
    .clk (clk)
  );

  gdc_subband_buffer dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .run        (run),
    .subband_in (subbands.sink),
    .slot       (slots.timer),
    .job_out    (jobs.source)
  );

  // Links at rest through a reset of ten clocks
  task automatic reset_links();
    rst_n          = 1'b0;
    run            = 1'b0;
    subbands.valid = 1'b0;
    subbands.index = '0;
    subbands.first = 1'b0;
    subbands.last  = 1'b0;
    subbands.re    = '0;
    subbands.im    = '0;
    subbands.tag   = '0;
    slots.issue    = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
  endtask
