// =============================================================================
// gdc_tx_regs.sv : APB4 register file of the transmitter
// =============================================================================

module gdc_tx_regs
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  parameter int UNDERRUN_W = 7
) (
  input  logic                       clk,
  input  logic                       rst_n,

  input  logic                       psel,
  input  logic                       penable,
  input  logic                       pwrite,
  input  logic [15:0]                paddr,
  input  logic [31:0]                pwdata,
  input  logic [3:0]                 pstrb,
  input  logic [2:0]                 pprot,
  output logic [31:0]                prdata,
  output logic                       pready,
  output logic                       pslverr,
  output logic                       irq,

  output logic                       run,
  output logic [TX_SCALE_W-1:0]      out_scale,

  output logic                       commit_request,
  input  logic                       commit_pending,
  input  logic                       commit_applied,
  input  logic                       commit_rejected,
  input  logic [3:0]                 reject_reason,
  input  logic [CHANNEL_FIELD_W-1:0] reject_index,

  input  logic                       record_drop,
  input  logic                       underrun_valid,
  input  logic [UNDERRUN_W-1:0]      underrun_symbols,
  input  logic                       overrun_pulse,
  input  logic                       clip_pulse,
  input  logic                       underflow_pulse,
  input  logic                       clip_flag,
  input  logic                       underflow_flag,
  output logic                       clip_clear,
  output logic                       underflow_clear,

  gdc_event_if.sink                  input_event,
  gdc_event_if.sink                  modulator_event,
  gdc_event_if.sink                  scheduler_event,
  gdc_event_if.sink                  subband_event,
  gdc_event_if.sink                  bank_event,

  gdc_tx_done_if.monitor             status_store,

  gdc_access_if.requester            chan_access,
  gdc_access_if.requester            status_access,
  gdc_access_if.requester            profile_access,
  gdc_access_if.requester            coef_access,
  gdc_access_if.requester            pulse_access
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
  localparam logic [15:0] ADDR_RECORD_DROP_COUNT     = 16'h0020;
  localparam logic [15:0] ADDR_UNDERRUN_COUNT        = 16'h0024;
  localparam logic [15:0] ADDR_SUBBAND_OVERRUN_COUNT = 16'h0028;
  localparam logic [15:0] ADDR_CLIP_COUNT            = 16'h002C;
  localparam logic [15:0] ADDR_UNDERFLOW_COUNT       = 16'h0030;
  localparam logic [15:0] ADDR_OUT_SCALE             = 16'h0040;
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
  localparam logic [15:0] ADDR_PULSE_INDEX           = 16'h0090;
  localparam logic [15:0] ADDR_PULSE_DATA            = 16'h0094;

  // ===========================================================================
  // Fields and sizes
  // ===========================================================================

  localparam int IRQ_BITS       = 10;
  localparam int IRQ_APPLIED    = 0;
  localparam int IRQ_REJECTED   = 1;
  localparam int IRQ_UNDERRUN   = 2;
  localparam int IRQ_DROP       = 3;
  localparam int IRQ_OVERRUN    = 4;
  localparam int IRQ_CLIP       = 5;
  localparam int IRQ_UNDERFLOW  = 6;
  localparam int IRQ_PENDING    = 7;
  localparam int IRQ_LOST       = 8;
  localparam int IRQ_BURST      = 9;

  localparam int COUNTERS        = 5;
  localparam int COUNT_DROP      = 0;
  localparam int COUNT_UNDERRUN  = 1;
  localparam int COUNT_OVERRUN   = 2;
  localparam int COUNT_CLIP      = 3;
  localparam int COUNT_UNDERFLOW = 4;

  localparam int PROFILE_ENTRIES = PROFILES * PROFILE_BINS;
  localparam int CHAN_WORD_W     = $clog2(CHAN_WORD_STRIDE);
  localparam int STATUS_WORD_W   = $clog2(STATUS_WORDS);

  // The scheduler writes a done report's status one clock after the report,
  // so a report this many clocks back still counts as a store
  localparam int STORE_LAG = 1;

  // ===========================================================================
  // Registers
  // ===========================================================================

  typedef enum logic [2:0] {
    TARGET_NONE,
    TARGET_CHAN,
    TARGET_STATUS,
    TARGET_PROFILE,
    TARGET_COEF,
    TARGET_PULSE,
    TARGET_EVENT
  } target_e;

  localparam int TARGETS = 6;

  logic [2:0]                     target;
  logic                           target_write;
  logic [1:0]                     target_word;
  logic [REG_W-1:0]               write_word;
  logic                           access_ok;
  logic                           direct_write;
  logic [STATUS_WORD_W-1:0]       status_word;
  logic [REG_W-1:0]               status_snapshot;

  logic [TARGETS:1]               unit_req;
  logic [TARGETS:1]               unit_done;
  logic [TARGETS:1]               unit_error;
  logic [TARGETS:1][REG_W-1:0]    unit_rdata;

  logic [IRQ_BITS-1:0]            irq_status;
  logic [IRQ_BITS-1:0]            irq_enable;
  logic [COUNTERS-1:0][REG_W-1:0]  counter;

  logic [CHANNEL_W-1:0]           chan_index;
  logic [CHANNEL_W-1:0]           status_index;
  logic [TX_PROFILE_INDEX_W-1:0]  profile_index;
  logic [TX_PFB_COEF_INDEX_W-1:0] coef_index;
  logic [TX_PULSE_INDEX_W-1:0]    pulse_index;

  // ===========================================================================
  // Event queue
  // ===========================================================================

  localparam int SOURCES = 5;

  gdc_access_if #(.INDEX_W(EVENT_INDEX_W), .DATA_W(REG_W)) event_access (.clk(clk));

  logic   [SOURCES-1:0] tap_valid;
  event_t               tap_entry [SOURCES];
  logic                 event_pending;
  logic                 event_lost;

  assign tap_valid    = {bank_event.valid, subband_event.valid, scheduler_event.valid,
                         modulator_event.valid, input_event.valid};
  assign tap_entry[0] = input_event.entry;
  assign tap_entry[1] = modulator_event.entry;
  assign tap_entry[2] = scheduler_event.entry;
  assign tap_entry[3] = subband_event.entry;
  assign tap_entry[4] = bank_event.entry;

  gdc_event_queue #(
    .SOURCES (SOURCES),
    .DEPTH   (TX_EVENT_QUEUE_DEPTH)
  ) u_events (
    .clk        (clk),
    .rst_n      (rst_n),
    .post_valid (tap_valid),
    .post_entry (tap_entry),
    .access     (event_access),
    .pending    (event_pending),
    .lost_pulse (event_lost)
  );

  // Kinds posted in this clock, by any source
  logic [15:0] kind_seen;

  always_comb begin
    kind_seen = '0;
    for (int tap = 0; tap < SOURCES; tap++) begin
      if (tap_valid[tap]) begin
        kind_seen[4'(tap_entry[tap].kind)] = 1'b1;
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
          decode_rdata = TX_REG_ID_VALUE;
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
          decode_rdata = {5'd0, reject_index, 12'd0, reject_reason};
          decode_error = pwrite;
        end
        ADDR_IRQ_STATUS: begin
          decode_rdata = REG_W'(irq_status);
        end
        ADDR_IRQ_ENABLE: begin
          decode_rdata = REG_W'(irq_enable);
        end
        ADDR_RECORD_DROP_COUNT: begin
          decode_rdata = counter[COUNT_DROP];
        end
        ADDR_UNDERRUN_COUNT: begin
          decode_rdata = counter[COUNT_UNDERRUN];
        end
        ADDR_SUBBAND_OVERRUN_COUNT: begin
          decode_rdata = counter[COUNT_OVERRUN];
        end
        ADDR_CLIP_COUNT: begin
          decode_rdata = counter[COUNT_CLIP];
        end
        ADDR_UNDERFLOW_COUNT: begin
          decode_rdata = counter[COUNT_UNDERFLOW];
        end
        ADDR_OUT_SCALE: begin
          decode_rdata = REG_W'(out_scale);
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
          decode_error = pwrite && (pwdata >= REG_W'(PROFILE_ENTRIES));
        end
        ADDR_PROFILE_DATA: begin
          decode_target = TARGET_PROFILE;
        end
        ADDR_PFB_COEF_INDEX: begin
          decode_rdata = REG_W'(coef_index);
          decode_error = pwrite && (pwdata >= REG_W'(TX_BANK_TAPS));
        end
        ADDR_PFB_COEF_DATA: begin
          decode_error  = run;
          decode_target = run ? TARGET_NONE : TARGET_COEF;
        end
        ADDR_PULSE_INDEX: begin
          decode_rdata = REG_W'(pulse_index);
          decode_error = pwrite && (pwdata >= REG_W'(TX_PULSE_TAPS));
        end
        ADDR_PULSE_DATA: begin
          decode_target = TARGET_PULSE;
        end
        default: begin
          decode_error = 1'b1;
        end
      endcase
    end
  end

  // ===========================================================================
  // Status stores
  // ===========================================================================

  logic                 store_valid_seen [STORE_LAG];
  logic [CHANNEL_W-1:0] store_channel_seen [STORE_LAG];
  logic                 store_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STORE_LAG; stage++) begin
        store_valid_seen[stage]   <= 1'b0;
        store_channel_seen[stage] <= '0;
      end
    end else begin
      store_valid_seen[0]   <= status_store.valid;
      store_channel_seen[0] <= status_store.channel;
      for (int stage = 1; stage < STORE_LAG; stage++) begin
        store_valid_seen[stage]   <= store_valid_seen[stage - 1];
        store_channel_seen[stage] <= store_channel_seen[stage - 1];
      end
    end
  end

  always_comb begin
    store_match = status_store.valid && (status_store.channel == status_index);
    for (int stage = 0; stage < STORE_LAG; stage++) begin
      store_match = store_match
                 || (store_valid_seen[stage] && (store_channel_seen[stage] == status_index));
    end
  end

  // ===========================================================================
  // Transfer and unit access
  // ===========================================================================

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
    .status_store_hit (store_match),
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
  assign profile_access.wdata = REG_W'(write_word[TX_PROFILE_COEF_W-1:0]);

  assign coef_access.req   = unit_req[TARGET_COEF];
  assign coef_access.write = target_write;
  assign coef_access.index = coef_index;
  assign coef_access.wdata = REG_W'(write_word[TX_PFB_COEF_W-1:0]);

  assign pulse_access.req   = unit_req[TARGET_PULSE];
  assign pulse_access.write = target_write;
  assign pulse_access.index = pulse_index;
  assign pulse_access.wdata = REG_W'(write_word[TX_PULSE_W-1:0]);

  assign event_access.req   = unit_req[TARGET_EVENT];
  assign event_access.write = target_write;
  assign event_access.index = EVENT_INDEX_W'(target_word);
  assign event_access.wdata = write_word;

  assign unit_done  = {event_access.done, pulse_access.done, coef_access.done,
                       profile_access.done, status_access.done, chan_access.done};
  assign unit_error = {event_access.error, pulse_access.error, coef_access.error,
                       profile_access.error, status_access.error, chan_access.error};

  // Table values read back sign-extended from their field width
  assign unit_rdata[TARGET_CHAN]    = chan_access.rdata;
  assign unit_rdata[TARGET_STATUS]  = status_access.rdata;
  assign unit_rdata[TARGET_PROFILE] = REG_W'(signed'(profile_access.rdata[TX_PROFILE_COEF_W-1:0]));
  assign unit_rdata[TARGET_COEF]    = REG_W'(signed'(coef_access.rdata[TX_PFB_COEF_W-1:0]));
  assign unit_rdata[TARGET_PULSE]   = REG_W'(signed'(pulse_access.rdata[TX_PULSE_W-1:0]));
  assign unit_rdata[TARGET_EVENT]   = event_access.rdata;

  // ===========================================================================
  // Direct writes
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run        <= 1'b0;
      irq_enable <= '0;
      out_scale  <= TX_SCALE_RESET;
    end else if (direct_write) begin
      unique case (paddr)
        ADDR_CTRL: begin
          run <= pwdata[0];
        end
        ADDR_IRQ_ENABLE: begin
          irq_enable <= pwdata[IRQ_BITS-1:0];
        end
        ADDR_OUT_SCALE: begin
          out_scale <= pwdata[TX_SCALE_W-1:0];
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
      pulse_index   <= '0;
    end else begin
      if (direct_write && paddr == ADDR_CHAN_INDEX) begin
        chan_index <= CHANNEL_W'(pwdata);
      end
      if (direct_write && paddr == ADDR_STATUS_INDEX) begin
        status_index <= CHANNEL_W'(pwdata);
      end

      // Profile and pulse tables fill their index range, so they wrap by width
      if (direct_write && paddr == ADDR_PROFILE_INDEX) begin
        profile_index <= TX_PROFILE_INDEX_W'(pwdata);
      end else if (access_ok && target == TARGET_PROFILE) begin
        profile_index <= profile_index + 1'b1;
      end

      if (direct_write && paddr == ADDR_PFB_COEF_INDEX) begin
        coef_index <= TX_PFB_COEF_INDEX_W'(pwdata);
      end else if (access_ok && target == TARGET_COEF) begin
        coef_index <= (coef_index == TX_PFB_COEF_INDEX_W'(TX_BANK_TAPS - 1))
                      ? '0 : coef_index + 1'b1;
      end

      if (direct_write && paddr == ADDR_PULSE_INDEX) begin
        pulse_index <= TX_PULSE_INDEX_W'(pwdata);
      end else if (access_ok && target == TARGET_PULSE) begin
        pulse_index <= pulse_index + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Commit and flag clears
  // ===========================================================================

  logic [IRQ_BITS-1:0] irq_clear;

  assign irq_clear = (direct_write && paddr == ADDR_IRQ_STATUS) ? pwdata[IRQ_BITS-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_request  <= 1'b0;
      clip_clear      <= 1'b0;
      underflow_clear <= 1'b0;
    end else begin
      commit_request  <= direct_write && (paddr == ADDR_COMMIT) && pwdata[0];
      clip_clear      <= irq_clear[IRQ_CLIP];
      underflow_clear <= irq_clear[IRQ_UNDERFLOW];
    end
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [IRQ_BITS-1:0] irq_set;

  assign irq_set[IRQ_APPLIED]   = kind_seen[TX_EVENT_COMMIT_APPLIED];
  assign irq_set[IRQ_REJECTED]  = kind_seen[TX_EVENT_COMMIT_REJECTED];
  assign irq_set[IRQ_UNDERRUN]  = kind_seen[TX_EVENT_UNDERRUN];
  assign irq_set[IRQ_DROP]      = kind_seen[TX_EVENT_RECORD_DROP];
  assign irq_set[IRQ_OVERRUN]   = kind_seen[TX_EVENT_SUBBAND_OVERRUN];
  assign irq_set[IRQ_CLIP]      = 1'b0;
  assign irq_set[IRQ_UNDERFLOW] = 1'b0;
  assign irq_set[IRQ_PENDING]   = 1'b0;
  assign irq_set[IRQ_LOST]      = event_lost;
  assign irq_set[IRQ_BURST]     = kind_seen[TX_EVENT_BURST_START] || kind_seen[TX_EVENT_BURST_END];

  // The bank keeps the sticky clip and underflow flags, and these bits mirror
  // them. A clear reaches the bank one clock after the write, and a clip or an
  // underflow in that clock keeps the flag set. In the clock after the clear
  // the bit is therefore the bank's flag itself, the value
  // (flag && !clear) || set that the bank holds after the clear.
  logic [IRQ_BITS-1:0] irq_mirror;
  logic                clip_cleared;
  logic                underflow_cleared;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_mirror        <= '0;
      clip_cleared      <= 1'b0;
      underflow_cleared <= 1'b0;
      irq               <= 1'b0;
    end else begin
      irq_mirror                <= (irq_mirror & ~irq_clear) | irq_set;
      irq_mirror[IRQ_CLIP]      <= clip_flag && !clip_clear;
      irq_mirror[IRQ_UNDERFLOW] <= underflow_flag && !underflow_clear;
      irq_mirror[IRQ_PENDING]   <= event_pending;
      clip_cleared              <= clip_clear;
      underflow_cleared         <= underflow_clear;
      irq                       <= |(irq_status & irq_enable);
    end
  end

  always_comb begin
    irq_status                = irq_mirror;
    irq_status[IRQ_CLIP]      = irq_mirror[IRQ_CLIP] || (clip_cleared && clip_flag);
    irq_status[IRQ_UNDERFLOW] = irq_mirror[IRQ_UNDERFLOW] || (underflow_cleared && underflow_flag);
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [REG_W-1:0]    count_step [COUNTERS];
  logic [COUNTERS-1:0] count_clear;

  assign count_step[COUNT_DROP]      = REG_W'(record_drop);
  assign count_step[COUNT_UNDERRUN]  = underrun_valid ? REG_W'(underrun_symbols) : '0;
  assign count_step[COUNT_OVERRUN]   = REG_W'(overrun_pulse);
  assign count_step[COUNT_CLIP]      = REG_W'(clip_pulse);
  assign count_step[COUNT_UNDERFLOW] = REG_W'(underflow_pulse);

  assign count_clear[COUNT_DROP]      = direct_write && (paddr == ADDR_RECORD_DROP_COUNT);
  assign count_clear[COUNT_UNDERRUN]  = direct_write && (paddr == ADDR_UNDERRUN_COUNT);
  assign count_clear[COUNT_OVERRUN]   = direct_write && (paddr == ADDR_SUBBAND_OVERRUN_COUNT);
  assign count_clear[COUNT_CLIP]      = direct_write && (paddr == ADDR_CLIP_COUNT);
  assign count_clear[COUNT_UNDERFLOW] = direct_write && (paddr == ADDR_UNDERFLOW_COUNT);

  // Saturating sums, one bit wider to catch the carry
  logic [REG_W:0] count_sum [COUNTERS];

  always_comb begin
    for (int index = 0; index < COUNTERS; index++) begin
      count_sum[index] = {1'b0, counter[index]} + {1'b0, count_step[index]};
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < COUNTERS; index++) begin
      if (!rst_n) begin
        counter[index] <= '0;
      end else if (count_clear[index]) begin
        counter[index] <= count_step[index];
      end else if (count_sum[index][REG_W]) begin
        counter[index] <= '1;
      end else begin
        counter[index] <= count_sum[index][REG_W-1:0];
      end
    end
  end

  // Event kinds that set no status bit only go to the queue
  logic unused_inputs;

  assign unused_inputs = ^{pprot, kind_seen[15:8], kind_seen[0],
                           status_store.status};

endmodule
