// =============================================================================
// gdc_subband_buffer.sv : sub-band frame buffer and forward-job reader
// =============================================================================

module gdc_subband_buffer
  import gdc_pkg::*;
(
  input  logic         clk,
  input  logic         rst_n,
  input  logic         run,
  gdc_stream_if.sink   subband_in,
  gdc_slot_if.timer    slot,
  gdc_stream_if.source job_out
);

  // ===========================================================================
  // Structure
  // ===========================================================================

  localparam int SAMPLE_W    = 2 * SUB_W;
  localparam int RING_W      = $clog2(SUB_DEPTH);
  localparam int BANK_DEPTH  = SUBBANDS * SUB_DEPTH / SUB_BANKS;
  localparam int ADDRESS_W   = $clog2(BANK_DEPTH);
  localparam int QUEUE_W     = $clog2(SUB_QUEUE_DEPTH);
  localparam int AGE_W       = RING_W + 1;
  localparam int BRANCH_W    = $clog2(PFB_BRANCHES);
  localparam int READ_LATENCY = ram_read_latency(1'b1);
  localparam int OUTPUT_DELAY = READ_LATENCY + 1;

  // The scaled build keeps the job timing and leaves the sample memory out
  localparam int JOB_LENGTH = TIME_SCALED ? FWD_JOB_CLOCKS : SUB_DEPTH;
  localparam logic [RING_W-1:0] JOB_LAST = RING_W'(JOB_LENGTH - 1);

  localparam logic signed [SUB_W-1:0] SUB_MAX = {1'b0, {(SUB_W - 1) {1'b1}}};
  localparam logic signed [SUB_W-1:0] SUB_MIN = {1'b1, {(SUB_W - 1) {1'b0}}};

  typedef struct packed {
    logic [ADDRESS_W-1:0] address;
    logic [SAMPLE_W-1:0]  data;
  } write_entry_t;

  typedef struct packed {
    logic               valid;
    logic               bank;
    logic [RING_W-1:0]  count;
  } read_ctrl_t;

  function automatic logic signed [SUB_W-1:0] negate(input logic signed [SUB_W-1:0] value);
    return (value == SUB_MIN) ? SUB_MAX : -value;
  endfunction

  // ===========================================================================
  // Input and rotation
  // ===========================================================================

  fold_tag_t              in_tag;
  logic                   frame_end;

  // The scaled build leaves the sample path unread
  // verilator lint_off UNUSEDSIGNAL
  logic                   write_valid;
  logic                   write_bank;
  write_entry_t           write_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic [RING_W-1:0]      ring;
  logic [AGE_W-1:0]       overload_age;
  logic                   in_range;
  logic                   flip;

  assign in_tag    = fold_tag_t'(subband_in.tag);
  assign frame_end = subband_in.valid && subband_in.last;
  assign flip      = subband_in.index[0] && in_tag.pfb_frame[0];

  if (SUBBANDS < PFB_BRANCHES) begin : g_range
    assign in_range = subband_in.index[BRANCH_W-1:SUBBAND_W] == '0;
  end else begin : g_all
    assign in_range = 1'b1;
  end

  // Odd sub-bands of odd PFB frames are negated
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= subband_in.valid && in_range;
    end
  end

  always_ff @(posedge clk) begin
    write_bank          <= ring[0] ^ subband_in.index[0];
    write_entry.address <= {subband_in.index[SUBBAND_W-1:0], ring[RING_W-1:1]};
    write_entry.data    <= flip ? {negate(subband_in.im), negate(subband_in.re)}
                                : {subband_in.im, subband_in.re};
  end

  // Ring slot and overload age advance with the last sample of a PFB frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring         <= '0;
      overload_age <= '1;
    end else if (frame_end) begin
      ring <= ring + 1'b1;
      if (in_tag.overload) begin
        overload_age <= '0;
      end else if (in_tag.run_start) begin
        overload_age <= '1;
      end else if (overload_age != '1) begin
        overload_age <= overload_age + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Slot timeline
  // ===========================================================================

  logic                      timer_start;
  logic [SUBBAND_W-1:0]      timer_slot;
  logic [SUBBAND_W-1:0]      timer_subband;
  logic [FRAME_NUMBER_W-1:0] timer_frame;
  logic                      timer_primed;

  gdc_subband_timer u_timer (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (run),
    .frame_end       (frame_end),
    .frame_tag       (in_tag.pfb_frame),
    .frame_run_start (in_tag.run_start),
    .start           (timer_start),
    .slot            (timer_slot),
    .subband         (timer_subband),
    .frame           (timer_frame),
    .primed          (timer_primed)
  );

  assign slot.start   = timer_start;
  assign slot.slot    = timer_slot;
  assign slot.subband = timer_subband;
  assign slot.frame   = timer_frame;
  assign slot.primed  = timer_primed;

  // ===========================================================================
  // Job reader
  // ===========================================================================

  logic                      job_active;
  logic [RING_W-1:0]         job_count;
  logic [RING_W-1:0]         job_ring;
  logic                      read_bank;

  // The scaled build reads no memory
  // verilator lint_off UNUSEDSIGNAL
  logic [RING_W-1:0]         read_slot;
  logic [SUBBAND_W-1:0]      job_subband;
  // verilator lint_on UNUSEDSIGNAL
  fwd_tag_t                  job_tag;
  fwd_tag_t                  offer_tag;
  logic [RING_W-1:0]         offer_ring;
  logic                      offer_primed;
  logic                      job_begin;
  read_ctrl_t                read_pipe [OUTPUT_DELAY];

  // A start offers the job for one clock, and issue takes it in the next
  always_ff @(posedge clk) begin
    if (timer_start) begin
      offer_tag.subband  <= timer_subband;
      offer_tag.frame    <= timer_frame;
      offer_tag.overload <= overload_age < AGE_W'(JOB_INPUT_PFB_FRAMES);
      offer_ring         <= ring;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_primed <= 1'b0;
    end else begin
      offer_primed <= timer_start && timer_primed;
    end
  end

  assign job_begin = slot.issue && offer_primed && !job_active;
  assign read_slot = job_ring + job_count;
  assign read_bank = read_slot[0] ^ job_subband[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_active <= 1'b0;
      job_count  <= '0;
    end else if (job_begin) begin
      job_active <= 1'b1;
      job_count  <= '0;
    end else if (job_active) begin
      job_count <= job_count + 1'b1;
      if (job_count == JOB_LAST) begin
        job_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_begin) begin
      job_ring    <= offer_ring;
      job_subband <= offer_tag.subband;
      job_tag     <= offer_tag;
    end
  end

  // ===========================================================================
  // Write queues and banks
  // ===========================================================================

  logic [SAMPLE_W-1:0]  bank_data [SUB_BANKS];

  // Queue state for the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [SUB_BANKS-1:0] bank_push;
  logic [SUB_BANKS-1:0] bank_pop;
  logic [SUB_BANKS-1:0] bank_full;
  logic [ADDRESS_W-1:0] bank_write_address [SUB_BANKS];
  // verilator lint_on UNUSEDSIGNAL

  for (genvar bank = 0; bank < SUB_BANKS && !TIME_SCALED; bank++) begin : g_bank
    write_entry_t         queue [SUB_QUEUE_DEPTH];
    logic [QUEUE_W-1:0]   head;
    logic [QUEUE_W-1:0]   tail;
    logic [QUEUE_W:0]     count;
    logic                 push;
    logic                 pop;
    logic                 read_this;
    logic [ADDRESS_W-1:0] read_address;

    assign read_this    = job_active && (read_bank == bank[0]);
    assign read_address = {job_subband, read_slot[RING_W-1:1]};
    assign push         = write_valid && (write_bank == bank[0]);

    // A queued write waits while the job reads its bank, so the oldest sample
    // is read before a back-to-back frame can replace it
    assign pop          = (count != '0) && !read_this;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head  <= '0;
        tail  <= '0;
        count <= '0;
      end else begin
        if (push) begin
          tail <= tail + 1'b1;
        end
        if (pop) begin
          head <= head + 1'b1;
        end
        count <= count + (QUEUE_W + 1)'(push) - (QUEUE_W + 1)'(pop);
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        queue[tail] <= write_entry;
      end
    end

    assign bank_push[bank]          = push;
    assign bank_pop[bank]           = pop;
    assign bank_full[bank]          = count == (QUEUE_W + 1)'(SUB_QUEUE_DEPTH);
    assign bank_write_address[bank] = queue[head].address;

    // A full-size bank tiles 64 macros, so its requests are distributed
    gdc_ram_sp #(
      .DEPTH       (BANK_DEPTH),
      .WIDTH       (SAMPLE_W),
      .MACRO       ("2048x39"),
      .DISTRIBUTED (1'b1)
    ) u_ram (
      .clk        (clk),
      .enable     (read_this || pop),
      .write      (pop),
      .address    (pop ? queue[head].address : read_address),
      .write_data (queue[head].data),
      .read_data  (bank_data[bank])
    );
  end

  if (TIME_SCALED) begin : g_no_banks
    assign bank_data          = '{default: '0};
    assign bank_push          = '0;
    assign bank_pop           = '0;
    assign bank_full          = '0;
    assign bank_write_address = '{default: '0};
  end

  // ===========================================================================
  // Job stream
  // ===========================================================================

  read_ctrl_t          data_ctrl;
  logic [SAMPLE_W-1:0] job_sample;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < OUTPUT_DELAY; stage++) begin
        read_pipe[stage] <= '0;
      end
    end else begin
      read_pipe[0] <= '{valid: job_active, bank: read_bank, count: job_count};
      for (int stage = 1; stage < OUTPUT_DELAY; stage++) begin
        read_pipe[stage] <= read_pipe[stage-1];
      end
    end
  end

  assign data_ctrl  = read_pipe[READ_LATENCY-1];
  assign job_sample = bank_data[data_ctrl.bank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_out.valid <= 1'b0;
      slot.done     <= 1'b0;
    end else begin
      job_out.valid <= data_ctrl.valid;
      slot.done     <= data_ctrl.valid && (data_ctrl.count == JOB_LAST);
    end
  end

  always_ff @(posedge clk) begin
    job_out.re    <= job_sample[SUB_W-1:0];
    job_out.im    <= job_sample[SAMPLE_W-1:SUB_W];
    job_out.index <= data_ctrl.count;
    job_out.first <= data_ctrl.count == '0;
    job_out.last  <= data_ctrl.count == JOB_LAST;
    job_out.tag   <= job_tag;
  end

endmodule
