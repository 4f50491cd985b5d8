// =============================================================================
// tb_top_harness.svh : design, clock and register access of top-level testbenches
// =============================================================================

  // ===========================================================================
  // Register header through DPI-C
  // ===========================================================================

  import "DPI-C" function int unsigned tb_reg(input string name);
  import "DPI-C" function int unsigned tb_chan_word(
    input int word,
    input int enable,
    input int modulation,
    input int subband,
    input int bin_offset,
    input int fine_freq,
    input int profile,
    input int halfbands,
    input int rate_step
  );
  import "DPI-C" function int unsigned tb_profile_index(input int profile, input int bin);
  import "DPI-C" function int unsigned tb_record_channel(input longint unsigned record);
  import "DPI-C" function int unsigned tb_record_sequence(input longint unsigned record);
  import "DPI-C" function int unsigned tb_error_count();

  function automatic int unsigned reg_of(string name);
    int unsigned value = tb_reg(name);
    if (value == 32'hFFFF_FFFF) $fatal(1, "register header lacks %s", name);
    return value;
  endfunction

  // ===========================================================================
  // Clock, reset and the design
  // ===========================================================================

  localparam realtime PERIOD = 2.604;

  logic        clk = 1'b0;
  logic        rst_n;

  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [31:0] s_axis_tdata;
  logic [0:0]  s_axis_tuser;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [63:0] m_axis_tdata;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  always #(PERIOD / 2) clk = ~clk;

  gdc_top u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tuser (s_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq)
  );

  // ===========================================================================
  // Test configuration
  // ===========================================================================

  typedef struct {
    int channel;
    int enable;
    int modulation;
    int subband;
    int bin_offset;
    int fine_freq;
    int profile;
    int halfbands;
    int rate_step;
  } entry_t;

  int config_value[string];

  function automatic int cfg(string key);
    if (!config_value.exists(key)) $fatal(1, "config.txt lacks %s", key);
    return config_value[key];
  endfunction

  // The load check takes slots of ADMIT_SLOT_CLOCKS, so only a source at least
  // that slow keeps the pool free of overruns
  function automatic bit source_within_check(int period_milli);
    return period_milli == 0 ||
           longint'(period_milli) * SLOT_PFB_FRAMES * PFB_DECIMATION >= longint'(ADMIT_SLOT_CLOCKS) * 1000;
  endfunction

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  localparam int APB_TIMEOUT  = 4096 + 16;
  localparam int RESET_CLOCKS = 16;

  // Reset lengths of the tests that reset in traffic
  localparam int RESET_LENGTHS [2] = '{RESET_CLOCKS, 1};

  // Every sequence step runs just after a falling edge, once the free-running
  // drivers of that edge have updated, so the two never race
  task automatic tick();
    @(negedge clk);
    #(PERIOD / 8);
  endtask

  // Design in reset, with every input port at rest
  function automatic void idle_ports();
    rst_n         = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tuser  = '0;
  endfunction

  // ===========================================================================
  // APB4 driver
  // ===========================================================================

  bit random_prot;
  int apb_waits;

  task automatic apb_strobed(input bit write, input int unsigned address, input int unsigned data,
                             input bit [3:0] strobes, output int unsigned rdata, output bit error);
    int waited = 0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 16'(address);
    pwdata  = data;
    pstrb   = write || !random_prot ? strobes : 4'($urandom);
    pprot   = random_prot ? 3'($urandom) : 3'b000;
    tick();
    penable = 1'b1;
    while (!pready) begin
      tick();
      waited++;
      if (waited > APB_TIMEOUT) $fatal(1, "APB transfer to 0x%04h not completed", address);
    end
    rdata     = prdata;
    error     = pslverr;
    apb_waits = waited;
    tick();
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb(input bit write, input int unsigned address, input int unsigned data,
                     output int unsigned rdata, output bit error);
    apb_strobed(write, address, data, 4'hF, rdata, error);
  endtask

  // ===========================================================================
  // Protocol assertions
  // ===========================================================================

  property stable_record;
    @(posedge clk) disable iff (!rst_n || !tb_top_pkg::checks_on)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata);
  endproperty

  property input_ready;
    @(posedge clk) disable iff (!tb_top_pkg::checks_on)
    rst_n |-> s_axis_tready;
  endproperty

  assert property (stable_record) else $error("record changed or withdrawn before its transfer");
  assert property (input_ready) else $error("s_axis_tready low out of reset");
