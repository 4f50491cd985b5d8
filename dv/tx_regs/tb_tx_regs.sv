// =============================================================================
// tb_tx_regs.sv : transmit register file testbench
// =============================================================================

module tb_tx_regs;

  import gdc_pkg::*;
  import gdc_tx_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int UNDERRUN_W      = 7;

  // Register map of the transmitter specification
  localparam logic [15:0] ID                    = 16'h0000;
  localparam logic [15:0] CTRL                  = 16'h0004;
  localparam logic [15:0] COMMIT                = 16'h0008;
  localparam logic [15:0] COMMIT_STATUS         = 16'h000C;
  localparam logic [15:0] IRQ_STATUS            = 16'h0010;
  localparam logic [15:0] IRQ_ENABLE            = 16'h0014;
  localparam logic [15:0] RECORD_DROP_COUNT     = 16'h0020;
  localparam logic [15:0] UNDERRUN_COUNT        = 16'h0024;
  localparam logic [15:0] SUBBAND_OVERRUN_COUNT = 16'h0028;
  localparam logic [15:0] CLIP_COUNT            = 16'h002C;
  localparam logic [15:0] UNDERFLOW_COUNT       = 16'h0030;
  localparam logic [15:0] OUT_SCALE             = 16'h0040;
  localparam logic [15:0] EVENT_DATA            = 16'h0050;
  localparam logic [15:0] EVENT_STATUS          = 16'h0054;
  localparam logic [15:0] CHAN_INDEX            = 16'h0060;
  localparam logic [15:0] CHAN_DATA0            = 16'h0064;
  localparam logic [15:0] CHAN_DATA1            = 16'h0068;
  localparam logic [15:0] CHAN_DATA2            = 16'h006C;
  localparam logic [15:0] STATUS_INDEX          = 16'h0070;
  localparam logic [15:0] STATUS_DATA0          = 16'h0074;
  localparam logic [15:0] STATUS_DATA1          = 16'h0078;
  localparam logic [15:0] PROFILE_INDEX         = 16'h0080;
  localparam logic [15:0] PROFILE_DATA          = 16'h0084;
  localparam logic [15:0] PFB_COEF_INDEX        = 16'h0088;
  localparam logic [15:0] PFB_COEF_DATA         = 16'h008C;
  localparam logic [15:0] PULSE_INDEX           = 16'h0090;
  localparam logic [15:0] PULSE_DATA            = 16'h0094;

  localparam logic [31:0] ID_VALUE = 32'h4754_0100;

  // IRQ_STATUS bits
  localparam int BIT_APPLIED   = 0;
  localparam int BIT_REJECTED  = 1;
  localparam int BIT_UNDERRUN  = 2;
  localparam int BIT_DROP      = 3;
  localparam int BIT_OVERRUN   = 4;
  localparam int BIT_CLIP      = 5;
  localparam int BIT_UNDERFLOW = 6;
  localparam int BIT_PENDING   = 7;
  localparam int BIT_LOST      = 8;
  localparam int BIT_BURST     = 9;

  // Event kinds
  localparam logic [3:0] KIND_BURST_START = 4'd1;
  localparam logic [3:0] KIND_APPLIED     = 4'd2;
  localparam logic [3:0] KIND_REJECTED    = 4'd3;
  localparam logic [3:0] KIND_UNDERRUN    = 4'd4;
  localparam logic [3:0] KIND_BURST_END   = 4'd5;
  localparam logic [3:0] KIND_DROP        = 4'd6;
  localparam logic [3:0] KIND_OVERRUN     = 4'd7;
  localparam logic [3:0] KIND_CLIP        = 4'd8;
  localparam logic [3:0] KIND_UNDERFLOW   = 4'd9;

  localparam int QUEUE_DEPTH = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ===========================================================================
  // Design under test and unit stubs
  // ===========================================================================

  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0]  pstrb = '0;
  logic [2:0]  pprot = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  logic                       run;
  logic [TX_SCALE_W-1:0]      out_scale;
  logic                       commit_request;
  logic                       commit_pending = 1'b0;
  logic                       commit_applied = 1'b0;
  logic                       commit_rejected = 1'b0;
  logic [3:0]                 reject_reason = '0;
  logic [CHANNEL_FIELD_W-1:0] reject_index = '0;
  logic                       record_drop = 1'b0;
  logic                       underrun_valid = 1'b0;
  logic [UNDERRUN_W-1:0]      underrun_symbols = '0;
  logic                       overrun_pulse = 1'b0;
  logic                       clip_pulse = 1'b0;
  logic                       underflow_pulse = 1'b0;
  logic                       clip_flag = 1'b0;
  logic                       underflow_flag = 1'b0;
  logic                       clip_clear;
  logic                       underflow_clear;

  gdc_event_if   input_event (.clk(clk));
  gdc_event_if   modulator_event (.clk(clk));
  gdc_event_if   scheduler_event (.clk(clk));
  gdc_event_if   subband_event (.clk(clk));
  gdc_event_if   bank_event (.clk(clk));
  gdc_tx_done_if status_store (.clk(clk));

  gdc_access_if #(.INDEX_W(CHAN_INDEX_W),        .DATA_W(REG_W)) chan_access (.clk(clk));
  gdc_access_if #(.INDEX_W(STATUS_INDEX_W),      .DATA_W(REG_W)) status_access (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PROFILE_INDEX_W),  .DATA_W(REG_W)) profile_access (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PFB_COEF_INDEX_W), .DATA_W(REG_W)) coef_access (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PULSE_INDEX_W),    .DATA_W(REG_W)) pulse_access (.clk(clk));

  gdc_tx_regs #(
    .UNDERRUN_W (UNDERRUN_W)
  ) u_dut (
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
    .status_store     (status_store),
    .chan_access      (chan_access),
    .status_access    (status_access),
    .profile_access   (profile_access),
    .coef_access      (coef_access),
    .pulse_access     (pulse_access)
  );

  tb_tx_regs_unit u_chan    (.clk(clk), .rst_n(rst_n), .access(chan_access));
  tb_tx_regs_unit u_status  (.clk(clk), .rst_n(rst_n), .access(status_access));
  tb_tx_regs_unit u_profile (.clk(clk), .rst_n(rst_n), .access(profile_access));
  tb_tx_regs_unit u_coef    (.clk(clk), .rst_n(rst_n), .access(coef_access));
  tb_tx_regs_unit u_pulse   (.clk(clk), .rst_n(rst_n), .access(pulse_access));

  // ===========================================================================
  // Checks that hold in every test
  // ===========================================================================

  string test_name;
  int    seed;
  int    power_up_clocks;
  int    errors = 0;
  int    cycle = 0;
  int    commit_requests = 0;
  int    watchdog = WATCHDOG_CYCLES;

  task automatic fail(input string message);
    errors++;
    $error("%s: cycle %0d: %s", test_name, cycle, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $fatal(1, "%s: watchdog expired", test_name);
    end
    if (rst_n) begin
      commit_requests += int'(commit_request);
    end
  end

  always @(negedge clk) begin
    if (!rst_n && pready) begin
      fail("pready high in reset");
    end
  end

  // irq is the registered OR of the enabled status bits
  logic [31:0] status_seen;
  logic [31:0] enable_seen;

  always @(posedge clk) begin
    if (rst_n && irq !== ((status_seen & enable_seen) != 0)) begin
      fail("irq differs from the status and enables of the clock before");
    end
    status_seen <= 32'(u_dut.irq_status);
    enable_seen <= 32'(u_dut.irq_enable);
    if (!rst_n) begin
      status_seen <= '0;
      enable_seen <= '0;
    end
  end

  // ===========================================================================
  // APB requester
  // ===========================================================================

  logic [31:0] last_rdata;
  bit          last_error;
  int          last_waits;

  // Called at a negedge, returns at the negedge after the transfer
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'($urandom);
    pprot   = 3'($urandom);
    @(negedge clk);
    penable    = 1'b1;
    last_waits = 0;
    while (!pready) begin
      @(negedge clk);
      last_waits++;
      if (last_waits > 5000) begin
        $fatal(1, "%s: transfer to %h never completed", test_name, addr);
      end
    end
    last_rdata = prdata;
    last_error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data);
    apb(1'b1, addr, data, 4'hF);
    if (last_error) begin
      fail($sformatf("write %h to %h refused", data, addr));
    end
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data);
    apb(1'b0, addr, '0, 4'h0);
    data = last_rdata;
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected,
                             input bit error = 1'b0);
    apb(1'b0, addr, '0, 4'h0);
    if (last_error !== error || last_rdata !== expected) begin
      fail($sformatf("read %h: %h error %0b, expected %h error %0b", addr, last_rdata,
                     last_error, expected, error));
    end
  endtask

  task automatic expect_write(input logic [15:0] addr, input logic [31:0] data,
                              input bit error, input logic [3:0] strb = 4'hF);
    apb(1'b1, addr, data, strb);
    if (last_error !== error) begin
      fail($sformatf("write %h to %h strobes %h: error %0b, expected %0b", data, addr, strb,
                     last_error, error));
    end
  endtask

  task automatic expect_waits(input logic [15:0] addr, input int expected);
    if (last_waits != expected) begin
      fail($sformatf("transfer to %h had %0d wait states, expected %0d", addr, last_waits,
                     expected));
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // ===========================================================================
  // Unit models
  // ===========================================================================

  // Events: one post per source and clock, dropped after the clock
  task automatic post(input int source, input logic [3:0] kind, input logic [27:0] info);
    event_t entry;
    entry = event_t'({kind, info});
    case (source)
      0: begin input_event.valid     <= 1'b1; input_event.entry     <= entry; end
      1: begin modulator_event.valid <= 1'b1; modulator_event.entry <= entry; end
      2: begin scheduler_event.valid <= 1'b1; scheduler_event.entry <= entry; end
      3: begin subband_event.valid   <= 1'b1; subband_event.entry   <= entry; end
      default: begin bank_event.valid <= 1'b1; bank_event.entry    <= entry; end
    endcase
  endtask

  always @(posedge clk) begin
    input_event.valid     <= 1'b0;
    modulator_event.valid <= 1'b0;
    scheduler_event.valid <= 1'b0;
    subband_event.valid   <= 1'b0;
    bank_event.valid      <= 1'b0;
    record_drop           <= 1'b0;
    underrun_valid        <= flood;
    if (flood) begin
      underrun_symbols <= '1;
    end
    overrun_pulse         <= 1'b0;
    clip_pulse            <= 1'b0;
    underflow_pulse       <= 1'b0;
  end

  initial begin
    input_event.valid     = 1'b0;
    modulator_event.valid = 1'b0;
    scheduler_event.valid = 1'b0;
    subband_event.valid   = 1'b0;
    bank_event.valid      = 1'b0;
    input_event.entry     = '0;
    modulator_event.entry = '0;
    scheduler_event.entry = '0;
    subband_event.entry   = '0;
    bank_event.entry      = '0;
    status_store.valid    = 1'b0;
    status_store.channel  = '0;
    status_store.status   = '0;
  end

  // Underrun reports of the largest size in every clock
  bit flood = 1'b0;

  // Sticky bank flags answer the clear pulses as the bank does
  bit clip_event = 1'b0;
  bit underflow_event = 1'b0;

  always @(posedge clk) begin
    if (clip_event) begin
      clip_flag <= 1'b1;
    end else if (clip_clear) begin
      clip_flag <= 1'b0;
    end
    if (underflow_event) begin
      underflow_flag <= 1'b1;
    end else if (underflow_clear) begin
      underflow_flag <= 1'b0;
    end
  end

  // Scheduler commit model: pending from the request for a set time
  int  commit_time = 20;
  bit  commit_reject = 1'b0;
  int  commit_countdown = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_pending   <= 1'b0;
      commit_applied   <= 1'b0;
      commit_rejected  <= 1'b0;
      reject_reason    <= '0;
      reject_index     <= '0;
      commit_countdown = 0;
    end else if (commit_request) begin
      commit_pending   <= 1'b1;
      commit_countdown = commit_time;
    end else if (commit_pending) begin
      if (commit_countdown == 0) begin
        commit_pending  <= 1'b0;
        commit_applied  <= !commit_reject;
        commit_rejected <= commit_reject;
        reject_reason   <= commit_reject ? 4'd6 : 4'd0;
        reject_index    <= commit_reject ? 11'(1234 % CHANNELS) : 11'd0;
      end else begin
        commit_countdown--;
      end
    end
  end

  task automatic set_latency(input int latency);
    u_chan.max_latency    = latency;
    u_status.max_latency  = latency;
    u_profile.max_latency = latency;
    u_coef.max_latency    = latency;
    u_pulse.max_latency   = latency;
  endtask

  task automatic reset_dut(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  // ===========================================================================
  // Reference register map
  // ===========================================================================

  typedef struct {
    logic [15:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
    int          limit;
  } rw_reg_t;

  rw_reg_t rw_regs [$];

  function automatic void build_map();
    rw_regs.push_back('{CTRL,           32'h0000_0001, 32'h0000_0000, 0});
    rw_regs.push_back('{IRQ_ENABLE,     32'h0000_03FF, 32'h0000_0000, 0});
    rw_regs.push_back('{OUT_SCALE,      32'h0000_FFFF, 32'h0000_1000, 0});
    rw_regs.push_back('{CHAN_INDEX,     32'h0000_07FF, 32'h0000_0000, CHANNELS});
    rw_regs.push_back('{STATUS_INDEX,   32'h0000_07FF, 32'h0000_0000, CHANNELS});
    rw_regs.push_back('{PROFILE_INDEX,  32'h0000_03FF, 32'h0000_0000, 1024});
    rw_regs.push_back('{PFB_COEF_INDEX, 32'h0000_0FFF, 32'h0000_0000, 3072});
    rw_regs.push_back('{PULSE_INDEX,    32'h0000_01FF, 32'h0000_0000, 512});
  endfunction

  task automatic check_reset_values();
    foreach (rw_regs[index]) begin
      expect_read(rw_regs[index].addr, rw_regs[index].reset);
    end
    expect_read(ID, ID_VALUE);
    expect_read(COMMIT, 32'h0);
    expect_read(COMMIT_STATUS, 32'h0);
    expect_read(IRQ_STATUS, 32'h0);
    expect_read(RECORD_DROP_COUNT, 32'h0);
    expect_read(UNDERRUN_COUNT, 32'h0);
    expect_read(SUBBAND_OVERRUN_COUNT, 32'h0);
    expect_read(CLIP_COUNT, 32'h0);
    expect_read(UNDERFLOW_COUNT, 32'h0);
    expect_read(EVENT_STATUS, 32'h0);
    expect_read(EVENT_DATA, 32'h0);
    expect_read(STATUS_DATA1, 32'h0);
    if (run !== 1'b0 || out_scale !== 16'h1000) begin
      fail("run or out_scale not at reset value");
    end
  endtask

  function automatic logic [31:0] sign_extend(input logic [31:0] value, input int width);
    logic [31:0] mask;
    mask = (32'd1 << width) - 1;
    return value[width-1] ? (value | ~mask) : (value & mask);
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Reset values, a transfer set up in reset and one in the first clock after
  task automatic test_reset();
    reset_dut(4);
    idle(2);
    check_reset_values();

    // Setup in the last clock of reset: one wait state more than a direct read
    @(negedge clk);
    rst_n   <= 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = ID;
    @(negedge clk);
    rst_n   <= 1'b1;
    penable = 1'b1;
    last_waits = 0;
    while (!pready) begin
      @(negedge clk);
      last_waits++;
      if (last_waits > 10) begin
        $fatal(1, "transfer set up in reset never completed");
      end
    end
    if (last_waits != 1 || prdata !== ID_VALUE || pslverr !== 1'b0) begin
      fail($sformatf("transfer set up in reset: %0d waits, data %h", last_waits, prdata));
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;

    // Setup in the first clock after reset: no wait state
    rst_n <= 1'b0;
    idle(3);
    rst_n <= 1'b1;
    apb(1'b1, OUT_SCALE, 32'h0000_2345, 4'hF);
    if (last_waits != 0 || last_error) begin
      fail($sformatf("write in the first clock after reset: %0d waits, error %0b",
                     last_waits, last_error));
    end
    expect_read(OUT_SCALE, 32'h0000_2345);

    // A unit transfer in the first clock after reset has its usual waits
    rst_n <= 1'b0;
    idle(3);
    rst_n <= 1'b1;
    apb(1'b0, EVENT_STATUS, '0, 4'h0);
    expect_waits(EVENT_STATUS, 2);
    if (last_rdata !== 32'h0 || last_error) begin
      fail("event status read after reset");
    end
    check_reset_values();
  endtask

  // Every read-write register keeps its defined bits, undefined bits read 0
  task automatic test_readwrite();
    reset_dut(3);
    repeat (20) begin
      foreach (rw_regs[index]) begin
        logic [31:0] value;
        value = (rw_regs[index].limit != 0) ? 32'($urandom_range(rw_regs[index].limit - 1))
                                            : $urandom;
        if (rw_regs[index].addr == CTRL) begin
          value = value & 32'hFFFF_FFFE;
        end
        write_reg(rw_regs[index].addr, value);
        expect_read(rw_regs[index].addr, value & rw_regs[index].mask);
        expect_waits(rw_regs[index].addr, 0);
      end
    end
    write_reg(CTRL, 32'hFFFF_FFFF);
    expect_read(CTRL, 32'h1);
    if (run !== 1'b1) begin
      fail("run not set");
    end
    write_reg(OUT_SCALE, 32'hABCD_8765);
    if (out_scale !== 16'h8765) begin
      fail("out_scale output differs from the register");
    end
    write_reg(CTRL, 32'h0);
    if (run !== 1'b0) begin
      fail("run not cleared");
    end
  endtask

  // Error cases of the receiver's register access rules and the transmitter's
  task automatic test_errors();
    logic [15:0] bad [$];
    reset_dut(3);
    write_reg(OUT_SCALE, 32'h0000_0777);

    // Strobes: any low strobe refuses the write
    for (int strb = 0; strb < 15; strb++) begin
      expect_write(OUT_SCALE, 32'h0000_1234, 1'b1, 4'(strb));
      expect_write(PULSE_DATA, 32'h0000_1234, 1'b1, 4'(strb));
    end
    expect_read(OUT_SCALE, 32'h0000_0777);
    expect_read(PULSE_INDEX, 32'h0);
    if (u_pulse.accesses != 0) begin
      fail("a write with low strobes reached the pulse table");
    end

    // Addresses outside the map and unaligned
    bad = '{16'h0018, 16'h001C, 16'h0034, 16'h0038, 16'h003C, 16'h0044, 16'h0058, 16'h007C,
            16'h0098, 16'h0100, 16'hFFFC, 16'h0001, 16'h0006, 16'h0086};
    foreach (bad[index]) begin
      expect_read(bad[index], 32'h0, 1'b1);
      expect_write(bad[index], 32'hFFFF_FFFF, 1'b1);
    end

    // Read-only registers
    expect_write(ID, 32'h0, 1'b1);
    expect_write(COMMIT_STATUS, 32'h0, 1'b1);
    expect_write(EVENT_DATA, 32'h0, 1'b1);
    expect_write(STATUS_DATA0, 32'h0, 1'b1);
    expect_write(STATUS_DATA1, 32'h0, 1'b1);
    if (u_status.accesses != 0) begin
      fail("a refused write reached the status unit");
    end

    // Index limits
    write_reg(CHAN_INDEX, 32'd5);
    expect_write(CHAN_INDEX, 32'(CHANNELS), 1'b1);
    expect_write(CHAN_INDEX, 32'h8000_0000, 1'b1);
    expect_read(CHAN_INDEX, 32'd5);
    write_reg(STATUS_INDEX, 32'd3);
    expect_write(STATUS_INDEX, 32'(CHANNELS), 1'b1);
    expect_read(STATUS_INDEX, 32'd3);
    write_reg(PROFILE_INDEX, 32'd1023);
    expect_write(PROFILE_INDEX, 32'd1024, 1'b1);
    expect_read(PROFILE_INDEX, 32'd1023);
    write_reg(PFB_COEF_INDEX, 32'd3071);
    expect_write(PFB_COEF_INDEX, 32'd3072, 1'b1);
    expect_read(PFB_COEF_INDEX, 32'd3071);
    write_reg(PULSE_INDEX, 32'd511);
    expect_write(PULSE_INDEX, 32'd512, 1'b1);
    expect_write(PULSE_INDEX, 32'h0001_0000, 1'b1);
    expect_read(PULSE_INDEX, 32'd511);

    // Prototype refused while RUN is 1, with no access and no index step
    write_reg(CTRL, 32'h1);
    expect_write(PFB_COEF_DATA, 32'h1, 1'b1);
    expect_read(PFB_COEF_DATA, 32'h0, 1'b1);
    expect_read(PFB_COEF_INDEX, 32'd3071);
    if (u_coef.accesses != 0) begin
      fail("a prototype access reached the bank while RUN was 1");
    end
    write_reg(CTRL, 32'h0);

    // A unit that refuses: pslverr, no index step, read data 0
    u_pulse.refuse = 1'b1;
    u_pulse.memory[511] = 32'h0001_2345;
    expect_read(PULSE_DATA, 32'h0, 1'b1);
    expect_write(PULSE_DATA, 32'h5, 1'b1);
    expect_read(PULSE_INDEX, 32'd511);
    u_pulse.refuse = 1'b0;
    u_chan.refuse = 1'b1;
    expect_write(CHAN_DATA1, 32'h5, 1'b1);
    u_chan.refuse = 1'b0;
  endtask

  // Wait states: 0 direct, 2 plus the unit's latency, 5 plus both for STATUS
  task automatic test_wait_states();
    reset_dut(3);
    for (int latency = 0; latency < 6; latency++) begin
      set_latency(latency);
      apb(1'b0, CHAN_DATA2, '0, 4'h0);
      expect_waits(CHAN_DATA2, 2 + u_chan.last_latency);
      apb(1'b1, PROFILE_DATA, 32'h12, 4'hF);
      expect_waits(PROFILE_DATA, 2 + u_profile.last_latency);
      apb(1'b0, PFB_COEF_DATA, '0, 4'h0);
      expect_waits(PFB_COEF_DATA, 2 + u_coef.last_latency);
      apb(1'b1, PULSE_DATA, 32'h34, 4'hF);
      expect_waits(PULSE_DATA, 2 + u_pulse.last_latency);
      apb(1'b0, EVENT_DATA, '0, 4'h0);
      expect_waits(EVENT_DATA, 2);
      apb(1'b0, EVENT_STATUS, '0, 4'h0);
      expect_waits(EVENT_STATUS, 2);
      apb(1'b0, ID, '0, 4'h0);
      expect_waits(ID, 0);
      apb(1'b0, STATUS_DATA1, '0, 4'h0);
      expect_waits(STATUS_DATA1, 0);
    end

    // STATUS_DATA0 with fixed latency: two fetches one clock apart
    for (int latency = 0; latency < 4; latency++) begin
      u_status.max_latency = 0;
      apb(1'b0, STATUS_DATA0, '0, 4'h0);
      expect_waits(STATUS_DATA0, 5);
    end
    set_latency(0);
  endtask

  // Status bits from events, level bits, enables and the level interrupt
  task automatic test_irq();
    logic [3:0] kinds [10];
    reset_dut(3);
    kinds[BIT_APPLIED]  = KIND_APPLIED;
    kinds[BIT_REJECTED] = KIND_REJECTED;
    kinds[BIT_UNDERRUN] = KIND_UNDERRUN;
    kinds[BIT_DROP]     = KIND_DROP;
    kinds[BIT_OVERRUN]  = KIND_OVERRUN;
    kinds[BIT_BURST]    = KIND_BURST_START;

    foreach (kinds[bit_index]) begin
      if (bit_index inside {BIT_APPLIED, BIT_REJECTED, BIT_UNDERRUN, BIT_DROP, BIT_OVERRUN,
                            BIT_BURST}) begin
        for (int source = 0; source < 5; source++) begin
          @(negedge clk);
          post(source, kinds[bit_index], 28'(source));
          idle(2);
          if (irq !== 1'b0) begin
            fail("irq high with no enable");
          end
          expect_read(IRQ_STATUS, (32'd1 << bit_index) | (32'd1 << BIT_PENDING));
          write_reg(IRQ_ENABLE, 32'd1 << bit_index);
          idle(1);
          if (irq !== 1'b1) begin
            fail($sformatf("irq low with bit %0d enabled", bit_index));
          end
          write_reg(IRQ_STATUS, 32'd1 << bit_index);
          idle(1);
          if (irq !== 1'b0) begin
            fail($sformatf("irq high after bit %0d was cleared", bit_index));
          end
          write_reg(IRQ_ENABLE, 32'h0);
          apb(1'b0, EVENT_DATA, '0, 4'h0);
          if (last_rdata !== {kinds[bit_index], 28'(source)}) begin
            fail($sformatf("event %h read, expected %h", last_rdata,
                           {kinds[bit_index], 28'(source)}));
          end
        end
      end
    end

    // Burst end sets BURST as well; clip and underflow events set no bit by themselves
    @(negedge clk);
    post(1, KIND_BURST_END, 28'h5);
    post(4, KIND_CLIP, 28'h0);
    post(3, KIND_UNDERFLOW, 28'h0);
    idle(2);
    expect_read(IRQ_STATUS, (32'd1 << BIT_BURST) | (32'd1 << BIT_PENDING));
    write_reg(IRQ_STATUS, 32'hFFFF_FFFF);
    expect_read(IRQ_STATUS, 32'd1 << BIT_PENDING);
    repeat (3) begin
      apb(1'b0, EVENT_DATA, '0, 4'h0);
    end
    idle(1);
    expect_read(IRQ_STATUS, 32'h0);

    // EVENT_PENDING follows the queue and ignores writes
    @(negedge clk);
    post(2, KIND_APPLIED, 28'h0);
    idle(2);
    write_reg(IRQ_STATUS, 32'd1 << BIT_PENDING);
    expect_read(IRQ_STATUS, (32'd1 << BIT_APPLIED) | (32'd1 << BIT_PENDING));
    write_reg(IRQ_ENABLE, 32'd1 << BIT_PENDING);
    idle(1);
    if (irq !== 1'b1) begin
      fail("irq low with EVENT_PENDING enabled");
    end
    apb(1'b0, EVENT_DATA, '0, 4'h0);
    idle(2);
    if (irq !== 1'b0) begin
      fail("irq high after the queue emptied");
    end
    write_reg(IRQ_STATUS, 32'd1 << BIT_APPLIED);

    // Sticky clip and underflow flags show as levels, and a write of 1 clears them
    @(negedge clk);
    clip_event = 1'b1;
    @(negedge clk);
    clip_event = 1'b0;
    idle(1);
    expect_read(IRQ_STATUS, 32'd1 << BIT_CLIP);
    write_reg(IRQ_STATUS, 32'd1 << BIT_UNDERFLOW);
    expect_read(IRQ_STATUS, 32'd1 << BIT_CLIP);
    write_reg(IRQ_STATUS, 32'd1 << BIT_CLIP);
    idle(1);
    if (clip_flag !== 1'b0) begin
      fail("clip flag not cleared by the write of 1");
    end
    expect_read(IRQ_STATUS, 32'h0);
    @(negedge clk);
    underflow_event = 1'b1;
    @(negedge clk);
    underflow_event = 1'b0;
    idle(1);
    write_reg(IRQ_ENABLE, 32'd1 << BIT_UNDERFLOW);
    expect_read(IRQ_STATUS, 32'd1 << BIT_UNDERFLOW);
    if (irq !== 1'b1) begin
      fail("irq low with UNDERFLOW enabled");
    end
    write_reg(IRQ_STATUS, 32'd1 << BIT_UNDERFLOW);
    idle(2);
    if (underflow_flag !== 1'b0 || irq !== 1'b0) begin
      fail("underflow flag or irq not cleared");
    end

    // A status bit set in the clock that a write clears it stays 1
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = IRQ_STATUS;
    pwdata  = 32'd1 << BIT_DROP;
    pstrb   = 4'hF;
    post(0, KIND_DROP, 28'h7);
    @(negedge clk);
    penable = 1'b1;
    psel    = 1'b1;
    while (!pready) @(negedge clk);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    idle(1);
    apb(1'b0, IRQ_STATUS, '0, 4'h0);
    if (last_rdata[BIT_DROP] !== 1'b1) begin
      fail("a status bit set as it was cleared did not stay 1");
    end

    // Bits 31:10 are ignored and read 0
    write_reg(IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_read(IRQ_ENABLE, 32'h0000_03FF);
    write_reg(IRQ_ENABLE, 32'h0);
  endtask

  // A bank flag set in the clock that its clear reaches the bank stays set
  // (Ports and Registers, section 9, taken over by section 12), so the bit
  // reads 1 in every read after the write and irq holds. A clear that no set
  // meets reads 0 in the first read after the write.
  bit irq_watch = 1'b0;

  always @(posedge clk) begin
    if (irq_watch && irq !== 1'b1) begin
      fail("irq fell while the bank flags stayed set");
    end
  end

  // Write of IRQ_STATUS whose clear pulse, one clock after the setup clock,
  // meets a clip or an underflow, followed by four reads back to back
  task automatic clear_meeting_set(input logic [31:0] data, input bit clip, input bit underflow,
                                   input logic [31:0] expected);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = IRQ_STATUS;
    pwdata  = data;
    pstrb   = 4'hF;
    @(negedge clk);
    penable         = 1'b1;
    clip_event      = clip;
    underflow_event = underflow;
    if (!pready || pslverr) begin
      fail($sformatf("write of %h to IRQ_STATUS not completed at once", data));
    end
    @(negedge clk);
    clip_event      = 1'b0;
    underflow_event = 1'b0;
    psel            = 1'b0;
    penable         = 1'b0;
    repeat (4) begin
      expect_read(IRQ_STATUS, expected);
    end
  endtask

  task automatic test_flag_meets_clear();
    logic [31:0] both;
    both = (32'd1 << BIT_CLIP) | (32'd1 << BIT_UNDERFLOW);
    reset_dut(3);
    write_reg(IRQ_ENABLE, both);
    @(negedge clk);
    clip_event      = 1'b1;
    underflow_event = 1'b1;
    @(negedge clk);
    clip_event      = 1'b0;
    underflow_event = 1'b0;
    idle(2);
    expect_read(IRQ_STATUS, both);
    if (irq !== 1'b1) begin
      fail("irq low with both bank flags set and enabled");
    end

    // Each clear is lost to the set that meets it
    irq_watch = 1'b1;
    clear_meeting_set(32'd1 << BIT_CLIP, 1'b1, 1'b0, both);
    clear_meeting_set(32'd1 << BIT_UNDERFLOW, 1'b0, 1'b1, both);
    clear_meeting_set(both, 1'b1, 1'b1, both);
    // A set of the other flag does not keep the cleared one
    clear_meeting_set(32'd1 << BIT_CLIP, 1'b0, 1'b1, 32'd1 << BIT_UNDERFLOW);
    irq_watch = 1'b0;
    if (clip_flag !== 1'b0 || underflow_flag !== 1'b1) begin
      fail("bank flags differ from the clears and sets that met");
    end

    // Clears that no set meets read 0 at once
    @(negedge clk);
    clip_event = 1'b1;
    @(negedge clk);
    clip_event = 1'b0;
    idle(2);
    expect_read(IRQ_STATUS, both);
    write_reg(IRQ_STATUS, 32'd1 << BIT_CLIP);
    expect_read(IRQ_STATUS, 32'd1 << BIT_UNDERFLOW);
    write_reg(IRQ_STATUS, 32'd1 << BIT_UNDERFLOW);
    expect_read(IRQ_STATUS, 32'h0);
    if (irq !== 1'b0) begin
      fail("irq high after both bank flags were cleared");
    end
    write_reg(IRQ_ENABLE, 32'h0);
  endtask

  // Counters: steps, clear by any write, a step in the clearing clock reads 1
  task automatic pulse_counter(input int which, input int symbols);
    case (which)
      0: record_drop <= 1'b1;
      1: begin
        underrun_valid   <= 1'b1;
        underrun_symbols <= UNDERRUN_W'(symbols);
      end
      2: overrun_pulse <= 1'b1;
      3: clip_pulse <= 1'b1;
      default: underflow_pulse <= 1'b1;
    endcase
  endtask

  task automatic test_counters();
    logic [15:0] addresses [5];
    int          expected [5];
    reset_dut(3);
    addresses = '{RECORD_DROP_COUNT, UNDERRUN_COUNT, SUBBAND_OVERRUN_COUNT, CLIP_COUNT,
                  UNDERFLOW_COUNT};

    for (int which = 0; which < 5; which++) begin
      expected[which] = 0;
    end
    repeat (200) begin
      int which;
      int symbols;
      @(negedge clk);
      which   = $urandom_range(4);
      symbols = $urandom_range(64);
      if ($urandom_range(3) != 0) begin
        pulse_counter(which, symbols);
        expected[which] += (which == 1) ? symbols : 1;
      end
    end
    idle(2);
    for (int which = 0; which < 5; which++) begin
      expect_read(addresses[which], 32'(expected[which]));
    end

    // Clear by a write of any value
    for (int which = 0; which < 5; which++) begin
      write_reg(addresses[which], $urandom);
      expect_read(addresses[which], 32'h0);
    end

    // A step in the setup clock of the clearing write reads as the count afterwards
    for (int which = 0; which < 5; which++) begin
      repeat (3) begin
        @(negedge clk);
        pulse_counter(which, 9);
      end
      @(negedge clk);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b1;
      paddr   = addresses[which];
      pwdata  = 32'h0;
      pstrb   = 4'hF;
      pulse_counter(which, 9);
      @(negedge clk);
      penable = 1'b1;
      while (!pready) @(negedge clk);
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      expect_read(addresses[which], (which == 1) ? 32'd9 : 32'd1);
      write_reg(addresses[which], 32'h0);
    end

    // An underrun report of zero symbols counts nothing
    @(negedge clk);
    pulse_counter(1, 0);
    idle(2);
    expect_read(UNDERRUN_COUNT, 32'h0);
  endtask

  // A counter holds at the top of its range. The count is set near the top
  // through the hierarchy, because a walk from zero at 127 a clock takes 34
  // million clocks. The clock after the release counts on from the forced
  // value.
  logic [4:0][31:0] counter_preload;

  task automatic preload_underruns(input logic [31:0] value);
    @(negedge clk);
    counter_preload    = u_dut.counter;
    counter_preload[1] = value;
    force u_dut.counter = counter_preload;
    @(negedge clk);
    release u_dut.counter;
  endtask

  task automatic pulse_underruns(input int pulses, input int symbols);
    repeat (pulses) begin
      @(negedge clk);
      pulse_counter(1, symbols);
    end
    idle(2);
  endtask

  task automatic test_saturation();
    reset_dut(3);

    // Walk from zero
    pulse_underruns(10_000, 127);
    expect_read(UNDERRUN_COUNT, 32'd1_270_000);

    // Carry through bits 8 to 31
    preload_underruns(32'h7FFF_FF00);
    pulse_underruns(4, 127);
    expect_read(UNDERRUN_COUNT, 32'h8000_00FC);

    // Exactly to the top, then one past it
    preload_underruns(32'hFFFF_FF80);
    pulse_underruns(1, 127);
    expect_read(UNDERRUN_COUNT, 32'hFFFF_FFFF);
    pulse_underruns(1, 1);
    expect_read(UNDERRUN_COUNT, 32'hFFFF_FFFF);
    write_reg(UNDERRUN_COUNT, 32'h0);
    preload_underruns(32'hFFFF_FFFE);
    pulse_underruns(1, 127);
    expect_read(UNDERRUN_COUNT, 32'hFFFF_FFFF);

    // Largest reports in every clock, across the top and held there
    write_reg(UNDERRUN_COUNT, 32'h0);
    preload_underruns(32'hFFFF_0000);
    @(negedge clk);
    flood = 1'b1;
    repeat ((32'h1_0000 + 126) / 127 + 10) @(negedge clk);
    flood = 1'b0;
    idle(2);
    expect_read(UNDERRUN_COUNT, 32'hFFFF_FFFF);
    pulse_underruns(1, 5);
    expect_read(UNDERRUN_COUNT, 32'hFFFF_FFFF);
    write_reg(UNDERRUN_COUNT, 32'h0);
    expect_read(UNDERRUN_COUNT, 32'h0);
  endtask

  // Event queue order, full queue and lost flag
  task automatic test_events();
    int          posted;
    logic [31:0] expected [$];
    reset_dut(3);
    expect_read(EVENT_DATA, 32'h0);

    // Five sources in one clock queue in source order
    @(negedge clk);
    for (int source = 0; source < 5; source++) begin
      post(source, 4'(source + 1), 28'(16 * source + 3));
    end
    idle(2);
    expect_read(EVENT_STATUS, 32'd5);
    for (int source = 0; source < 5; source++) begin
      expect_read(EVENT_DATA, {4'(source + 1), 28'(16 * source + 3)});
    end
    expect_read(EVENT_DATA, 32'h0);
    expect_read(EVENT_STATUS, 32'd0);

    // Fill past the depth with random sources; the first 64 are kept
    posted = 0;
    while (posted < QUEUE_DEPTH + 6) begin
      int count;
      @(negedge clk);
      count = $urandom_range(5);
      for (int source = 0; source < 5; source++) begin
        if (source < count) begin
          logic [31:0] entry;
          entry = {4'($urandom_range(9, 1)), 28'($urandom)};
          post(source, entry[31:28], entry[27:0]);
          if (posted < QUEUE_DEPTH) begin
            expected.push_back(entry);
          end
          posted++;
        end
      end
    end
    idle(2);
    expect_read(EVENT_STATUS, 32'h8000_0000 | 32'(QUEUE_DEPTH));
    apb(1'b0, IRQ_STATUS, '0, 4'h0);
    if (last_rdata[BIT_LOST] !== 1'b1 || last_rdata[BIT_PENDING] !== 1'b1) begin
      fail($sformatf("IRQ_STATUS %h after a lost event", last_rdata));
    end

    // LOST is cleared separately in each register
    write_reg(IRQ_STATUS, 32'd1 << BIT_LOST);
    expect_read(EVENT_STATUS, 32'h8000_0000 | 32'(QUEUE_DEPTH));
    write_reg(EVENT_STATUS, 32'h7FFF_FFFF);
    expect_read(EVENT_STATUS, 32'h8000_0000 | 32'(QUEUE_DEPTH));
    write_reg(EVENT_STATUS, 32'h8000_0000);
    expect_read(EVENT_STATUS, 32'(QUEUE_DEPTH));

    // A post meeting the pop of a full queue is still lost
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = EVENT_DATA;
    @(negedge clk);
    penable = 1'b1;
    post(2, KIND_APPLIED, 28'h1);
    while (!pready) @(negedge clk);
    if (prdata !== expected[0]) begin
      fail($sformatf("first event %h, expected %h", prdata, expected[0]));
    end
    void'(expected.pop_front());
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    expect_read(EVENT_STATUS, 32'h8000_0000 | 32'(QUEUE_DEPTH - 1));
    write_reg(EVENT_STATUS, 32'h8000_0000);

    while (expected.size() != 0) begin
      expect_read(EVENT_DATA, expected.pop_front());
    end
    expect_read(EVENT_DATA, 32'h0);
    expect_read(EVENT_STATUS, 32'h0);
  endtask

  // Commit request, result fields and the requests that meet a pending commit
  task automatic test_commit();
    int requests;
    reset_dut(3);
    commit_time = 30;
    requests = commit_requests;
    write_reg(COMMIT, 32'h0);
    idle(3);
    if (commit_requests != requests) begin
      fail("a write with START clear requested a commit");
    end
    write_reg(COMMIT, 32'h1);
    idle(1);
    if (commit_requests != requests + 1) begin
      fail("START did not request one commit");
    end
    expect_read(COMMIT, 32'h1);
    expect_write(COMMIT, 32'h1, 1'b1);
    expect_write(COMMIT, 32'h0, 1'b0);
    expect_write(CHAN_DATA0, 32'h1, 1'b1);
    if (u_chan.accesses != 0) begin
      fail("a CHAN_DATA write during a pending commit reached the shadow table");
    end
    expect_read(CHAN_DATA0, 32'h0);
    while (commit_pending) @(negedge clk);
    idle(2);
    expect_read(COMMIT, 32'h2);
    expect_read(COMMIT_STATUS, 32'h0);
    if (commit_requests != requests + 1) begin
      fail("a refused START requested a commit");
    end

    commit_reject = 1'b1;
    write_reg(COMMIT, 32'hFFFF_FFFF);
    expect_read(COMMIT, 32'h3);
    while (commit_pending) @(negedge clk);
    idle(2);
    expect_read(COMMIT, 32'h4);
    expect_read(COMMIT_STATUS, (32'(1234 % CHANNELS) << 16) | 32'd6);
    commit_reject = 1'b0;
    write_reg(CHAN_DATA0, 32'h1);
  endtask

  // Indirect windows: index mapping, auto-increment, wrap, sign extension
  task automatic check_table(input logic [15:0] index_addr, input logic [15:0] data_addr,
                             input int entries, input int width, input int which);
    int start;
    int values [3];
    start = entries - 2;
    write_reg(index_addr, 32'(start));
    // One negative and one positive value at least
    for (int step = 0; step < 3; step++) begin
      values[step] = $urandom;
    end
    values[0] = values[0] | (1 << (width - 1));
    values[1] = values[1] & ~(1 << (width - 1));
    for (int step = 0; step < 3; step++) begin
      write_reg(data_addr, 32'(values[step]));
    end
    expect_read(index_addr, 32'(1));
    for (int step = 0; step < 3; step++) begin
      int entry;
      logic [31:0] stored;
      entry = (start + step) % entries;
      case (which)
        0: stored = u_profile.memory.exists(entry) ? u_profile.memory[entry] : 'x;
        1: stored = u_coef.memory.exists(entry) ? u_coef.memory[entry] : 'x;
        default: stored = u_pulse.memory.exists(entry) ? u_pulse.memory[entry] : 'x;
      endcase
      if ($isunknown(stored) || ((stored ^ 32'(values[step])) & ((32'd1 << width) - 1)) != 0) begin
        fail($sformatf("table %0d entry %0d holds %h after a write of %h", which, entry,
                       stored, values[step]));
      end
    end
    write_reg(index_addr, 32'(start));
    for (int step = 0; step < 3; step++) begin
      expect_read(data_addr, sign_extend(32'(values[step]), width));
    end
    expect_read(index_addr, 32'(1));
  endtask

  task automatic test_indirect();
    reset_dut(3);
    set_latency(3);
    check_table(PROFILE_INDEX, PROFILE_DATA, 1024, 16, 0);
    check_table(PFB_COEF_INDEX, PFB_COEF_DATA, 3072, 14, 1);
    check_table(PULSE_INDEX, PULSE_DATA, 512, 16, 2);

    // Channel entry words at channel * 4 + word, no index step
    for (int trial = 0; trial < 20; trial++) begin
      int channel;
      int word;
      logic [31:0] value;
      channel = $urandom_range(CHANNELS - 1);
      word    = $urandom_range(2);
      value   = $urandom;
      write_reg(CHAN_INDEX, 32'(channel));
      write_reg(CHAN_DATA0 + 16'(4 * word), value);
      if (u_chan.last_index != channel * 4 + word || !u_chan.last_write) begin
        fail($sformatf("channel %0d word %0d written at index %0d", channel, word,
                       u_chan.last_index));
      end
      expect_read(CHAN_DATA0 + 16'(4 * word), value);
      expect_read(CHAN_INDEX, 32'(channel));
    end

    // Status words at channel * 2 + word
    for (int trial = 0; trial < 10; trial++) begin
      int channel;
      logic [31:0] word0;
      logic [31:0] word1;
      channel = $urandom_range(CHANNELS - 1);
      word0   = $urandom;
      word1   = $urandom;
      u_status.memory[2 * channel]     = word0;
      u_status.memory[2 * channel + 1] = word1;
      write_reg(STATUS_INDEX, 32'(channel));
      expect_read(STATUS_DATA0, word0);
      write_reg(STATUS_INDEX, 32'((channel + 1) % CHANNELS));
      expect_read(STATUS_DATA1, word1);
    end
    set_latency(0);
  endtask

  // A status store of the selected channel between the fetches refetches both
  bit store_between = 1'b0;
  int store_channel = 0;
  logic [31:0] store_word0;
  logic [31:0] store_word1;

  bit store_request = 1'b0;
  int store_request_channel = 0;

  always @(posedge clk) begin
    status_store.valid <= 1'b0;
    if (store_between && status_access.done && !status_access.write
        && status_access.index == STATUS_INDEX_W'(2 * store_channel)) begin
      store_between = 1'b0;
      u_status.memory[2 * store_channel]     = store_word0;
      u_status.memory[2 * store_channel + 1] = store_word1;
      status_store.valid   <= 1'b1;
      status_store.channel <= CHANNEL_W'(store_channel);
    end else if (store_request) begin
      store_request = 1'b0;
      status_store.valid   <= 1'b1;
      status_store.channel <= CHANNEL_W'(store_request_channel);
    end
  end

  task automatic test_status_snapshot();
    reset_dut(3);
    for (int trial = 0; trial < 20; trial++) begin
      int fetches_before;
      int channel;
      logic [31:0] old0;
      logic [31:0] old1;
      channel = $urandom_range(CHANNELS - 1);
      old0    = $urandom;
      old1    = $urandom;
      u_status.memory[2 * channel]     = old0;
      u_status.memory[2 * channel + 1] = old1;
      u_status.max_latency = $urandom_range(3);
      write_reg(STATUS_INDEX, 32'(channel));

      // Store of this channel after word 0: both words come from the new job
      store_channel = channel;
      store_word0   = $urandom;
      store_word1   = $urandom;
      store_between = 1'b1;
      fetches_before = u_status.accesses;
      expect_read(STATUS_DATA0, store_word0);
      expect_read(STATUS_DATA1, store_word1);
      if (u_status.accesses - fetches_before != 4) begin
        fail($sformatf("%0d status fetches for a read that met a store",
                       u_status.accesses - fetches_before));
      end

      // Store of another channel: one pair of fetches
      store_channel = (channel + 1) % CHANNELS;
      store_between = 1'b0;
      fetches_before = u_status.accesses;
      store_request_channel = (channel + 1) % CHANNELS;
      store_request         = 1'b1;
      expect_read(STATUS_DATA0, store_word0);
      expect_read(STATUS_DATA1, store_word1);
      if (CHANNELS > 1 && u_status.accesses - fetches_before != 2) begin
        fail($sformatf("%0d status fetches for a read that met no store",
                       u_status.accesses - fetches_before));
      end
    end

    // The end of a pending commit between the fetches also refetches
    commit_time = 1;
    u_status.max_latency = 0;
    write_reg(COMMIT, 32'h1);
    begin
      int fetches_before;
      fetches_before = u_status.accesses;
      expect_read(STATUS_DATA0, store_word0);
      if (u_status.accesses - fetches_before != 4) begin
        fail($sformatf("%0d status fetches for a read that met the end of a commit",
                       u_status.accesses - fetches_before));
      end
    end
  endtask

  // Reset in the middle of traffic: every register and the queue return to reset
  task automatic test_reset_mid();
    reset_dut(3);
    write_reg(OUT_SCALE, 32'h55);
    write_reg(IRQ_ENABLE, 32'h3FF);
    write_reg(PULSE_INDEX, 32'd100);
    write_reg(CTRL, 32'h1);
    @(negedge clk);
    post(0, KIND_DROP, 28'h1);
    pulse_counter(0, 1);
    idle(2);
    set_latency(20);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = PULSE_DATA;
    pwdata  = 32'h1;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    idle(4);
    rst_n <= 1'b0;
    idle(1);
    psel    = 1'b0;
    penable = 1'b0;
    idle(3);
    rst_n <= 1'b1;
    set_latency(0);
    idle(1);
    if (irq !== 1'b0) begin
      fail("irq high after reset");
    end
    check_reset_values();
  endtask

  // A reset of one clock with irq raised by the commit's applied event, then a
  // read set up in the first clock after it. The run starts from a power-up
  // reset of one clock as well.
  task automatic test_reset_one();
    rst_n <= 1'b1;
    idle(2);
    commit_time = 30;
    write_reg(IRQ_ENABLE, 32'h1FF);
    write_reg(COMMIT, 32'h1);
    while (commit_pending) @(negedge clk);
    post(2, KIND_APPLIED, 28'h0);
    idle(2);
    expect_read(COMMIT, 32'h2);
    if (irq !== 1'b1) begin
      fail("irq low with COMMIT_APPLIED set and enabled");
    end
    reset_dut(1);
    if (irq !== 1'b0) begin
      fail("irq high after one clock of reset");
    end
    apb(1'b0, ID, '0, 4'h0);
    if (last_waits != 0 || last_error || last_rdata !== ID_VALUE) begin
      fail($sformatf("read in the first clock after reset: %0d waits, data %h, error %0b",
                     last_waits, last_rdata, last_error));
    end
    check_reset_values();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "reset";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("reset_clocks=%d", power_up_clocks)) begin
      power_up_clocks = 4;
    end
    void'($urandom(seed));
    build_map();
    rst_n = 1'b0;
    idle(power_up_clocks);

    case (test_name)
      "reset":           test_reset();
      "readwrite":       test_readwrite();
      "errors":          test_errors();
      "wait_states":     test_wait_states();
      "irq":             test_irq();
      "counters":        test_counters();
      "events":          test_events();
      "commit":          test_commit();
      "indirect":        test_indirect();
      "status_snapshot": test_status_snapshot();
      "reset_mid":       test_reset_mid();
      "reset_one":       test_reset_one();
      "saturation":      test_saturation();
      "flag_meets_clear": test_flag_meets_clear();
      default:           fail($sformatf("unknown test %s", test_name));
    endcase

    idle(4);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s (%0d errors)", test_name, errors);
    end
    $finish;
  end

endmodule
