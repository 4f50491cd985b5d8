// =============================================================================
// tb_fft_harness.sv : driver, monitor and checks for one FFT instance
// =============================================================================

module tb_fft_harness #(
  parameter string       PREFIX        = "fft256",
  parameter int          POINTS        = 256,
  parameter bit          INVERSE       = 1'b1,
  parameter int          W_IN          = 20,
  parameter int          W             = 21,
  parameter int          W_OUT         = 19,
  parameter int          OUT_SHIFT     = 0,
  parameter logic [31:0] SHIFTS        = 32'h0000_00ff,
  parameter bit          NATURAL_ORDER = 1'b1,
  parameter bit          ROUND_EVEN    = 1'b0,
  parameter bit          PIPELINE      = 1'b0,
  parameter int          LATENCY       = 540
) (
  input  logic        clk,
  input  logic        rst_n,
  input  logic [63:0] cycle,
  output logic        reset_request
);

  localparam int TAG_W        = 8;
  localparam int INDEX_W      = 10;
  localparam int RESET_CLOCKS = 8;
  localparam int MAX_REPORTS  = 10;

  gdc_stream_if #(
    .W       (W_IN),
    .INDEX_W (INDEX_W),
    .TAG_W   (TAG_W)
  ) stream_in (
    .clk (clk)
  );

  gdc_stream_if #(
    .W       (W_OUT),
    .INDEX_W (INDEX_W),
    .TAG_W   (TAG_W)
  ) stream_out (
    .clk (clk)
  );

  gdc_fft #(
    .POINTS        (POINTS),
    .INVERSE       (INVERSE),
    .W_IN          (W_IN),
    .W             (W),
    .W_OUT         (W_OUT),
    .OUT_SHIFT     (OUT_SHIFT),
    .SHIFTS        (SHIFTS),
    .NATURAL_ORDER (NATURAL_ORDER),
    .TAG_W         (TAG_W),
    .ROUND_EVEN    (ROUND_EVEN),
    .PIPELINE      (PIPELINE)
  ) u_dut (
    .clk   (clk),
    .rst_n (rst_n),
    .in    (stream_in.sink),
    .out   (stream_out.source)
  );

  string test;
  bit    active;
  bit    checking;
  int    gap_queue   [$];
  int    re_queue    [$];
  int    im_queue    [$];
  int    tag_queue   [$];
  int    want_index  [$];
  int    want_re     [$];
  int    want_im     [$];
  int    want_tag    [$];
  longint last_in    [$];
  longint first_in   [$];
  int    received;
  int    mismatches;
  int    latency_min;
  int    latency_max;
  int    complete_max;
  int    run_length;
  int    run_max;

  // ===========================================================================
  // Vector files
  // ===========================================================================

  function automatic void load(string directory);
    int handle;
    int values [4];
    handle = $fopen({directory, "/", test, ".in"}, "r");
    if (handle == 0) begin
      $fatal(1, "cannot open stimulus of %s in %s", test, directory);
    end
    while ($fscanf(handle, "%d %d %d %d", values[0], values[1], values[2], values[3]) == 4) begin
      gap_queue.push_back(values[0]);
      re_queue.push_back(values[1]);
      im_queue.push_back(values[2]);
      tag_queue.push_back(values[3]);
    end
    $fclose(handle);
    handle = $fopen({directory, "/", test, ".out"}, "r");
    if (handle == 0) begin
      $fatal(1, "cannot open expected outputs of %s in %s", test, directory);
    end
    while ($fscanf(handle, "%d %d %d %d", values[0], values[1], values[2], values[3]) == 4) begin
      want_index.push_back(values[0]);
      want_re.push_back(values[1]);
      want_im.push_back(values[2]);
      want_tag.push_back(values[3]);
    end
    $fclose(handle);
    if (gap_queue.size() == 0 || gap_queue.size() != want_re.size()) begin
      $fatal(1, "%s: %0d stimulus points against %0d expected", test, gap_queue.size(),
             want_re.size());
    end
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================

  initial begin
    string directory;
    int    seed;
    stream_in.valid = 1'b0;
    stream_in.re    = '0;
    stream_in.im    = '0;
    stream_in.index = '0;
    stream_in.first = 1'b0;
    stream_in.last  = 1'b0;
    stream_in.tag   = '0;
    active          = 1'b0;
    checking        = 1'b0;
    reset_request   = 1'b0;
    if ($value$plusargs("test=%s", test)) begin
      active = (test.len() > PREFIX.len()) && (test.substr(0, PREFIX.len()) == {PREFIX, "_"});
    end
    if (active) begin
      if (!$value$plusargs("vectors=%s", directory)) begin
        directory = "build/fft/vectors";
      end
      load(directory);
      if ($value$plusargs("seed=%d", seed)) begin
        void'($urandom(seed));
      end

      // Points offered during reset must leave no trace
      for (int clock = 0; clock < RESET_CLOCKS; clock++) begin
        @(posedge clk);
        stream_in.valid <= 1'b1;
        stream_in.re    <= W_IN'($urandom);
        stream_in.im    <= W_IN'($urandom);
        stream_in.first <= 1'b1;
        stream_in.last  <= 1'b1;
      end
      @(posedge clk);
      stream_in.valid <= 1'b0;
      stream_in.first <= 1'b0;
      stream_in.last  <= 1'b0;
      while (!rst_n) begin
        @(posedge clk);
      end

      // Reset in mid-traffic, while a transform is partly out
      if (test == {PREFIX, "_reset"} || test == {PREFIX, "_reset_one"}) begin
        automatic int reset_clocks = test == {PREFIX, "_reset_one"} ? 1 : RESET_CLOCKS;
        for (int point = 0; point < 5 * POINTS / 2 + reset_clocks; point++) begin
          @(posedge clk);
          stream_in.valid <= 1'b1;
          stream_in.re    <= W_IN'($urandom);
          stream_in.im    <= W_IN'($urandom);
          stream_in.first <= (point % POINTS) == 0;
          stream_in.last  <= (point % POINTS) == POINTS - 1;
          reset_request   <= point >= 5 * POINTS / 2;
        end
        @(posedge clk);
        stream_in.valid <= 1'b0;
        reset_request   <= 1'b0;
      end
      checking = 1'b1;

      foreach (gap_queue[point]) begin
        for (int idle = 0; idle < gap_queue[point]; idle++) begin
          @(posedge clk);
          stream_in.valid <= 1'b0;
        end
        @(posedge clk);
        stream_in.valid <= 1'b1;
        stream_in.re    <= W_IN'(re_queue[point]);
        stream_in.im    <= W_IN'(im_queue[point]);
        stream_in.index <= INDEX_W'(point % POINTS);
        stream_in.first <= (point % POINTS) == 0;
        stream_in.last  <= (point % POINTS) == POINTS - 1;
        stream_in.tag   <= TAG_W'(tag_queue[point]);
      end
      @(posedge clk);
      stream_in.valid <= 1'b0;

      // The engine must flush by itself with no further input
      while (received < want_re.size()) begin
        @(posedge clk);
      end
      repeat (2 * LATENCY) @(posedge clk);
      finish();
    end
  end

  // ===========================================================================
  // Monitor
  // ===========================================================================

  initial begin
    received     = 0;
    mismatches   = 0;
    latency_min  = 32'h7fff_ffff;
    latency_max  = 0;
    complete_max = 0;
    run_length   = 0;
    run_max      = 0;
  end

  always @(posedge clk) begin
    if (active && rst_n && checking) begin
      if (stream_in.valid && stream_in.first) begin
        first_in.push_back(cycle);
      end
      if (stream_in.valid && stream_in.last) begin
        last_in.push_back(cycle);
      end
      run_length = stream_out.valid ? run_length + 1 : 0;
      run_max    = (run_length > run_max) ? run_length : run_max;
      if (stream_out.valid) begin
        check_point();
      end
    end
  end

  function automatic void check_point();
    int got_re;
    int got_im;
    int latency;
    int complete;
    got_re = int'(stream_out.re);
    got_im = int'(stream_out.im);
    if (received >= want_re.size()) begin
      report("extra output point", 0, 0, 0, 0);
    end else if (int'(stream_out.index) != want_index[received] ||
                 got_re != want_re[received] || got_im != want_im[received] ||
                 int'(stream_out.tag) != want_tag[received] ||
                 stream_out.first != (received % POINTS == 0) ||
                 stream_out.last != (received % POINTS == POINTS - 1)) begin
      report("mismatch", want_index[received], want_re[received], want_im[received],
             want_tag[received]);
    end
    if (stream_out.last) begin
      latency  = int'(cycle - last_in.pop_front());
      complete = int'(cycle - first_in.pop_front());
      latency_min  = (latency < latency_min) ? latency : latency_min;
      latency_max  = (latency > latency_max) ? latency : latency_max;
      complete_max = (complete > complete_max) ? complete : complete_max;
    end
    received++;
  endfunction

  function automatic void report(string what, int index, int re, int im, int tag);
    mismatches++;
    if (mismatches <= MAX_REPORTS) begin
      $display("%s point %0d transform %0d: expected index %0d (%0d, %0d) tag %0d, got index %0d (%0d, %0d) tag %0d first %b last %b",
               what, received % POINTS, received / POINTS, index, re, im, tag,
               stream_out.index, int'(stream_out.re), int'(stream_out.im), stream_out.tag,
               stream_out.first, stream_out.last);
    end
  endfunction

  // ===========================================================================
  // Verdict
  // ===========================================================================

  task automatic finish();
    $display("%s: %0d points, latency from last input %0d to %0d clocks (specified %0d)",
             test, received, latency_min, latency_max, LATENCY);
    $display("%s: last output at most %0d clocks after the first input of its transform",
             test, complete_max);
    $display("%s: longest run of output points %0d", test, run_max);
    if (mismatches != 0) begin
      $fatal(1, "%s: %0d wrong or extra output points", test, mismatches);
    end
    if (latency_min != LATENCY || latency_max != LATENCY) begin
      $fatal(1, "%s: latency differs from the specified %0d clocks", test, LATENCY);
    end
    if (test == {PREFIX, "_back_to_back"} && run_max != want_re.size()) begin
      $fatal(1, "%s: output not sustained at one point per clock", test);
    end
    $display("TEST PASSED %s", test);
    $finish;
  endtask

endmodule
