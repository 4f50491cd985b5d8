// =============================================================================
// gdc_formal_tx_pfb.sv : synthesis bank history proof harness
// =============================================================================

module gdc_formal_tx_pfb
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input logic clk,
  input logic run_free,
  input logic ready_free,
  input logic sample_free
);

  localparam int SLOTS    = TX_BANK_HISTORY + 2;
  localparam int SLOT_W   = $clog2(SLOTS);
  localparam int BIN_W    = $clog2(TX_BANK_BRANCHES);
  localparam int BANKS    = 2 * TX_BANK_LANES;
  localparam int ROWS     = TX_BANK_BRANCHES / BANKS;
  localparam int ROW_W    = $clog2(ROWS);
  localparam int NUMBER_W = 6;
  localparam int COUNT_W  = BIN_W + 1;

  // Slot states of the reference history
  localparam logic [1:0] SLOT_NONE    = 2'd0;
  localparam logic [1:0] SLOT_FILLING = 2'd1;
  localparam logic [1:0] SLOT_FULL    = 2'd2;

  // ===========================================================================
  // Environment choices, free or scripted
  // ===========================================================================

  logic run;
  logic ready_choice;
  logic sample_choice;

  // ===========================================================================
  // Interfaces and unit
  // ===========================================================================

  gdc_stream_if #(.W(TX_SUB_W), .INDEX_W(BIN_W), .TAG_W(1))           subband_link (.clk(clk));
  gdc_tx_timeline_if                                                  timeline (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PFB_COEF_INDEX_W), .DATA_W(REG_W))     coef_access (.clk(clk));
  gdc_event_if                                                        events (.clk(clk));

  logic        reset_n;
  logic        m_axis_tvalid;
  logic [31:0] m_axis_tdata;
  logic [0:0]  m_axis_tuser;
  logic        clip_pulse;
  logic        clip_flag;
  logic        underflow_pulse;
  logic        underflow_flag;

  gdc_tx_pfb u_pfb (
    .clk             (clk),
    .rst_n           (reset_n),
    .run             (run),
    .out_scale       (TX_SCALE_RESET),
    .timeline        (timeline),
    .subband_in      (subband_link),
    .coef_access     (coef_access),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (ready_choice),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tuser    (m_axis_tuser),
    .clip_pulse      (clip_pulse),
    .clip_flag       (clip_flag),
    .clip_clear      (1'b0),
    .underflow_pulse (underflow_pulse),
    .underflow_flag  (underflow_flag),
    .underflow_clear (1'b0),
    .event_out       (events)
  );

  assign coef_access.req   = 1'b0;
  assign coef_access.write = 1'b0;
  assign coef_access.index = '0;
  assign coef_access.wdata = '0;

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign reset_n = started;

  // ===========================================================================
  // Sub-band buffer stub
  // ===========================================================================

  // Each tick is answered with the PFB frame's 256 samples in branch order,
  // with any gaps
  logic             stream_due;
  logic [BIN_W-1:0] stream_index;
  logic             send;

  assign send = stream_due && sample_choice;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      stream_due   <= 1'b0;
      stream_index <= '0;
    end else begin
      if (timeline.tick) begin
        stream_due <= 1'b1;
      end else if (send && (stream_index == '1)) begin
        stream_due <= 1'b0;
      end
      if (send) begin
        stream_index <= stream_index + 1'b1;
      end
    end
  end

  assign subband_link.valid = send;
  assign subband_link.re    = '0;
  assign subband_link.im    = '0;
  assign subband_link.index = stream_index;
  assign subband_link.first = (stream_index == '0);
  assign subband_link.last  = (stream_index == '1);
  assign subband_link.tag   = '0;

  // ===========================================================================
  // History reference
  // ===========================================================================

  // Transforms are numbered from the rise of RUN. A slot is full once every
  // one of its 256 bins has reached its bank.
  logic                restart;
  logic                write_first;
  logic [SLOT_W-1:0]   write_slot;
  logic [NUMBER_W-1:0] made;
  logic [1:0]          slot_state [SLOTS];
  logic [NUMBER_W-1:0] slot_number [SLOTS];
  logic [COUNT_W-1:0]  slot_bins [SLOTS];
  logic [NUMBER_W-1:0] passes;
  logic                passes_many;

  assign restart     = u_pfb.restart;
  assign write_first = u_pfb.fft_out.valid && u_pfb.fft_out.first;
  assign write_slot  = u_pfb.write_slot;

  always_ff @(posedge clk) begin
    if (!reset_n || restart) begin
      made        <= '0;
      passes      <= '0;
      passes_many <= 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_state[slot] <= SLOT_NONE;
        slot_bins[slot]  <= '0;
      end
    end else begin
      if (u_pfb.fft_out.valid && u_pfb.fft_out.last) begin
        made <= made + 1'b1;
      end
      if (u_pfb.frame_start) begin
        passes <= passes + 1'b1;
        if (passes == NUMBER_W'(TX_BANK_HISTORY)) begin
          passes_many <= 1'b1;
        end
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [COUNT_W-1:0] count;
        count = slot_bins[slot];
        if (write_first && (write_slot == SLOT_W'(slot))) begin
          count = '0;
        end
        for (int bank = 0; bank < BANKS; bank++) begin
          if (u_pfb.u_history.hold_write[bank]
              && (u_pfb.u_history.hold_address[bank][ROW_W +: SLOT_W] == SLOT_W'(slot))) begin
            count = count + 1'b1;
          end
        end
        slot_bins[slot] <= count;
        if (write_first && (write_slot == SLOT_W'(slot))) begin
          slot_state[slot]  <= SLOT_FILLING;
          slot_number[slot] <= made;
        end else if (count == COUNT_W'(TX_BANK_BRANCHES)) begin
          slot_state[slot] <= SLOT_FULL;
        end
      end
    end
  end

  // The pass started as the k-th since RUN is made of transform k and the
  // 23 before it, tap t reading transform k - t
  logic [NUMBER_W-1:0] pass_number;
  logic [NUMBER_W-1:0] tap_number;
  logic                tap_exists;
  logic [SLOT_W-1:0]   read_slot;
  logic                read_valid;
  logic [SLOT_W-1:0]   base_slot;
  logic [SLOT_W-1:0]   read_distance;

  assign pass_number   = passes - 1'b1;
  assign tap_number    = pass_number - NUMBER_W'(u_pfb.tap);
  assign tap_exists    = passes_many || (NUMBER_W'(u_pfb.tap) <= pass_number);
  assign read_slot     = u_pfb.read_slot;
  assign read_valid    = (32'(read_slot) < SLOTS) && u_pfb.u_history.slot_valid[read_slot];
  assign base_slot     = u_pfb.base_slot;

  function automatic logic [SLOT_W-1:0] distance(logic [SLOT_W-1:0] from, logic [SLOT_W-1:0] to);
    return (from >= to) ? from - to : from + SLOT_W'(SLOTS) - to;
  endfunction

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      // A pass reads only whole transforms, each of its own age, and reads
      // as zero a tap older than the rise of RUN
      if (u_pfb.issuing) begin
        a_history_valid_whole : assert (!read_valid || (slot_state[read_slot] == SLOT_FULL));
        a_history_valid_age : assert (read_valid == tap_exists);
        if (read_valid) begin
          a_history_number : assert (slot_number[read_slot] == tap_number);
        end
        a_history_slot_range : assert (distance(base_slot, read_slot) < SLOT_W'(TX_BANK_HISTORY));
      end

      // A pass starts once its newest transform is whole
      if (u_pfb.frame_start) begin
        a_history_start_whole : assert (u_pfb.u_history.slot_valid[u_pfb.next_base_slot]
                                        && (slot_state[u_pfb.next_base_slot] == SLOT_FULL)
                                        && (slot_number[u_pfb.next_base_slot] == passes));
      end

    end
  end

  // No bin lands in a slot that the pass in progress reads
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always_ff @(posedge clk) begin
      if (reset_n && started && u_pfb.u_history.hold_write[bank] && u_pfb.issuing) begin
        a_history_write_clear : assert (distance(base_slot, u_pfb.u_history.hold_address[bank][ROW_W +: SLOT_W])
                                        >= SLOT_W'(TX_BANK_HISTORY));
      end
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic older_read;
  logic zero_tap;

  assign older_read = u_pfb.issuing && read_valid && (u_pfb.tap != '0);
  assign zero_tap   = u_pfb.issuing && !read_valid;

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      c_history_older_read : cover (older_read);
      c_history_zero_tap : cover (zero_tap);
    end
  end

  logic [1:0] hits;
  logic [1:0] covered;

  assign hits = {older_read, zero_tap};

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      covered <= '0;
    end else begin
      covered <= covered | hits;
    end
  end

`ifdef GDC_FORMAL_REACH
  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      a_reach_covers : assert ((covered | hits) != '1);
    end
  end
`endif

`ifdef GDC_FORMAL_SCENARIO
  // RUN is set from the start, the consumer is always ready and each
  // PFB frame's samples come without a gap
  assign run           = 1'b1;
  assign ready_choice  = 1'b1;
  assign sample_choice = 1'b1;
`else
  assign run           = run_free;
  assign ready_choice  = ready_free;
  assign sample_choice = sample_free;
`endif

endmodule
