// =============================================================================
// tb_ram.sv : unit testbench of the single-port RAM wrapper
// =============================================================================

module tb_ram;

  import gdc_pkg::*;

  localparam int OPERATIONS = 40_000;
  localparam int POOL       = 512;
  localparam int WATCHDOG   = 400_000;

  logic clk = 1'b0;

  always #1 clk = !clk;

  string test_name;
  int    seed;
  int    errors = 0;
  int    reads  = 0;

  // ===========================================================================
  // Devices under test
  // ===========================================================================

  // Each case sees the same request stream, cut to its own address width
  typedef struct packed {
    logic        enable;
    logic        write;
    logic [16:0] address;
    logic [45:0] data;
  } request_t;

  request_t request;

  localparam int CASES = 5;

  // Sub-band bank, a distributed pool buffer and its plain twin, and two
  // flop arrays
  localparam int CASE_DEPTH [CASES] = '{131072, 1024, 1024, 64, 64};
  localparam int CASE_WIDTH [CASES] = '{36, 46, 46, 46, 46};
  localparam bit CASE_SPREAD [CASES] = '{1'b1, 1'b1, 1'b0, 1'b1, 1'b0};

  logic [45:0] read_data [CASES];

  gdc_ram_sp #(
    .DEPTH       (CASE_DEPTH[0]),
    .WIDTH       (CASE_WIDTH[0]),
    .MACRO       ("2048x39"),
    .DISTRIBUTED (CASE_SPREAD[0])
  ) u_bank (
    .clk        (clk),
    .enable     (request.enable),
    .write      (request.write),
    .address    (request.address),
    .write_data (request.data[35:0]),
    .read_data  (read_data[0][35:0])
  );

  assign read_data[0][45:36] = '0;

  gdc_ram_sp #(
    .DEPTH       (CASE_DEPTH[1]),
    .WIDTH       (CASE_WIDTH[1]),
    .MACRO       ("256x32"),
    .DISTRIBUTED (CASE_SPREAD[1])
  ) u_pool_spread (
    .clk        (clk),
    .enable     (request.enable),
    .write      (request.write),
    .address    (request.address[9:0]),
    .write_data (request.data),
    .read_data  (read_data[1])
  );

  gdc_ram_sp #(
    .DEPTH       (CASE_DEPTH[2]),
    .WIDTH       (CASE_WIDTH[2]),
    .MACRO       ("256x32"),
    .DISTRIBUTED (CASE_SPREAD[2])
  ) u_pool_plain (
    .clk        (clk),
    .enable     (request.enable),
    .write      (request.write),
    .address    (request.address[9:0]),
    .write_data (request.data),
    .read_data  (read_data[2])
  );

  gdc_ram_sp #(
    .DEPTH       (CASE_DEPTH[3]),
    .WIDTH       (CASE_WIDTH[3]),
    .MACRO       ("256x32"),
    .DISTRIBUTED (CASE_SPREAD[3])
  ) u_flops_spread (
    .clk        (clk),
    .enable     (request.enable),
    .write      (request.write),
    .address    (request.address[5:0]),
    .write_data (request.data),
    .read_data  (read_data[3])
  );

  gdc_ram_sp #(
    .DEPTH       (CASE_DEPTH[4]),
    .WIDTH       (CASE_WIDTH[4]),
    .MACRO       ("256x32"),
    .DISTRIBUTED (CASE_SPREAD[4])
  ) u_flops_plain (
    .clk        (clk),
    .enable     (request.enable),
    .write      (request.write),
    .address    (request.address[5:0]),
    .write_data (request.data),
    .read_data  (read_data[4])
  );

  // ===========================================================================
  // Reference
  // ===========================================================================

  // Expected word of each case, queued by the clock at which it is due
  logic [45:0] model [CASES][int];
  logic [45:0] expected [CASES][int];
  int          cycle = 0;

  function automatic logic [45:0] cut(input int index, input logic [45:0] value);
    return value & ((46'(1) << CASE_WIDTH[index]) - 1);
  endfunction

  function automatic int cut_address(input int index, input logic [16:0] address);
    return int'(address) % CASE_DEPTH[index];
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int index = 0; index < CASES; index++) begin
      int due;
      int address;
      due     = cycle + ram_read_latency(CASE_SPREAD[index]);
      address = cut_address(index, request.address);
      if (request.enable && request.write) begin
        model[index][address] = cut(index, request.data);
      end else if (request.enable && model[index].exists(address)) begin
        expected[index][due] = model[index][address];
      end
      if (expected[index].exists(cycle)) begin
        reads++;
        if (read_data[index] !== expected[index][cycle]) begin
          errors++;
          if (errors <= 10) begin
            $display("case %0d clock %0d: read %h, expected %h", index, cycle, read_data[index],
                     expected[index][cycle]);
          end
        end
        expected[index].delete(cycle);
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Addresses spread over every row of the bank, and every row of the others
  logic [16:0] pool_address [POOL];

  task automatic drive(input int operations, input int idle_percent);
    for (int step = 0; step < operations; step++) begin
      request.enable  <= ($urandom_range(99) >= idle_percent);
      request.write   <= $urandom_range(2) == 0;
      request.address <= pool_address[$urandom_range(POOL - 1)];
      request.data    <= {$urandom, $urandom};
      @(posedge clk);
    end
    request.enable <= 1'b0;
    repeat (16) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random_access";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    for (int index = 0; index < POOL; index++) begin
      pool_address[index] = 17'($urandom);
    end
    request = '0;
    repeat (4) @(posedge clk);

    case (test_name)
      "random_access": drive(OPERATIONS, 20);
      "back_to_back":  drive(OPERATIONS, 0);
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (reads < OPERATIONS / 10) begin
      $fatal(1, "TEST FAILED %s with only %0d checked reads", test_name, reads);
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED %s with %0d errors", test_name, errors);
    end
    $display("TEST PASSED %s (%0d reads checked)", test_name, reads);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired in %s", test_name);
  end

endmodule
