// =============================================================================
// tb_subband_formal.sv : slot timer of the sub-band buffer, scaled time base
// =============================================================================

module tb_subband_formal;

  import gdc_pkg::*;

  localparam int SLOTS_RUN = 5 * SLOTS + 2;
  localparam int WATCHDOG  = 100_000;

  `include "tb_subband_harness.svh"

  string  test_name;
  int     errors;
  longint cycle;
  longint last_start;
  int     starts;
  int     expected_slot;
  int     expected_frame;
  int     points;
  int     jobs_done;
  int     issued;
  fwd_tag_t issued_tag;

  function automatic logic [SUBBAND_W-1:0] reverse(input int value);
    for (int i = 0; i < SUBBAND_W; i++) begin
      reverse[i] = value[SUBBAND_W-1-i];
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired in %s", test_name);
    end
  end

  // Stub scheduler issues every even slot
  always @(posedge clk) begin
    slots.issue <= 1'b0;
    if (slots.start) begin
      if ((starts != 0 && cycle - last_start != SLOT_CLOCKS)
          || slots.slot != SUBBAND_W'(expected_slot)
          || slots.subband != reverse(expected_slot)
          || slots.frame != FRAME_NUMBER_W'(expected_frame) || !slots.primed) begin
        $error("start %0d: slot %0d sub-band %0d frame %0d primed %0b after %0d clocks", starts,
               slots.slot, slots.subband, slots.frame, slots.primed, cycle - last_start);
        errors++;
      end
      if (expected_slot % 2 == 0) begin
        slots.issue        <= 1'b1;
        issued_tag.subband  = slots.subband;
        issued_tag.frame    = slots.frame;
        issued++;
      end
      last_start    = cycle;
      starts++;
      expected_slot = (expected_slot + 1) % SLOTS;
      if (expected_slot == 0) begin
        expected_frame++;
      end
    end
  end

  // Job stream of FWD_JOB_CLOCKS points
  always @(posedge clk) begin
    if (jobs.valid) begin
      fwd_tag_t tag;
      tag = jobs.tag;
      if (jobs.index != 10'(points) || tag.subband != issued_tag.subband
          || tag.frame != issued_tag.frame) begin
        $error("job point %0d index %0d sub-band %0d frame %0d", points, jobs.index,
               tag.subband, tag.frame);
        errors++;
      end
      points++;
      if (jobs.last) begin
        if (points != FWD_JOB_CLOCKS || !slots.done) begin
          $error("job of %0d points, done %0b", points, slots.done);
          errors++;
        end
        points = 0;
        jobs_done++;
      end
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "scaled_slots";
    cycle          = 0;
    errors         = 0;
    starts         = 0;
    expected_slot  = 0;
    expected_frame = 0;
    points         = 0;
    jobs_done      = 0;
    issued         = 0;
    reset_links();

    if (test_name != "scaled_slots") begin
      $fatal(1, "unknown test %s", test_name);
    end
    run <= 1'b1;
    while (starts < SLOTS_RUN) begin
      @(posedge clk);
    end
    run <= 1'b0;
    repeat (4 * SLOT_CLOCKS) @(posedge clk);
    if (starts != SLOTS_RUN || jobs_done != issued) begin
      $error("%0d starts after the stop, %0d of %0d jobs done", starts - SLOTS_RUN, jobs_done,
             issued);
      errors++;
    end

    if (errors != 0) begin
      $fatal(1, "TEST FAILED %s with %0d errors", test_name, errors);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
