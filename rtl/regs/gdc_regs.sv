// =============================================================================
// gdc_regs.sv : APB4 register file
// =============================================================================

module gdc_regs
  import gdc_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,

  input  logic                        psel,
  input  logic                        penable,
  input  logic                        pwrite,
  input  logic [15:0]                 paddr,
  input  logic [31:0]                 pwdata,
  input  logic [3:0]                  pstrb,
  input  logic [2:0]                  pprot,
  output logic [31:0]                 prdata,
  output logic                        pready,
  output logic                        pslverr,
  output logic                        irq,

  output logic                        run,
  output overload_cfg_t               overload_cfg,
  output loop_cfg_t                   loop_cfg,

  output logic                        commit_request,
  input  logic                        commit_pending,
  input  logic                        commit_applied,
  input  logic                        commit_rejected,
  input  reject_reason_e              reject_reason,
  input  logic [CHANNEL_FIELD_W-1:0]  reject_index,

  input  logic [OVERFLOW_COUNT_W-1:0] overflow_count,
  input  logic                        overflow_flag,
  input  logic                        overload_flag,
  output logic                        overflow_clear,
  output logic                        overload_clear,

  input  logic                        record_drop,
  input  logic                        event_pending,
  input  logic                        event_lost,

  gdc_event_if.monitor                front_event,
  gdc_event_if.monitor                scheduler_event,
  gdc_event_if.monitor                engine_event,
  gdc_event_if.monitor                drop_event,

  gdc_ctx_if.monitor                  status_store,

  gdc_access_if.requester             chan_access,
  gdc_access_if.requester             status_access,
  gdc_access_if.requester             profile_access,
  gdc_access_if.requester             coef_access,
  gdc_access_if.requester             event_access
);

  // ===========================================================================
  // Address map
  // ===========================================================================

  localparam logic [15:0] ADDR_ID                    = 16'h0000;
  localparam logic [15:0] ADDR_CTRL                  = 16'h0004;
  localparam logic [15:0] ADDR_COMMIT                = 16'h0008;
  localparam logic [15:0] ADDR_COMMIT_STATUS         = 16'h000C;
  localparam logic [15:0] ADDR_IRQ_STATUS            = 16'h0010;
  localparam logic [15:0] ADDR_IRQ_ENABLE            = 16'h0014;
  localparam logic [15:0] ADDR_INPUT_OVERFLOW_COUNT  = 16'h0020;
  localparam logic [15:0] ADDR_RECORD_DROP_COUNT     = 16'h0024;
  localparam logic [15:0] ADDR_SUBBAND_OVERRUN_COUNT = 16'h0028;
  localparam logic [15:0] ADDR_OVERLOAD_THRESHOLD    = 16'h0030;
  localparam logic [15:0] ADDR_OVERLOAD_WINDOW       = 16'h0034;
  localparam logic [15:0] ADDR_OVERLOAD_LIMIT        = 16'h0038;
  localparam logic [15:0] ADDR_AGC_CONFIG            = 16'h0040;
  localparam logic [15:0] ADDR_TIMING_GAIN           = 16'h0044;
  localparam logic [15:0] ADDR_CARRIER_GAIN          = 16'h0048;
  localparam logic [15:0] ADDR_LOCK_THRESHOLD        = 16'h004C;
  localparam logic [15:0] ADDR_EVENT_DATA            = 16'h0050;
  localparam logic [15:0] ADDR_EVENT_STATUS          = 16'h0054;
  localparam logic [15:0] ADDR_CHAN_INDEX            = 16'h0060;
  localparam logic [15:0] ADDR_CHAN_DATA0            = 16'h0064;
  localparam logic [15:0] ADDR_CHAN_DATA1            = 16'h0068;
  localparam logic [15:0] ADDR_CHAN_DATA2            = 16'h006C;
  localparam logic [15:0] ADDR_STATUS_INDEX          = 16'h0070;
  localparam logic [15:0] ADDR_STATUS_DATA0          = 16'h0074;
  localparam logic [15:0] ADDR_STATUS_DATA1          = 16'h0078;
  localparam logic [15:0] ADDR_PROFILE_INDEX         = 16'h0080;
  localparam logic [15:0] ADDR_PROFILE_DATA          = 16'h0084;
  localparam logic [15:0] ADDR_PFB_COEF_INDEX        = 16'h0088;
  localparam logic [15:0] ADDR_PFB_COEF_DATA         = 16'h008C;

  // ===========================================================================
  // Reset values
  // ===========================================================================

  localparam overload_cfg_t OVERLOAD_RESET = '{
    threshold : 16'h7000,
    window    : 16'h0400,
    limit     : 16'h0010
  };

  localparam loop_cfg_t LOOP_RESET = '{
    agc_reference          : 16'h6800,
    agc_shift              : 8'd5,
    timing_kp_shift        : 8'd4,
    timing_ki_shift        : 8'd13,
    pll_kp_shift           : 8'd2,
    pll_ki_shift           : 8'd6,
    fll_shift              : 8'd4,
    timing_lock_threshold  : 16'h0300,
    carrier_lock_threshold : 16'h1000
  };

  localparam int IRQ_BITS      = 9;
  localparam int IRQ_APPLIED   = 0;
  localparam int IRQ_REJECTED  = 1;
  localparam int IRQ_OVERFLOW  = 2;
  localparam int IRQ_OVERLOAD  = 3;
  localparam int IRQ_DROP      = 4;
  localparam int IRQ_OVERRUN   = 5;
  localparam int IRQ_PENDING   = 6;
  localparam int IRQ_LOST      = 7;
  localparam int IRQ_LOCK      = 8;

  localparam int COUNTERS      = 2;
  localparam int COUNT_DROP    = 0;
  localparam int COUNT_OVERRUN = 1;

  localparam int CHAN_WORD_W   = $clog2(CHAN_WORD_STRIDE);
  localparam int STATUS_WORD_W = $clog2(STATUS_WORDS);

  // ===========================================================================
  // Registers
  // ===========================================================================

  typedef enum logic [2:0] {
    TARGET_NONE,
    TARGET_CHAN,
    TARGET_STATUS,
    TARGET_PROFILE,
    TARGET_COEF,
    TARGET_EVENT
  } target_e;

  localparam int TARGETS = 5;

  logic [2:0]                  target;
  logic                        target_write;
  logic [1:0]                  target_word;
  logic [REG_W-1:0]            write_word;
  logic                        access_ok;
  logic                        direct_write;
  logic [STATUS_WORD_W-1:0]    status_word;
  logic [REG_W-1:0]            status_snapshot;

  logic [TARGETS:1]            unit_req;
  logic [TARGETS:1]            unit_done;
  logic [TARGETS:1]            unit_error;
  logic [TARGETS:1][REG_W-1:0] unit_rdata;

  logic [IRQ_BITS-1:0]         irq_status;
  logic [IRQ_BITS-1:0]         irq_enable;
  logic [REG_W-1:0]            counter [COUNTERS];

  logic [CHANNEL_W-1:0]        chan_index;
  logic [CHANNEL_W-1:0]        status_index;
  logic [PROFILE_INDEX_W-1:0]  profile_index;
  logic [PFB_COEF_INDEX_W-1:0] coef_index;

  // ===========================================================================
  // Event taps
  // ===========================================================================

  localparam int TAPS = 4;

  logic   [TAPS-1:0] tap_valid;
  event_t            tap_entry [TAPS];
  logic   [15:0]     kind_seen;

  assign tap_valid    = {drop_event.valid, engine_event.valid, scheduler_event.valid,
                         front_event.valid};
  assign tap_entry[0] = front_event.entry;
  assign tap_entry[1] = scheduler_event.entry;
  assign tap_entry[2] = engine_event.entry;
  assign tap_entry[3] = drop_event.entry;

  always_comb begin
    kind_seen = '0;
    for (int tap = 0; tap < TAPS; tap++) begin
      if (tap_valid[tap]) begin
        kind_seen[tap_entry[tap].kind] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic             decode_error;
  logic [REG_W-1:0] decode_rdata;
  target_e          decode_target;
  logic [1:0]       decode_word;

  always_comb begin
    decode_error  = 1'b0;
    decode_rdata  = '0;
    decode_target = TARGET_NONE;
    decode_word   = '0;

    if (pwrite && !(&pstrb)) begin
      decode_error = 1'b1;
    end else begin
      unique case (paddr)
        ADDR_ID: begin
          decode_rdata = REG_ID_VALUE;
          decode_error = pwrite;
        end
        ADDR_CTRL: begin
          decode_rdata = REG_W'(run);
        end
        ADDR_COMMIT: begin
          decode_rdata = {29'd0, commit_rejected, commit_applied, commit_pending};
          decode_error = pwrite && pwdata[0] && commit_pending;
        end
        ADDR_COMMIT_STATUS: begin
          decode_rdata = {5'd0, reject_index, 12'd0, 4'(reject_reason)};
          decode_error = pwrite;
        end
        ADDR_IRQ_STATUS: begin
          decode_rdata = REG_W'(irq_status);
        end
        ADDR_IRQ_ENABLE: begin
          decode_rdata = REG_W'(irq_enable);
        end
        ADDR_INPUT_OVERFLOW_COUNT: begin
          decode_rdata = REG_W'(overflow_count);
        end
        ADDR_RECORD_DROP_COUNT: begin
          decode_rdata = counter[COUNT_DROP];
        end
        ADDR_SUBBAND_OVERRUN_COUNT: begin
          decode_rdata = counter[COUNT_OVERRUN];
        end
        ADDR_OVERLOAD_THRESHOLD: begin
          decode_rdata = REG_W'(overload_cfg.threshold);
        end
        ADDR_OVERLOAD_WINDOW: begin
          decode_rdata = REG_W'(overload_cfg.window);
        end
        ADDR_OVERLOAD_LIMIT: begin
          decode_rdata = REG_W'(overload_cfg.limit);
        end
        ADDR_AGC_CONFIG: begin
          decode_rdata = {8'd0, loop_cfg.agc_shift, loop_cfg.agc_reference};
        end
        ADDR_TIMING_GAIN: begin
          decode_rdata = {16'd0, loop_cfg.timing_ki_shift, loop_cfg.timing_kp_shift};
        end
        ADDR_CARRIER_GAIN: begin
          decode_rdata = {8'd0, loop_cfg.fll_shift, loop_cfg.pll_ki_shift, loop_cfg.pll_kp_shift};
        end
        ADDR_LOCK_THRESHOLD: begin
          decode_rdata = {loop_cfg.carrier_lock_threshold, loop_cfg.timing_lock_threshold};
        end
        ADDR_EVENT_DATA: begin
          decode_error  = pwrite;
          decode_target = pwrite ? TARGET_NONE : TARGET_EVENT;
        end
        ADDR_EVENT_STATUS: begin
          decode_target = TARGET_EVENT;
          decode_word   = 2'd1;
        end
        ADDR_CHAN_INDEX: begin
          decode_rdata = REG_W'(chan_index);
          decode_error = pwrite && (pwdata >= REG_W'(CHANNELS));
        end
        ADDR_CHAN_DATA0, ADDR_CHAN_DATA1, ADDR_CHAN_DATA2: begin
          decode_error  = pwrite && commit_pending;
          decode_target = (pwrite && commit_pending) ? TARGET_NONE : TARGET_CHAN;
          decode_word   = 2'((paddr - ADDR_CHAN_DATA0) >> 2);
        end
        ADDR_STATUS_INDEX: begin
          decode_rdata = REG_W'(status_index);
          decode_error = pwrite && (pwdata >= REG_W'(CHANNELS));
        end
        ADDR_STATUS_DATA0: begin
          decode_error  = pwrite;
          decode_target = pwrite ? TARGET_NONE : TARGET_STATUS;
        end
        ADDR_STATUS_DATA1: begin
          decode_rdata = status_snapshot;
          decode_error = pwrite;
        end
        ADDR_PROFILE_INDEX: begin
          decode_rdata = REG_W'(profile_index);
          decode_error = pwrite && (pwdata >= REG_W'(PROFILES * PROFILE_BINS));
        end
        ADDR_PROFILE_DATA: begin
          decode_target = TARGET_PROFILE;
        end
        ADDR_PFB_COEF_INDEX: begin
          decode_rdata = REG_W'(coef_index);
          decode_error = pwrite && (pwdata >= REG_W'(PFB_TAPS));
        end
        ADDR_PFB_COEF_DATA: begin
          decode_error  = run;
          decode_target = run ? TARGET_NONE : TARGET_COEF;
        end
        default: begin
          decode_error = 1'b1;
        end
      endcase
    end
  end

  // ===========================================================================
  // Transfer and unit access
  // ===========================================================================

  logic status_store_hit;

  assign status_store_hit = status_store.store_valid && status_store.store_ready
                            && (status_store.store_channel == status_index);

  gdc_reg_access #(
    .TARGETS       (TARGETS),
    .STATUS_TARGET (int'(TARGET_STATUS)),
    .WORD_W        (2)
  ) u_access (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .decode_error     (decode_error),
    .decode_rdata     (decode_rdata),
    .decode_target    (decode_target),
    .decode_word      (decode_word),
    .direct_write     (direct_write),
    .commit_pending   (commit_pending),
    .status_store_hit (status_store_hit),
    .status_word      (status_word),
    .status_snapshot  (status_snapshot),
    .target           (target),
    .target_write     (target_write),
    .target_word      (target_word),
    .write_word       (write_word),
    .access_ok        (access_ok),
    .unit_req         (unit_req),
    .unit_done        (unit_done),
    .unit_error       (unit_error),
    .unit_rdata       (unit_rdata)
  );

  assign chan_access.req     = unit_req[TARGET_CHAN];
  assign chan_access.write   = target_write;
  assign chan_access.index   = {chan_index, CHAN_WORD_W'(target_word)};
  assign chan_access.wdata   = write_word;

  assign status_access.req   = unit_req[TARGET_STATUS];
  assign status_access.write = 1'b0;
  assign status_access.index = {status_index, status_word};
  assign status_access.wdata = '0;

  assign profile_access.req   = unit_req[TARGET_PROFILE];
  assign profile_access.write = target_write;
  assign profile_access.index = profile_index;
  assign profile_access.wdata = REG_W'(write_word[PROFILE_COEF_W-1:0]);

  assign coef_access.req   = unit_req[TARGET_COEF];
  assign coef_access.write = target_write;
  assign coef_access.index = coef_index;
  assign coef_access.wdata = REG_W'(write_word[PFB_COEF_W-1:0]);

  assign event_access.req   = unit_req[TARGET_EVENT];
  assign event_access.write = target_write;
  assign event_access.index = EVENT_INDEX_W'(target_word);
  assign event_access.wdata = write_word;

  assign unit_done  = {event_access.done, coef_access.done, profile_access.done,
                       status_access.done, chan_access.done};
  assign unit_error = {event_access.error, coef_access.error, profile_access.error,
                       status_access.error, chan_access.error};

  assign unit_rdata[TARGET_CHAN]    = chan_access.rdata;
  assign unit_rdata[TARGET_STATUS]  = status_access.rdata;
  assign unit_rdata[TARGET_PROFILE] = REG_W'(profile_access.rdata[PROFILE_COEF_W-1:0]);
  assign unit_rdata[TARGET_COEF]    = REG_W'(coef_access.rdata[PFB_COEF_W-1:0]);
  assign unit_rdata[TARGET_EVENT]   = event_access.rdata;

  // ===========================================================================
  // Direct writes
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run          <= 1'b0;
      irq_enable   <= '0;
      overload_cfg <= OVERLOAD_RESET;
      loop_cfg     <= LOOP_RESET;
    end else if (direct_write) begin
      unique case (paddr)
        ADDR_CTRL: begin
          run <= pwdata[0];
        end
        ADDR_IRQ_ENABLE: begin
          irq_enable <= pwdata[IRQ_BITS-1:0];
        end
        ADDR_OVERLOAD_THRESHOLD: begin
          overload_cfg.threshold <= pwdata[15:0];
        end
        ADDR_OVERLOAD_WINDOW: begin
          overload_cfg.window <= pwdata[15:0];
        end
        ADDR_OVERLOAD_LIMIT: begin
          overload_cfg.limit <= pwdata[15:0];
        end
        ADDR_AGC_CONFIG: begin
          loop_cfg.agc_reference <= pwdata[15:0];
          loop_cfg.agc_shift     <= pwdata[23:16];
        end
        ADDR_TIMING_GAIN: begin
          loop_cfg.timing_kp_shift <= pwdata[7:0];
          loop_cfg.timing_ki_shift <= pwdata[15:8];
        end
        ADDR_CARRIER_GAIN: begin
          loop_cfg.pll_kp_shift <= pwdata[7:0];
          loop_cfg.pll_ki_shift <= pwdata[15:8];
          loop_cfg.fll_shift    <= pwdata[23:16];
        end
        ADDR_LOCK_THRESHOLD: begin
          loop_cfg.timing_lock_threshold  <= pwdata[15:0];
          loop_cfg.carrier_lock_threshold <= pwdata[31:16];
        end
        default: begin
        end
      endcase
    end
  end

  // ===========================================================================
  // Index registers
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_index    <= '0;
      status_index  <= '0;
      profile_index <= '0;
      coef_index    <= '0;
    end else begin
      if (direct_write && paddr == ADDR_CHAN_INDEX) begin
        chan_index <= CHANNEL_W'(pwdata);
      end
      if (direct_write && paddr == ADDR_STATUS_INDEX) begin
        status_index <= CHANNEL_W'(pwdata);
      end

      if (direct_write && paddr == ADDR_PROFILE_INDEX) begin
        profile_index <= PROFILE_INDEX_W'(pwdata);
      end else if (access_ok && target == TARGET_PROFILE) begin
        profile_index <= profile_index + 1'b1;
      end

      if (direct_write && paddr == ADDR_PFB_COEF_INDEX) begin
        coef_index <= PFB_COEF_INDEX_W'(pwdata);
      end else if (access_ok && target == TARGET_COEF) begin
        coef_index <= (coef_index == PFB_COEF_INDEX_W'(PFB_TAPS - 1))
                      ? '0 : coef_index + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Commit and front-end flags
  // ===========================================================================

  logic [IRQ_BITS-1:0] irq_clear;

  assign irq_clear = (direct_write && paddr == ADDR_IRQ_STATUS) ? pwdata[IRQ_BITS-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_request <= 1'b0;
      overflow_clear <= 1'b0;
      overload_clear <= 1'b0;
    end else begin
      commit_request <= direct_write && (paddr == ADDR_COMMIT) && pwdata[0];
      overflow_clear <= irq_clear[IRQ_OVERFLOW]
                     || (direct_write && paddr == ADDR_INPUT_OVERFLOW_COUNT);
      overload_clear <= irq_clear[IRQ_OVERLOAD];
    end
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [IRQ_BITS-1:0] irq_set;

  assign irq_set[IRQ_APPLIED]  = kind_seen[EVENT_COMMIT_APPLIED];
  assign irq_set[IRQ_REJECTED] = kind_seen[EVENT_COMMIT_REJECTED];
  assign irq_set[IRQ_OVERFLOW] = 1'b0;
  assign irq_set[IRQ_OVERLOAD] = 1'b0;
  assign irq_set[IRQ_DROP]     = kind_seen[EVENT_RECORD_DROP];
  assign irq_set[IRQ_OVERRUN]  = kind_seen[EVENT_SUBBAND_OVERRUN];
  assign irq_set[IRQ_PENDING]  = 1'b0;
  assign irq_set[IRQ_LOST]     = event_lost;
  assign irq_set[IRQ_LOCK]     = kind_seen[EVENT_LOCK_CHANGE];

  // The front end keeps its own sticky flags, and these bits mirror them. A
  // clear reaches the front end one clock after the write, and a drop or an
  // overloaded sample in that clock keeps the flag set. In the clock after the
  // clear the bit is therefore the front end's flag itself, the value
  // (flag && !clear) || set that the front end holds after the clear.
  logic [IRQ_BITS-1:0] irq_mirror;
  logic                overflow_cleared;
  logic                overload_cleared;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_mirror       <= '0;
      overflow_cleared <= 1'b0;
      overload_cleared <= 1'b0;
      irq              <= 1'b0;
    end else begin
      irq_mirror               <= (irq_mirror & ~irq_clear) | irq_set;
      irq_mirror[IRQ_OVERFLOW] <= overflow_flag && !overflow_clear;
      irq_mirror[IRQ_OVERLOAD] <= overload_flag && !overload_clear;
      irq_mirror[IRQ_PENDING]  <= event_pending;
      overflow_cleared         <= overflow_clear;
      overload_cleared         <= overload_clear;
      irq                      <= |(irq_status & irq_enable);
    end
  end

  always_comb begin
    irq_status               = irq_mirror;
    irq_status[IRQ_OVERFLOW] = irq_mirror[IRQ_OVERFLOW] || (overflow_cleared && overflow_flag);
    irq_status[IRQ_OVERLOAD] = irq_mirror[IRQ_OVERLOAD] || (overload_cleared && overload_flag);
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [COUNTERS-1:0] count_step;
  logic [COUNTERS-1:0] count_clear;

  assign count_step[COUNT_DROP]     = record_drop;
  assign count_step[COUNT_OVERRUN]  = kind_seen[EVENT_SUBBAND_OVERRUN];
  assign count_clear[COUNT_DROP]    = direct_write && (paddr == ADDR_RECORD_DROP_COUNT);
  assign count_clear[COUNT_OVERRUN] = direct_write && (paddr == ADDR_SUBBAND_OVERRUN_COUNT);

  always_ff @(posedge clk) begin
    for (int index = 0; index < COUNTERS; index++) begin
      if (!rst_n) begin
        counter[index] <= '0;
      end else if (count_clear[index]) begin
        counter[index] <= REG_W'(count_step[index]);
      end else if (count_step[index] && (counter[index] != '1)) begin
        counter[index] <= counter[index] + 1'b1;
      end
    end
  end

  // Event kinds that set no status bit only go to the queue
  logic unused_inputs;

  assign unused_inputs = ^{pprot, kind_seen[15:8], kind_seen[0], kind_seen[5:4]};

endmodule
