// =============================================================================
// tb_fft.sv : FFT engine testbench, three instances of the chain
// =============================================================================

module tb_fft;

  import gdc_pkg::*;
  import gdc_tx_pkg::*;

  localparam int WATCHDOG_CLOCKS = 2_000_000;

  // Latency from the last input point to the last output point, as specified
  localparam int LATENCY_256  = 540;
  localparam int LATENCY_1024 = 1055;
  localparam int LATENCY_128  = 283;

  // With PIPELINE every butterfly stage takes one clock more
  localparam int PIPE_128  = LATENCY_128 + 7;
  localparam int PIPE_256  = LATENCY_256 + 8;
  localparam int PIPE_1024 = LATENCY_1024 + 10;

  logic        clk;
  logic        rst_n;
  logic        power_on_n;
  logic [7:0]  reset_request;
  logic [63:0] cycle;
  string       test;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    power_on_n = 1'b0;
    repeat (10) @(posedge clk);
    power_on_n <= 1'b1;
  end

  assign rst_n = power_on_n && !(|reset_request);

  initial begin
    cycle = '0;
    if (!$value$plusargs("test=%s", test)) begin
      $fatal(1, "no +test given");
    end
    if (test.substr(0, 6) != "fft256_" && test.substr(0, 7) != "fft1024_" &&
        test.substr(0, 6) != "fft128_" && test.substr(0, 7) != "even256_" &&
        test.substr(0, 8) != "even1024_" && test.substr(0, 7) != "pipe128_" &&
        test.substr(0, 7) != "pipe256_" && test.substr(0, 8) != "pipe1024_") begin
      $fatal(1, "unknown test %s", test);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 64'(WATCHDOG_CLOCKS)) begin
      $fatal(1, "watchdog: %s still running after %0d clocks", test, WATCHDOG_CLOCKS);
    end
  end

  tb_fft_harness #(
    .PREFIX        ("fft256"),
    .POINTS        (FFT256_POINTS),
    .INVERSE       (1'b1),
    .W_IN          (FOLD_W),
    .W             (FFT256_W),
    .W_OUT         (SUB_W),
    .OUT_SHIFT     (SUB_SHIFT),
    .SHIFTS        (32'(FFT256_SHIFTS)),
    .NATURAL_ORDER (1'b1),
    .LATENCY       (LATENCY_256)
  ) u_fft256 (
    .clk           (clk),
    .rst_n         (rst_n),
    .cycle         (cycle),
    .reset_request (reset_request[0])
  );

  tb_fft_harness #(
    .PREFIX        ("fft1024"),
    .POINTS        (FFT1024_POINTS),
    .INVERSE       (1'b0),
    .W_IN          (SUB_W),
    .W             (FFT1024_W),
    .W_OUT         (SPEC_W),
    .OUT_SHIFT     (SPEC_SHIFT),
    .SHIFTS        (32'(FFT1024_SHIFTS)),
    .NATURAL_ORDER (1'b0),
    .LATENCY       (LATENCY_1024)
  ) u_fft1024 (
    .clk           (clk),
    .rst_n         (rst_n),
    .cycle         (cycle),
    .reset_request (reset_request[1])
  );

  tb_fft_harness #(
    .PREFIX        ("fft128"),
    .POINTS        (FFT128_POINTS),
    .INVERSE       (1'b1),
    .W_IN          (WINDOW_W),
    .W             (FFT128_W),
    .W_OUT         (MF_W),
    .OUT_SHIFT     (MF_SHIFT),
    .SHIFTS        (32'(FFT128_SHIFTS)),
    .NATURAL_ORDER (1'b1),
    .LATENCY       (LATENCY_128)
  ) u_fft128 (
    .clk           (clk),
    .rst_n         (rst_n),
    .cycle         (cycle),
    .reset_request (reset_request[2])
  );

  // Ties to even, on the receiver's 256-point set for its output rounding
  // and on the transmitter's 1,024-point set
  tb_fft_harness #(
    .PREFIX        ("even256"),
    .POINTS        (FFT256_POINTS),
    .INVERSE       (1'b1),
    .W_IN          (FOLD_W),
    .W             (FFT256_W),
    .W_OUT         (SUB_W),
    .OUT_SHIFT     (SUB_SHIFT),
    .SHIFTS        (32'(FFT256_SHIFTS)),
    .NATURAL_ORDER (1'b1),
    .ROUND_EVEN    (1'b1),
    .LATENCY       (LATENCY_256)
  ) u_even256 (
    .clk           (clk),
    .rst_n         (rst_n),
    .cycle         (cycle),
    .reset_request (reset_request[3])
  );

  tb_fft_harness #(
    .PREFIX        ("even1024"),
    .POINTS        (TX_SPEC_BINS),
    .INVERSE       (1'b1),
    .W_IN          (TX_POOL_W),
    .W             (TX_FFT1024_W),
    .W_OUT         (TX_SUB_W),
    .OUT_SHIFT     (TX_SUB_SHIFT),
    .SHIFTS        (32'(TX_FFT1024_SHIFTS)),
    .NATURAL_ORDER (1'b0),
    .ROUND_EVEN    (1'b1),
    .LATENCY       (LATENCY_1024)
  ) u_even1024 (
    .clk           (clk),
    .rst_n         (rst_n),
    .cycle         (cycle),
    .reset_request (reset_request[4])
  );

  // The transmitter's sets with a register in every butterfly stage
  tb_fft_harness #(
    .PREFIX        ("pipe128"),
    .POINTS        (TX_JOB_POINTS),
    .INVERSE       (1'b0),
    .W_IN          (TX_MOD_W),
    .W             (TX_FFT128_W),
    .W_OUT         (TX_CHAN_BIN_W),
    .OUT_SHIFT     (TX_CHAN_BIN_SHIFT),
    .SHIFTS        (32'(TX_FFT128_SHIFTS)),
    .NATURAL_ORDER (1'b1),
    .PIPELINE      (1'b1),
    .LATENCY       (PIPE_128)
  ) u_pipe128 (
    .clk           (clk),
    .rst_n         (rst_n),
    .cycle         (cycle),
    .reset_request (reset_request[5])
  );

  tb_fft_harness #(
    .PREFIX        ("pipe256"),
    .POINTS        (TX_BANK_BRANCHES),
    .INVERSE       (1'b1),
    .W_IN          (TX_SUB_W),
    .W             (TX_FFT256_W),
    .W_OUT         (TX_HIST_W),
    .OUT_SHIFT     (TX_HIST_SHIFT),
    .SHIFTS        (32'(TX_FFT256_SHIFTS)),
    .NATURAL_ORDER (1'b1),
    .PIPELINE      (1'b1),
    .LATENCY       (PIPE_256)
  ) u_pipe256 (
    .clk           (clk),
    .rst_n         (rst_n),
    .cycle         (cycle),
    .reset_request (reset_request[6])
  );

  tb_fft_harness #(
    .PREFIX        ("pipe1024"),
    .POINTS        (TX_SPEC_BINS),
    .INVERSE       (1'b1),
    .W_IN          (TX_POOL_W),
    .W             (TX_FFT1024_W),
    .W_OUT         (TX_SUB_W),
    .OUT_SHIFT     (TX_SUB_SHIFT),
    .SHIFTS        (32'(TX_FFT1024_SHIFTS)),
    .NATURAL_ORDER (1'b0),
    .ROUND_EVEN    (1'b1),
    .PIPELINE      (1'b1),
    .LATENCY       (PIPE_1024)
  ) u_pipe1024 (
    .clk           (clk),
    .rst_n         (rst_n),
    .cycle         (cycle),
    .reset_request (reset_request[7])
  );

endmodule
