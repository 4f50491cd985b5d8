// =============================================================================
// tb_regs.sv : APB4 register file testbench
// =============================================================================

module tb_regs;

  import gdc_pkg::*;

  localparam int WATCHDOG_CYCLES = 200_000;

  localparam logic [15:0] ID                    = 16'h0000;
  localparam logic [15:0] CTRL                  = 16'h0004;
  localparam logic [15:0] COMMIT                = 16'h0008;
  localparam logic [15:0] COMMIT_STATUS         = 16'h000C;
  localparam logic [15:0] IRQ_STATUS            = 16'h0010;
  localparam logic [15:0] IRQ_ENABLE            = 16'h0014;
  localparam logic [15:0] INPUT_OVERFLOW_COUNT  = 16'h0020;
  localparam logic [15:0] RECORD_DROP_COUNT     = 16'h0024;
  localparam logic [15:0] SUBBAND_OVERRUN_COUNT = 16'h0028;
  localparam logic [15:0] OVERLOAD_THRESHOLD    = 16'h0030;
  localparam logic [15:0] OVERLOAD_WINDOW       = 16'h0034;
  localparam logic [15:0] OVERLOAD_LIMIT        = 16'h0038;
  localparam logic [15:0] AGC_CONFIG            = 16'h0040;
  localparam logic [15:0] TIMING_GAIN           = 16'h0044;
  localparam logic [15:0] CARRIER_GAIN          = 16'h0048;
  localparam logic [15:0] LOCK_THRESHOLD        = 16'h004C;
  localparam logic [15:0] EVENT_DATA            = 16'h0050;
  localparam logic [15:0] EVENT_STATUS          = 16'h0054;
  localparam logic [15:0] CHAN_INDEX            = 16'h0060;
  localparam logic [15:0] CHAN_DATA0            = 16'h0064;
  localparam logic [15:0] STATUS_INDEX          = 16'h0070;
  localparam logic [15:0] STATUS_DATA0          = 16'h0074;
  localparam logic [15:0] PROFILE_INDEX         = 16'h0080;
  localparam logic [15:0] PROFILE_DATA          = 16'h0084;
  localparam logic [15:0] PFB_COEF_INDEX        = 16'h0088;
  localparam logic [15:0] PFB_COEF_DATA         = 16'h008C;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ===========================================================================
  // Design under test and unit models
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

  logic           run;
  overload_cfg_t  overload_cfg;
  loop_cfg_t      loop_cfg;
  logic           commit_request;
  logic           commit_pending = 1'b0;
  logic           commit_applied = 1'b0;
  logic           commit_rejected = 1'b0;
  reject_reason_e reject_reason = REJECT_NONE;
  logic [CHANNEL_FIELD_W-1:0] reject_index = '0;
  logic [OVERFLOW_COUNT_W-1:0] overflow_count = '0;
  logic           overflow_flag = 1'b0;
  logic           overload_flag = 1'b0;
  logic           overflow_clear;
  logic           overload_clear;
  logic           record_drop = 1'b0;
  logic           event_pending = 1'b0;
  logic           event_lost = 1'b0;

  gdc_event_if front_event (.clk(clk));
  gdc_event_if scheduler_event (.clk(clk));
  gdc_event_if engine_event (.clk(clk));
  gdc_event_if drop_event (.clk(clk));
  gdc_ctx_if   status_store (.clk(clk));

  gdc_access_if #(.INDEX_W(CHAN_INDEX_W),     .DATA_W(REG_W)) chan_access (.clk(clk));
  gdc_access_if #(.INDEX_W(STATUS_INDEX_W),   .DATA_W(REG_W)) status_access (.clk(clk));
  gdc_access_if #(.INDEX_W(PROFILE_INDEX_W),  .DATA_W(REG_W)) profile_access (.clk(clk));
  gdc_access_if #(.INDEX_W(PFB_COEF_INDEX_W), .DATA_W(REG_W)) coef_access (.clk(clk));
  gdc_access_if #(.INDEX_W(EVENT_INDEX_W),    .DATA_W(REG_W)) event_access (.clk(clk));

  gdc_regs u_dut (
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
    .record_drop     (record_drop),
    .event_pending   (event_pending),
    .event_lost      (event_lost),
    .front_event     (front_event),
    .scheduler_event (scheduler_event),
    .engine_event    (engine_event),
    .drop_event      (drop_event),
    .status_store    (status_store),
    .chan_access     (chan_access),
    .status_access   (status_access),
    .profile_access  (profile_access),
    .coef_access     (coef_access),
    .event_access    (event_access)
  );

  tb_regs_unit #(.INDEX_W(CHAN_INDEX_W))     u_chan    (.clk(clk), .rst_n(rst_n), .access(chan_access));
  tb_regs_unit #(.INDEX_W(STATUS_INDEX_W))   u_status  (.clk(clk), .rst_n(rst_n), .access(status_access));
  tb_regs_unit #(.INDEX_W(PROFILE_INDEX_W))  u_profile (.clk(clk), .rst_n(rst_n), .access(profile_access));
  tb_regs_unit #(.INDEX_W(PFB_COEF_INDEX_W)) u_coef    (.clk(clk), .rst_n(rst_n), .access(coef_access));
  tb_regs_unit #(.INDEX_W(EVENT_INDEX_W))    u_event   (.clk(clk), .rst_n(rst_n), .access(event_access));

  // ===========================================================================
  // Checks that hold in every test
  // ===========================================================================

  string test_name;
  int    seed;
  int    errors = 0;
  int    cycle = 0;
  int    commit_requests = 0;
  int    overflow_clears = 0;
  int    overload_clears = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s: cycle %0d: %s", test_name, cycle, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "%s: watchdog expired", test_name);
    end
    if (!rst_n && pready) begin
      fail("pready high in reset");
    end
    if (rst_n) begin
      commit_requests += int'(commit_request);
      overflow_clears += int'(overflow_clear);
      overload_clears += int'(overload_clear);
    end
  end

  always @(negedge clk) begin
    if (!rst_n && pready) begin
      fail("pready high in reset");
    end
    if ($test$plusargs("trace")) begin
      $display("%0d rst %b psel %b en %b wr %b addr %h pready %b err %b state %s", cycle, rst_n,
               psel, penable, pwrite, paddr, pready, pslverr, u_dut.u_access.state.name());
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
    psel     = 1'b1;
    penable  = 1'b0;
    pwrite   = write;
    paddr    = addr;
    pwdata   = data;
    pstrb    = write ? strb : 4'h0;
    pprot    = 3'($urandom);
    @(negedge clk);
    penable     = 1'b1;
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
    psel     = 1'b0;
    penable  = 1'b0;
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data);
    apb(1'b1, addr, data, 4'hF);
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

  task automatic expect_waits(input int expected);
    if (last_waits != expected) begin
      fail($sformatf("transfer to %h had %0d wait states, expected %0d", paddr, last_waits,
                     expected));
    end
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
    rw_regs.push_back('{CTRL,               32'h0000_0001, 32'h0000_0000, 0});
    rw_regs.push_back('{IRQ_ENABLE,         32'h0000_01FF, 32'h0000_0000, 0});
    rw_regs.push_back('{OVERLOAD_THRESHOLD, 32'h0000_FFFF, 32'h0000_7000, 0});
    rw_regs.push_back('{OVERLOAD_WINDOW,    32'h0000_FFFF, 32'h0000_0400, 0});
    rw_regs.push_back('{OVERLOAD_LIMIT,     32'h0000_FFFF, 32'h0000_0010, 0});
    rw_regs.push_back('{AGC_CONFIG,         32'h00FF_FFFF, 32'h0005_6800, 0});
    rw_regs.push_back('{TIMING_GAIN,        32'h0000_FFFF, 32'h0000_0D04, 0});
    rw_regs.push_back('{CARRIER_GAIN,       32'h00FF_FFFF, 32'h0004_0602, 0});
    rw_regs.push_back('{LOCK_THRESHOLD,     32'hFFFF_FFFF, 32'h1000_0300, 0});
    rw_regs.push_back('{CHAN_INDEX,         32'hFFFF_FFFF, 32'h0000_0000, CHANNELS});
    rw_regs.push_back('{STATUS_INDEX,       32'hFFFF_FFFF, 32'h0000_0000, CHANNELS});
    rw_regs.push_back('{PROFILE_INDEX,      32'hFFFF_FFFF, 32'h0000_0000, 1024});
    rw_regs.push_back('{PFB_COEF_INDEX,     32'hFFFF_FFFF, 32'h0000_0000, 3072});
  endfunction

  logic [31:0] shadow [logic [15:0]];

  function automatic void reset_shadow();
    foreach (rw_regs[index]) begin
      shadow[rw_regs[index].addr] = rw_regs[index].reset;
    end
  endfunction

  function automatic logic [31:0] random_value(rw_reg_t register);
    if (register.limit != 0) begin
      return 32'($urandom_range(register.limit - 1));
    end
    return $urandom;
  endfunction

  task automatic check_outputs();
    logic [31:0] agc;
    logic [31:0] timing;
    logic [31:0] carrier;
    agc     = {8'd0, loop_cfg.agc_shift, loop_cfg.agc_reference};
    timing  = {16'd0, loop_cfg.timing_ki_shift, loop_cfg.timing_kp_shift};
    carrier = {8'd0, loop_cfg.fll_shift, loop_cfg.pll_ki_shift, loop_cfg.pll_kp_shift};
    if (run !== shadow[CTRL][0]
        || overload_cfg.threshold !== shadow[OVERLOAD_THRESHOLD][15:0]
        || overload_cfg.window !== shadow[OVERLOAD_WINDOW][15:0]
        || overload_cfg.limit !== shadow[OVERLOAD_LIMIT][15:0]
        || agc !== shadow[AGC_CONFIG] || timing !== shadow[TIMING_GAIN]
        || carrier !== shadow[CARRIER_GAIN]
        || {loop_cfg.carrier_lock_threshold, loop_cfg.timing_lock_threshold}
           !== shadow[LOCK_THRESHOLD]) begin
      fail("configuration outputs differ from the registers");
    end
  endtask

  task automatic check_all_rw();
    foreach (rw_regs[index]) begin
      expect_read(rw_regs[index].addr, shadow[rw_regs[index].addr]);
    end
    check_outputs();
  endtask

  task automatic check_read_only_reset();
    expect_read(ID, 32'h4744_0100);
    expect_read(COMMIT, 32'h0);
    expect_read(COMMIT_STATUS, 32'h0);
    expect_read(IRQ_STATUS, 32'h0);
    expect_read(INPUT_OVERFLOW_COUNT, 32'h0);
    expect_read(RECORD_DROP_COUNT, 32'h0);
    expect_read(SUBBAND_OVERRUN_COUNT, 32'h0);
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  task automatic reset_dut(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
    reset_shadow();
  endtask

  task automatic post(input int source, input event_type_e kind, input logic [27:0] info);
    event_t entry;
    entry = '{kind: kind, info: info};
    case (source)
      0: begin front_event.valid <= 1'b1; front_event.entry <= entry; end
      1: begin scheduler_event.valid <= 1'b1; scheduler_event.entry <= entry; end
      2: begin engine_event.valid <= 1'b1; engine_event.entry <= entry; end
      default: begin drop_event.valid <= 1'b1; drop_event.entry <= entry; end
    endcase
  endtask

  // Write whose setup clock meets a scheduler event
  task automatic write_meeting_post(input logic [15:0] address, input logic [31:0] data,
                                    input event_type_e kind);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = address;
    pwdata  = data;
    pstrb   = 4'hF;
    post(1, kind, '0);
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    @(negedge clk);
  endtask

  always @(posedge clk) begin
    front_event.valid     <= 1'b0;
    scheduler_event.valid <= 1'b0;
    engine_event.valid    <= 1'b0;
    drop_event.valid      <= 1'b0;
    record_drop           <= 1'b0;
    event_lost            <= 1'b0;
  end

  // Front-end flags answer the clear pulses as the front end does
  bit drop_sample = 1'b0;
  bit overload_sample = 1'b0;

  always @(posedge clk) begin
    if (drop_sample) begin
      overflow_flag  <= 1'b1;
      overflow_count <= overflow_count + 1'b1;
    end else if (overflow_clear) begin
      overflow_flag  <= 1'b0;
      overflow_count <= '0;
    end
    if (overload_sample) begin
      overload_flag <= 1'b1;
    end else if (overload_clear) begin
      overload_flag <= 1'b0;
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Reset values, with a transfer set up in reset and one in the first clock
  task automatic test_reset();
    @(negedge clk);
    rst_n <= 1'b0;
    psel   = 1'b1;
    paddr  = ID;
    pwrite  = 1'b0;
    @(negedge clk);
    penable  = 1'b1;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    reset_shadow();
    last_waits = 0;
    while (!pready) begin
      @(negedge clk);
      last_waits++;
    end
    if (last_waits != 1 || prdata !== 32'h4744_0100 || pslverr) begin
      fail($sformatf("transfer set up in reset: %0d waits, data %h", last_waits, prdata));
    end
    @(negedge clk);
    psel     = 1'b0;
    penable  = 1'b0;

    reset_dut(3);
    apb(1'b0, AGC_CONFIG, '0, '0);
    expect_waits(0);
    if (last_rdata !== 32'h0005_6800) begin
      fail($sformatf("first read after reset %h", last_rdata));
    end
    reset_dut(1);
    write_reg(CTRL, 32'h1);
    expect_waits(0);
    shadow[CTRL] = 32'h1;
    check_all_rw();
    check_read_only_reset();
    reset_dut(2);
    check_all_rw();
    reset_dut(1);
    check_read_only_reset();
    check_all_rw();
  endtask

  // Every RW register with random values, back to back with other registers
  task automatic test_readwrite();
    for (int round = 0; round < 20; round++) begin
      rw_reg_t register;
      logic [31:0] value;
      register = rw_regs[$urandom_range(rw_regs.size() - 1)];
      value    = random_value(register);
      write_reg(register.addr, value);
      expect_waits(0);
      shadow[register.addr] = value & register.mask;
      check_all_rw();
    end
  endtask

  // Error cases, each leaving every register unchanged
  task automatic test_errors();
    logic [15:0] addr;
    int          accesses_before;

    foreach (rw_regs[index]) begin
      write_reg(rw_regs[index].addr, random_value(rw_regs[index]));
      shadow[rw_regs[index].addr] = last_error ? shadow[rw_regs[index].addr]
                                               : pwdata & rw_regs[index].mask;
    end

    // Unmapped and misaligned
    for (int round = 0; round < 40; round++) begin
      do begin
        addr = 16'($urandom);
      end while (addr[15:8] == 8'h00 && addr[1:0] == 2'b00 && addr[7:0] <= 8'h8C);
      expect_write(addr, $urandom, 1'b1);
      expect_read(addr, 32'h0, 1'b1);
    end
    foreach (rw_regs[index]) begin
      expect_write(rw_regs[index].addr | 16'h1, 32'h0, 1'b1);
      expect_read(rw_regs[index].addr | 16'h2, 32'h0, 1'b1);
    end
    expect_read(16'h0018, 32'h0, 1'b1);
    expect_read(16'h002C, 32'h0, 1'b1);
    expect_read(16'h007C, 32'h0, 1'b1);
    expect_read(16'h0090, 32'h0, 1'b1);
    expect_read(16'hFFFC, 32'h0, 1'b1);

    // Read-only registers
    expect_write(ID, 32'h0, 1'b1);
    expect_write(COMMIT_STATUS, 32'hFFFF_FFFF, 1'b1);
    expect_write(EVENT_DATA, 32'h1234_5678, 1'b1);
    expect_write(STATUS_DATA0, 32'h1, 1'b1);
    expect_write(STATUS_DATA0 + 16'h4, 32'h1, 1'b1);
    if (u_event.accesses != 0 || u_status.accesses != 0) begin
      fail("a refused write reached a unit");
    end

    // Partial strobes on every register
    foreach (rw_regs[index]) begin
      expect_write(rw_regs[index].addr, ~shadow[rw_regs[index].addr], 1'b1,
                   4'($urandom_range(14)));
    end
    expect_write(IRQ_STATUS, 32'hFF, 1'b1, 4'h1);
    expect_write(COMMIT, 32'h1, 1'b1, 4'h1);
    expect_write(CHAN_DATA0, 32'h1, 1'b1, 4'h7);
    expect_write(PROFILE_DATA, 32'h1, 1'b1, 4'h3);
    if (commit_requests != 0 || u_chan.accesses != 0 || u_profile.accesses != 0) begin
      fail("a write with partial strobes had an effect");
    end

    // Indexes out of range
    expect_write(CHAN_INDEX, CHANNELS, 1'b1);
    expect_write(STATUS_INDEX, 32'hFFFF_F000, 1'b1);
    expect_write(PROFILE_INDEX, 1024, 1'b1);
    expect_write(PFB_COEF_INDEX, 3072, 1'b1);
    expect_write(PFB_COEF_INDEX, 32'h8000_0000, 1'b1);
    check_all_rw();

    // Refused by the register file
    write_reg(CTRL, 32'h1);
    shadow[CTRL] = 32'h1;
    accesses_before = u_coef.accesses;
    expect_write(PFB_COEF_DATA, 32'h5, 1'b1);
    expect_read(PFB_COEF_DATA, 32'h0, 1'b1);
    if (u_coef.accesses != accesses_before) begin
      fail("prototype access reached the front end while RUN is 1");
    end
    write_reg(CTRL, 32'h0);
    shadow[CTRL] = 32'h0;

    commit_pending <= 1'b1;
    accesses_before = u_chan.accesses;
    expect_write(COMMIT, 32'h1, 1'b1);
    for (int word = 0; word < 3; word++) begin
      expect_write(CHAN_DATA0 + 16'(4 * word), 32'h1, 1'b1);
    end
    expect_read(CHAN_DATA0, 32'h0);
    if (commit_requests != 0 || u_chan.accesses != accesses_before + 1) begin
      fail("a refused commit or CHAN write had an effect");
    end
    commit_pending <= 1'b0;

    // Refused by the unit, index kept
    u_profile.refuse = 1'b1;
    write_reg(PROFILE_INDEX, 32'd7);
    shadow[PROFILE_INDEX] = 32'd7;
    expect_write(PROFILE_DATA, 32'h1234, 1'b1);
    expect_read(PROFILE_DATA, 32'h0, 1'b1);
    u_profile.refuse = 1'b0;
    u_chan.refuse = 1'b1;
    expect_write(CHAN_DATA0 + 16'h8, 32'h1, 1'b1);
    u_chan.refuse = 1'b0;
    check_all_rw();
    check_read_only_reset();
  endtask

  // Indirect tables with random latency, index auto-increment and wrap
  task automatic test_indirect();
    logic [31:0] words [int];
    int          channel;
    int          index;

    u_chan.max_latency    = 12;
    u_status.max_latency  = 12;
    u_profile.max_latency = 12;
    u_coef.max_latency    = 12;
    u_event.max_latency   = 12;

    for (int round = 0; round < 30; round++) begin
      channel = $urandom_range(CHANNELS - 1);
      write_reg(CHAN_INDEX, channel);
      for (int word = 0; word < 3; word++) begin
        words[channel * 4 + word] = $urandom;
        write_reg(CHAN_DATA0 + 16'(4 * word), words[channel * 4 + word]);
        expect_waits(u_chan.last_latency + 2);
        if (u_chan.last_index != channel * 4 + word || !u_chan.last_write) begin
          fail($sformatf("CHAN write went to index %0d", u_chan.last_index));
        end
      end
    end
    foreach (words[key]) begin
      write_reg(CHAN_INDEX, key / 4);
      expect_read(CHAN_DATA0 + 16'(4 * (key % 4)), words[key]);
      expect_waits(u_chan.last_latency + 2);
    end

    for (int round = 0; round < 20; round++) begin
      int latency_before;
      int accesses_before;
      channel = $urandom_range(CHANNELS - 1);
      u_status.memory[channel * 2]     = $urandom;
      u_status.memory[channel * 2 + 1] = $urandom;
      write_reg(STATUS_INDEX, channel);
      latency_before  = u_status.total_latency;
      accesses_before = u_status.accesses;
      expect_read(STATUS_DATA0, u_status.memory[channel * 2]);
      expect_waits(u_status.total_latency - latency_before + 5);
      expect_read(STATUS_DATA0 + 16'h4, u_status.memory[channel * 2 + 1]);
      expect_waits(0);
      if (u_status.accesses != accesses_before + 2) begin
        fail($sformatf("STATUS read pair made %0d fetches", u_status.accesses - accesses_before));
      end
    end

    // Profile bins across the wrap to bin 0
    index = 1022;
    write_reg(PROFILE_INDEX, index);
    for (int step = 0; step < 4; step++) begin
      write_reg(PROFILE_DATA, 32'hABCD_0000 | 32'(step));
      if (u_profile.last_index != (index + step) % 1024) begin
        fail($sformatf("profile write to %0d, expected %0d", u_profile.last_index,
                       (index + step) % 1024));
      end
      if (u_profile.memory[u_profile.last_index] !== 32'(step)) begin
        fail("profile write data not masked to the coefficient width");
      end
    end
    expect_read(PROFILE_INDEX, 32'd2);
    write_reg(PROFILE_INDEX, 1023);
    u_profile.memory[1023] = 32'hFFFF_8001;
    expect_read(PROFILE_DATA, 32'hFFFF_8001 & ((32'd1 << PROFILE_COEF_W) - 1));
    expect_read(PROFILE_INDEX, 32'd0);
    expect_read(PROFILE_DATA, 32'h0000_0002);
    expect_read(PROFILE_INDEX, 32'd1);

    // Prototype taps across the wrap at 3,071
    write_reg(PFB_COEF_INDEX, 3070);
    for (int step = 0; step < 3; step++) begin
      write_reg(PFB_COEF_DATA, 32'hFFFC_0000 | 32'(step + 1));
      if (u_coef.last_index != (3070 + step) % 3072) begin
        fail($sformatf("coefficient write to %0d", u_coef.last_index));
      end
    end
    expect_read(PFB_COEF_INDEX, 32'd1);
    u_coef.memory[1] = 32'hFFFF_FFFF;
    expect_read(PFB_COEF_DATA, (32'd1 << PFB_COEF_W) - 1);
    write_reg(PFB_COEF_INDEX, 3071);
    expect_read(PFB_COEF_DATA, 32'h0000_0002);
    expect_read(PFB_COEF_INDEX, 32'd0);

    // Event queue words pass through
    u_event.memory[0] = 32'h6000_0123;
    u_event.memory[1] = 32'h8000_0005;
    expect_read(EVENT_DATA, 32'h6000_0123);
    if (u_event.last_index != 0) begin
      fail("EVENT_DATA read used the status index");
    end
    expect_read(EVENT_STATUS, 32'h8000_0005);
    write_reg(EVENT_STATUS, 32'h8000_0000);
    if (u_event.last_index != 1 || !u_event.last_write || u_event.memory[1] !== 32'h8000_0000) begin
      fail("EVENT_STATUS write did not reach the queue");
    end
  endtask

  // Wait states of direct and unit registers
  task automatic test_wait_states();
    for (int latency = 0; latency < 6; latency++) begin
      u_profile.max_latency = latency;
      u_profile.memory.delete();
      do begin
        expect_read(PROFILE_DATA, 32'h0);
      end while (u_profile.last_latency != latency);
      expect_waits(latency + 2);
    end
    foreach (rw_regs[index]) begin
      apb(1'b0, rw_regs[index].addr, '0, '0);
      expect_waits(0);
    end
    expect_write(16'h0100, 32'h0, 1'b1);
    expect_waits(0);
    u_chan.max_latency = 200;
    apb(1'b0, CHAN_DATA0, '0, '0);
    expect_waits(u_chan.last_latency + 2);
  endtask

  // Interrupt sources, enables, write 1 to clear and the counters
  task automatic test_irq();
    logic [7:0] status;
    event_type_e kinds [6] = '{EVENT_COMMIT_APPLIED, EVENT_COMMIT_REJECTED, EVENT_INPUT_OVERFLOW,
                               EVENT_ADC_OVERLOAD, EVENT_RECORD_DROP, EVENT_SUBBAND_OVERRUN};

    // Event kinds that set bits, from any source
    for (int bit_index = 0; bit_index < 6; bit_index++) begin
      if (bit_index == 2 || bit_index == 3) begin
        continue;
      end
      post($urandom_range(3), kinds[bit_index], 28'h0);
      @(negedge clk);
      expect_read(IRQ_STATUS, 32'(1 << bit_index));
      if (irq) begin
        fail("irq with no enable");
      end
      write_reg(IRQ_ENABLE, 32'(1 << bit_index));
      @(negedge clk);
      if (!irq) begin
        fail($sformatf("irq low with status bit %0d enabled", bit_index));
      end
      write_reg(IRQ_STATUS, 32'(1 << bit_index));
      @(negedge clk);
      if (irq) begin
        fail($sformatf("irq high after clearing bit %0d", bit_index));
      end
      expect_read(IRQ_STATUS, 32'h0);
    end
    post(2, EVENT_LOCK_CHANGE, 28'h1);
    @(negedge clk);
    expect_read(IRQ_STATUS, 32'h100);
    write_reg(IRQ_ENABLE, 32'h100);
    @(negedge clk);
    if (!irq) begin
      fail("irq low with the lock-change bit enabled");
    end
    write_reg(IRQ_STATUS, 32'h100);
    @(negedge clk);
    if (irq) begin
      fail("irq high after clearing the lock-change bit");
    end
    expect_read(IRQ_STATUS, 32'h0);

    // Front-end flags
    write_reg(IRQ_ENABLE, 32'hFF);
    drop_sample = 1'b1;
    @(negedge clk);
    @(negedge clk);
    drop_sample = 1'b0;
    overload_flag <= 1'b1;
    @(negedge clk);
    @(negedge clk);
    expect_read(IRQ_STATUS, 32'h0C);
    expect_read(INPUT_OVERFLOW_COUNT, 32'd2);
    if (!irq) begin
      fail("irq low with overflow flags set");
    end
    write_reg(IRQ_STATUS, 32'h04);
    @(negedge clk);
    expect_read(IRQ_STATUS, 32'h08);
    expect_read(INPUT_OVERFLOW_COUNT, 32'd0);
    write_reg(IRQ_STATUS, 32'h08);
    @(negedge clk);
    expect_read(IRQ_STATUS, 32'h00);
    if (overflow_clears != 1 || overload_clears != 1) begin
      fail($sformatf("%0d overflow and %0d overload clears", overflow_clears, overload_clears));
    end
    drop_sample = 1'b1;
    @(negedge clk);
    drop_sample = 1'b0;
    write_reg(INPUT_OVERFLOW_COUNT, 32'h0);
    @(negedge clk);
    expect_read(INPUT_OVERFLOW_COUNT, 32'd0);
    expect_read(IRQ_STATUS, 32'h00);

    // Queue level and lost flag
    event_pending <= 1'b1;
    @(negedge clk);
    @(negedge clk);
    expect_read(IRQ_STATUS, 32'h40);
    write_reg(IRQ_STATUS, 32'h40);
    expect_read(IRQ_STATUS, 32'h40);
    event_pending <= 1'b0;
    event_lost    <= 1'b1;
    @(negedge clk);
    @(negedge clk);
    expect_read(IRQ_STATUS, 32'h80);
    write_reg(IRQ_STATUS, 32'h80);
    expect_read(IRQ_STATUS, 32'h00);
    @(negedge clk);
    if (irq) begin
      fail("irq high with no status bit");
    end

    // A set in the clock of the clearing write wins
    write_reg(IRQ_ENABLE, 32'h0);
    post(1, EVENT_COMMIT_APPLIED, '0);
    write_meeting_post(IRQ_STATUS, 32'h1, EVENT_COMMIT_APPLIED);
    expect_read(IRQ_STATUS, 32'h01);

    // Counters
    for (int pulse = 0; pulse < 37; pulse++) begin
      record_drop <= 1'b1;
      if (pulse % 3 == 0) begin
        post(1, EVENT_SUBBAND_OVERRUN, 28'(pulse));
      end
      @(negedge clk);
    end
    expect_read(RECORD_DROP_COUNT, 32'd37);
    // One overrun was posted with the interrupt sources above
    expect_read(SUBBAND_OVERRUN_COUNT, 32'd14);
    expect_read(IRQ_STATUS, 32'h21);
    write_reg(RECORD_DROP_COUNT, 32'h0);
    expect_read(RECORD_DROP_COUNT, 32'd0);
    write_meeting_post(SUBBAND_OVERRUN_COUNT, 32'h0, EVENT_SUBBAND_OVERRUN);
    expect_read(SUBBAND_OVERRUN_COUNT, 32'd1);
  endtask

  // A front-end flag set in the clock that its clear reaches the front end
  // stays set (Ports and Registers, section 9), so the bit reads 1 in every
  // read after the write and irq holds. A clear that no set meets reads 0 in
  // the first read after the write.
  bit irq_watch = 1'b0;

  always @(posedge clk) begin
    if (irq_watch && irq !== 1'b1) begin
      fail("irq fell while the front-end flags stayed set");
    end
  end

  // Write whose clear pulse, one clock after the setup clock, meets a drop or
  // an overloaded sample, followed by four reads of IRQ_STATUS back to back
  task automatic clear_meeting_set(input logic [15:0] address, input logic [31:0] data,
                                   input bit drop, input bit overload,
                                   input logic [31:0] expected);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = address;
    pwdata  = data;
    pstrb   = 4'hF;
    @(negedge clk);
    penable         = 1'b1;
    drop_sample     = drop;
    overload_sample = overload;
    if (!pready || pslverr) begin
      fail($sformatf("write of %h to %h not completed at once", data, address));
    end
    @(negedge clk);
    drop_sample     = 1'b0;
    overload_sample = 1'b0;
    psel            = 1'b0;
    penable         = 1'b0;
    repeat (4) begin
      expect_read(IRQ_STATUS, expected);
    end
  endtask

  task automatic test_flag_meets_clear();
    write_reg(IRQ_ENABLE, 32'h0C);
    drop_sample     = 1'b1;
    overload_sample = 1'b1;
    @(negedge clk);
    drop_sample     = 1'b0;
    overload_sample = 1'b0;
    repeat (2) @(negedge clk);
    expect_read(IRQ_STATUS, 32'h0C);
    expect_read(INPUT_OVERFLOW_COUNT, 32'd1);
    if (irq !== 1'b1) begin
      fail("irq low with both front-end flags set and enabled");
    end

    // Each clear is lost to the set that meets it
    irq_watch = 1'b1;
    clear_meeting_set(IRQ_STATUS, 32'h04, 1'b1, 1'b0, 32'h0C);
    expect_read(INPUT_OVERFLOW_COUNT, 32'd2);
    clear_meeting_set(IRQ_STATUS, 32'h08, 1'b0, 1'b1, 32'h0C);
    clear_meeting_set(INPUT_OVERFLOW_COUNT, 32'h0, 1'b1, 1'b0, 32'h0C);
    expect_read(INPUT_OVERFLOW_COUNT, 32'd3);
    clear_meeting_set(IRQ_STATUS, 32'h0C, 1'b1, 1'b1, 32'h0C);
    expect_read(INPUT_OVERFLOW_COUNT, 32'd4);
    // A set of the other flag does not keep the cleared one
    clear_meeting_set(IRQ_STATUS, 32'h08, 1'b1, 1'b0, 32'h04);
    irq_watch = 1'b0;
    if (overflow_clears != 3 || overload_clears != 3) begin
      fail($sformatf("%0d overflow and %0d overload clears, expected 3 and 3", overflow_clears,
                     overload_clears));
    end

    // Clears that no set meets read 0 at once
    overload_sample = 1'b1;
    @(negedge clk);
    overload_sample = 1'b0;
    repeat (2) @(negedge clk);
    expect_read(IRQ_STATUS, 32'h0C);
    write_reg(IRQ_STATUS, 32'h04);
    expect_read(IRQ_STATUS, 32'h08);
    expect_read(INPUT_OVERFLOW_COUNT, 32'd0);
    write_reg(IRQ_STATUS, 32'h08);
    expect_read(IRQ_STATUS, 32'h00);
    if (irq !== 1'b0) begin
      fail("irq high after both front-end flags were cleared");
    end
    drop_sample = 1'b1;
    @(negedge clk);
    drop_sample = 1'b0;
    repeat (2) @(negedge clk);
    write_reg(INPUT_OVERFLOW_COUNT, 32'h0);
    expect_read(IRQ_STATUS, 32'h00);
    expect_read(INPUT_OVERFLOW_COUNT, 32'd0);
  endtask

  // Commit requests and results
  task automatic test_commit();
    write_reg(COMMIT, 32'h0);
    repeat (2) @(negedge clk);
    if (commit_requests != 0) begin
      fail("COMMIT write of 0 started a commit");
    end
    write_reg(COMMIT, 32'h1);
    repeat (2) @(negedge clk);
    if (commit_requests != 1) begin
      fail($sformatf("%0d commit requests, expected 1", commit_requests));
    end
    commit_pending <= 1'b1;
    @(negedge clk);
    expect_read(COMMIT, 32'h1);
    expect_write(COMMIT, 32'h1, 1'b1);
    commit_pending  <= 1'b0;
    commit_rejected <= 1'b1;
    reject_reason   <= REJECT_LOAD;
    reject_index    <= 11'd1234 & 11'h7FF;
    post(1, EVENT_COMMIT_REJECTED, 28'h0);
    @(negedge clk);
    expect_read(COMMIT, 32'h4);
    expect_read(COMMIT_STATUS, {5'd0, 11'd1234, 12'd0, 4'd5});
    expect_read(IRQ_STATUS, 32'h2);
    write_reg(COMMIT, 32'h1);
    commit_pending  <= 1'b1;
    @(negedge clk);
    commit_pending  <= 1'b0;
    commit_rejected <= 1'b0;
    commit_applied  <= 1'b1;
    reject_reason   <= REJECT_NONE;
    reject_index    <= '0;
    @(negedge clk);
    expect_read(COMMIT, 32'h2);
    expect_read(COMMIT_STATUS, 32'h0);
    if (commit_requests != 2) begin
      fail($sformatf("%0d commit requests, expected 2", commit_requests));
    end
  endtask

  // Reset while a transfer waits on a unit
  task automatic test_reset_mid(input int reset_clocks);
    // Interrupt raised when the reset comes
    write_reg(IRQ_ENABLE, 32'h1FF);
    post(1, EVENT_COMMIT_APPLIED, '0);
    repeat (2) @(negedge clk);
    if (!irq) begin
      fail("irq low before the reset");
    end

    u_chan.max_latency = 50;
    fork
      begin
        psel     = 1'b1;
        penable  = 1'b0;
        pwrite   = 1'b0;
        paddr    = CHAN_DATA0;
        @(negedge clk);
        penable  = 1'b1;
      end
    join
    repeat (10) @(negedge clk);
    if (pready || !chan_access.req) begin
      fail("transfer to CHAN_DATA0 not waiting");
    end
    rst_n <= 1'b0;
    @(negedge clk);
    if (pready || chan_access.req || irq) begin
      fail("pready, req or irq in reset");
    end
    psel     = 1'b0;
    penable  = 1'b0;
    repeat (reset_clocks - 1) @(negedge clk);
    rst_n <= 1'b1;
    reset_shadow();
    u_chan.max_latency = 0;
    @(negedge clk);
    if (chan_access.req) begin
      fail("unit request after reset with no transfer");
    end
    write_reg(CHAN_INDEX, 5);
    expect_waits(0);
    shadow[CHAN_INDEX] = 32'd5;
    write_reg(CHAN_DATA0, 32'hCAFE);
    expect_read(CHAN_DATA0, 32'hCAFE);
    check_read_only_reset();
    check_all_rw();
  endtask

  // STATUS snapshot, fetched again when the channel's status is stored or a
  // commit ends between the two fetches
  task automatic store_pulse(input int channel);
    status_store.store_valid   <= 1'b1;
    status_store.store_ready   <= 1'b1;
    status_store.store_channel <= CHANNEL_W'(channel);
    @(posedge clk);
    status_store.store_valid <= 1'b0;
  endtask

  task automatic status_case(input int channel, input int disturb, input int fetches);
    int accesses_before;
    logic [31:0] new_words [2];
    u_status.memory[channel * 2]     = $urandom;
    u_status.memory[channel * 2 + 1] = $urandom;
    new_words[0] = $urandom;
    new_words[1] = $urandom;
    write_reg(STATUS_INDEX, channel);
    accesses_before = u_status.accesses;
    fork
      apb(1'b0, STATUS_DATA0, '0, '0);
      begin
        // Between the two fetches of the first pair
        wait (u_status.accesses == accesses_before + 1);
        @(posedge clk);
        if (disturb != 2) begin
          u_status.memory[channel * 2]     = new_words[0];
          u_status.memory[channel * 2 + 1] = new_words[1];
        end
        case (disturb)
          1: store_pulse(channel);
          2: store_pulse((channel + 1) % CHANNELS);
          3: begin
            commit_pending <= 1'b0;
            @(posedge clk);
          end
          default: begin
          end
        endcase
      end
    join
    if (u_status.accesses - accesses_before != fetches) begin
      fail($sformatf("STATUS read with disturbance %0d made %0d fetches, expected %0d", disturb,
                     u_status.accesses - accesses_before, fetches));
    end
    if (fetches == 4 && last_rdata !== new_words[0]) begin
      fail($sformatf("STATUS_DATA0 %h after a store, expected %h", last_rdata, new_words[0]));
    end
    if (fetches == 4) begin
      expect_read(STATUS_DATA0 + 16'h4, new_words[1]);
    end else begin
      expect_read(STATUS_DATA0 + 16'h4, u_status.memory[channel * 2 + 1]);
    end
  endtask

  task automatic test_status_snapshot();
    int channel;
    u_status.max_latency = 6;
    commit_pending       = 1'b1;

    // Word 1 comes from the snapshot, not from the memory or the new index
    channel = 3;
    u_status.memory[channel * 2]     = 32'h1111_0001;
    u_status.memory[channel * 2 + 1] = 32'h2222_0002;
    write_reg(STATUS_INDEX, channel);
    expect_read(STATUS_DATA0, 32'h1111_0001);
    u_status.memory[channel * 2 + 1] = 32'h3333_0003;
    write_reg(STATUS_INDEX, channel + 1);
    expect_read(STATUS_DATA0 + 16'h4, 32'h2222_0002);
    expect_waits(0);

    for (int round = 0; round < 8; round++) begin
      channel = $urandom_range(CHANNELS - 2);
      status_case(channel, 1, 4);
      status_case(channel, 2, 2);
      commit_pending = 1'b1;
      status_case(channel, 3, 4);
      commit_pending = 1'b1;
      @(negedge clk);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "readwrite";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    front_event.valid     = 1'b0;
    scheduler_event.valid = 1'b0;
    engine_event.valid    = 1'b0;
    drop_event.valid      = 1'b0;
    status_store.store_valid   = 1'b0;
    status_store.store_ready   = 1'b1;
    status_store.store_channel = '0;
    build_map();
    reset_shadow();
    repeat (3) @(negedge clk);
    if (test_name != "reset") begin
      reset_dut(2);
    end

    case (test_name)
      "reset":       test_reset();
      "readwrite":   test_readwrite();
      "errors":      test_errors();
      "indirect":    test_indirect();
      "wait_states": test_wait_states();
      "irq":         test_irq();
      "commit":      test_commit();
      "reset_mid":   test_reset_mid(2);
      "reset_mid_one": test_reset_mid(1);
      "status_snapshot": test_status_snapshot();
      "flag_meets_clear": test_flag_meets_clear();
      default:       $fatal(1, "unknown test %s", test_name);
    endcase

    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
