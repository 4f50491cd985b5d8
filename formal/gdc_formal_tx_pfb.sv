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
  input logic sample_free,
  input logic transform_free
);

  localparam int SLOTS    = TX_BANK_HISTORY + 2;
  localparam int SLOT_W   = $clog2(SLOTS);
  localparam int BIN_W    = $clog2(TX_BANK_BRANCHES);
  localparam int BANKS    = 2 * TX_BANK_LANES;
  localparam int ROWS     = TX_BANK_BRANCHES / BANKS;
  localparam int ROW_W    = $clog2(ROWS);
  localparam int NUMBER_W = 6;
  localparam int PASS_W   = SLOT_W;
  localparam int AHEAD_W  = 3;
  localparam int OPEN_W   = 4;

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
  logic transform_choice;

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

  assign u_pfb.u_fft.go = transform_choice;

  assign coef_access.req   = 1'b0;
  assign coef_access.write = 1'b0;
  assign coef_access.index = '0;
  assign coef_access.wdata = '0;

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Reset is held for two clocks, so that the output registers of the
  // transform stand-in, which have no reset, take the reset point
  logic [1:0] reset_clocks = '0;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      reset_clocks <= reset_clocks + 1'b1;
    end
  end

  assign reset_n = reset_clocks[1];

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
  // Slot arithmetic
  // ===========================================================================

  function automatic logic [SLOT_W-1:0] slot_after(logic [SLOT_W-1:0] slot, int unsigned count);
    int unsigned sum;
    sum = 32'(slot) + count;
    return SLOT_W'((sum >= SLOTS) ? sum - SLOTS : sum);
  endfunction

  function automatic logic [SLOT_W-1:0] slot_before(logic [SLOT_W-1:0] slot, int unsigned count);
    return (32'(slot) >= count) ? SLOT_W'(32'(slot) - count) : SLOT_W'(32'(slot) + SLOTS - count);
  endfunction

  function automatic logic [SLOT_W-1:0] distance(logic [SLOT_W-1:0] from, logic [SLOT_W-1:0] to);
    return (from >= to) ? from - to : from + SLOT_W'(SLOTS) - to;
  endfunction

  // ===========================================================================
  // History reference
  // ===========================================================================

  // Transforms and passes are numbered from the rise of RUN. A slot is full
  // once its last bin has been taken and no hold keeps a bin of it past the
  // clock. No hold is loaded over a bin that it still keeps
  // (a_history_hold_free), so every one of the 256 bins is then in its bank.
  logic                restart;
  logic                write_first;
  logic                write_last;
  logic [SLOT_W-1:0]   write_slot;
  logic [SLOT_W-1:0]   hold_slot [BANKS];
  logic [NUMBER_W-1:0] made;
  logic [NUMBER_W-1:0] passes;
  logic [PASS_W-1:0]   pass_count;
  logic [1:0]          slot_state [SLOTS];
  logic [NUMBER_W-1:0] slot_number [SLOTS];
  logic [SLOTS-1:0]    slot_holding;
  logic [SLOTS-1:0]    slot_kept;

  assign restart     = u_pfb.restart;
  assign write_first = u_pfb.fft_out.valid && u_pfb.fft_out.first;
  assign write_last  = u_pfb.fft_out.valid && u_pfb.fft_out.last;
  assign write_slot  = u_pfb.write_slot;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_hold_slot
    assign hold_slot[bank] = u_pfb.u_history.hold_address[bank][ROW_W +: SLOT_W];
  end

  always_comb begin
    slot_holding = '0;
    slot_kept    = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (u_pfb.u_history.hold_valid[bank] && (32'(hold_slot[bank]) < SLOTS)) begin
        slot_holding[hold_slot[bank]] = 1'b1;
        if (!u_pfb.u_history.hold_write[bank]) begin
          slot_kept[hold_slot[bank]] = 1'b1;
        end
      end
    end
  end

  // The pass count stops at 31, which is past every age that a tap reads
  always_ff @(posedge clk) begin
    if (!reset_n || restart) begin
      made       <= '0;
      passes     <= '0;
      pass_count <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_state[slot] <= SLOT_NONE;
      end
    end else begin
      if (write_last) begin
        made <= made + 1'b1;
      end
      if (u_pfb.frame_start) begin
        passes <= passes + 1'b1;
        if (pass_count != '1) begin
          pass_count <= pass_count + 1'b1;
        end
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (write_first && (write_slot == SLOT_W'(slot))) begin
          slot_state[slot]  <= SLOT_FILLING;
          slot_number[slot] <= made;
        end else if ((slot_state[slot] == SLOT_FILLING) && (write_slot != SLOT_W'(slot))
                     && !slot_kept[slot]) begin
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

  assign pass_number = passes - 1'b1;
  assign tap_number  = pass_number - NUMBER_W'(u_pfb.tap);
  assign tap_exists  = (pass_count > PASS_W'(TX_BANK_HISTORY)) || (PASS_W'(u_pfb.tap) < pass_count);
  assign read_slot   = u_pfb.read_slot;
  assign read_valid  = (32'(read_slot) < SLOTS) && u_pfb.u_history.slot_valid[read_slot];
  assign base_slot   = u_pfb.base_slot;

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (reset_n) begin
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

  // No bin lands in a slot that the pass in progress reads, and no bin is
  // lost from its hold
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always_ff @(posedge clk) begin
      if (reset_n) begin
        if (u_pfb.u_history.hold_write[bank] && u_pfb.issuing) begin
          a_history_write_clear : assert (distance(base_slot, hold_slot[bank])
                                          >= SLOT_W'(TX_BANK_HISTORY));
        end
        if (u_pfb.u_history.hold_load[bank]) begin
          a_history_hold_free : assert (!u_pfb.u_history.hold_valid[bank]
                                        || u_pfb.u_history.hold_write[bank]);
        end
      end
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // Transforms on their way, from the tick to the start of their pass
  logic               landing;
  logic               filling;
  logic [AHEAD_W-1:0] ahead;
  logic [OPEN_W-1:0]  in_flight;
  logic [SLOT_W-1:0]  previous_slot;
  logic [PASS_W:0]    valid_count;
  logic [PASS_W:0]    begun_count;

  assign landing       = u_pfb.u_history.last_pipe[0] || u_pfb.u_history.last_pipe[1];
  assign filling       = u_pfb.u_fft.sending || write_last;
  assign ahead         = AHEAD_W'(u_pfb.ready_frames) + AHEAD_W'(u_pfb.u_history.written)
                         + AHEAD_W'(u_pfb.u_history.last_pipe[0])
                         + AHEAD_W'(u_pfb.u_history.last_pipe[1]);
  assign in_flight     = OPEN_W'(u_pfb.issuing) + OPEN_W'(ahead) + OPEN_W'(filling)
                         + OPEN_W'(u_pfb.u_fft.pending) + OPEN_W'(u_pfb.stream_open);
  assign previous_slot = slot_before(write_slot, 1);
  assign valid_count   = (PASS_W + 1)'(pass_count) + (PASS_W + 1)'(u_pfb.ready_frames)
                         + (PASS_W + 1)'(u_pfb.u_history.written);
  assign begun_count   = (PASS_W + 1)'(pass_count) + (PASS_W + 1)'(ahead)
                         + (PASS_W + 1)'(filling && !write_first);

  // The transform point is cleared in the first clock of reset
  always_ff @(posedge clk) begin
    if (reset_clocks == 2'd1) begin
      a_inv_reset : assert (u_pfb.u_fft.point == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (reset_n) begin
      // Frame counts
      a_inv_open : assert (OPEN_W'(u_pfb.open_frames) == in_flight);
      a_inv_stopped : assert (!u_pfb.stopped || (u_pfb.open_frames == '0));
      a_inv_made : assert (made - passes == NUMBER_W'(ahead));

      // Transform stand-in
      a_inv_fft_index : assert (u_pfb.fft_out.index == u_pfb.u_fft.point - BIN_W'(u_pfb.fft_out.valid));
      a_inv_fft_sending : assert (u_pfb.u_fft.sending == (u_pfb.u_fft.point != '0));
      a_inv_fft_marks : assert ((u_pfb.fft_out.first == (u_pfb.fft_out.index == '0))
                                && (u_pfb.fft_out.last == (u_pfb.fft_out.index == '1)));
      a_inv_landing_apart : assert ((3'(write_last) + 3'(u_pfb.u_history.last_pipe[0])
                                     + 3'(u_pfb.u_history.last_pipe[1]) + 3'(u_pfb.u_history.written))
                                    <= 3'd1);
      a_inv_landing_index : assert ((!u_pfb.u_history.last_pipe[0] || (u_pfb.fft_out.index == '0))
                                    && (!u_pfb.u_history.last_pipe[1] || (u_pfb.fft_out.index <= BIN_W'(1)))
                                    && (!u_pfb.u_history.written || (u_pfb.fft_out.index <= BIN_W'(2))));

      // Slot pointers
      a_inv_slot_range : assert ((32'(write_slot) < SLOTS) && (32'(base_slot) < SLOTS)
                                 && (32'(u_pfb.next_base_slot) < SLOTS) && (32'(read_slot) < SLOTS));
      a_inv_write_slot : assert (write_slot == slot_after(u_pfb.next_base_slot, 32'(ahead)));
      a_inv_last_slot : assert ((!u_pfb.u_history.last_pipe[0] || (u_pfb.u_history.last_slot[0] == previous_slot))
                                && (!u_pfb.u_history.last_pipe[1] || (u_pfb.u_history.last_slot[1] == previous_slot)));
      if (pass_count == '0) begin
        a_inv_base_reset : assert ((base_slot == '0) && (u_pfb.next_base_slot == '0));
      end else begin
        a_inv_base_next : assert (u_pfb.next_base_slot == slot_after(base_slot, 1));
      end
      if (32'(pass_count) < SLOTS) begin
        a_inv_base_count : assert (u_pfb.next_base_slot == SLOT_W'(pass_count));
      end

      // MAC pass position
      if (u_pfb.issuing) begin
        a_inv_issue : assert ((pass_count != '0) && (32'(u_pfb.tap) < TX_BANK_PRODUCTS)
                              && (read_slot == slot_before(base_slot, 32'(u_pfb.tap))));
      end else begin
        a_inv_idle : assert ((u_pfb.tap == '0) && (u_pfb.group == '0) && !u_pfb.phase
                             && (read_slot == base_slot));
      end

      // The slot being written is filling from its first bin on
      if (filling && !write_first) begin
        a_inv_filling : assert (slot_state[write_slot] == SLOT_FILLING);
      end
    end
  end

  // A bin waits in its hold for at most one clock, so a hold loaded in the
  // clock before belongs to the bank of the bin before the present one
  logic [BANKS-1:0] hold_fresh;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      hold_fresh <= '0;
    end else begin
      hold_fresh <= u_pfb.u_history.hold_load;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_hold
    always_ff @(posedge clk) begin
      if (reset_n) begin
        if (hold_fresh[bank]) begin
          a_inv_hold_fresh : assert (u_pfb.u_history.hold_valid[bank]
                                     && (u_pfb.fft_out.index[2:0] == 3'(bank + 1)));
        end else if (u_pfb.u_history.hold_valid[bank]) begin
          a_inv_hold_waited : assert (u_pfb.u_history.hold_write[bank]);
        end
        if (u_pfb.u_history.hold_valid[bank]) begin
          if (hold_fresh[bank] ? u_pfb.u_history.last_pipe[0] : landing) begin
            a_inv_hold_previous : assert (hold_slot[bank] == previous_slot);
          end else begin
            a_inv_hold_slot : assert ((hold_slot[bank] == write_slot) && filling && !write_first);
          end
        end
      end
    end
  end

  // Numbers of the newest slots and of the pass's own transform
  always_ff @(posedge clk) begin
    if (reset_n) begin
      if (slot_state[previous_slot] != SLOT_NONE) begin
        a_inv_number_newest : assert (slot_number[previous_slot] == made - 1'b1);
      end
      if (slot_state[write_slot] == SLOT_FILLING) begin
        a_inv_number_filling : assert (slot_number[write_slot] == made);
      end
      if (pass_count != '0) begin
        a_inv_number_base : assert (slot_number[base_slot] == pass_number);
      end
    end
  end

  // Slot states against holds, valid bits and numbers. Each slot holds the
  // transform after that of the slot before it, except where the write
  // position divides the newest from the oldest.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    localparam logic [SLOT_W-1:0] NEXT = SLOT_W'((slot + 1) % SLOTS);

    always_ff @(posedge clk) begin
      if (reset_n) begin
        a_inv_valid : assert (u_pfb.u_history.slot_valid[slot] == (32'(slot) < 32'(valid_count)));
        a_inv_begun : assert ((slot_state[slot] != SLOT_NONE) == (32'(slot) < 32'(begun_count)));

        case (slot_state[slot])
          SLOT_NONE: begin
            a_inv_none : assert (!slot_holding[slot] && !u_pfb.u_history.slot_valid[slot]);
          end
          SLOT_FULL: begin
            a_inv_full : assert (!slot_holding[slot]);
          end
          SLOT_FILLING: begin
            a_inv_partial : assert (((write_slot == SLOT_W'(slot)) && filling && !write_first)
                                    || ((previous_slot == SLOT_W'(slot)) && landing));
          end
          default: begin
            a_inv_state : assert (1'b0);
          end
        endcase

        if ((slot_state[slot] != SLOT_NONE) && (slot_state[NEXT] != SLOT_NONE)
            && ((write_slot == NEXT) ? (slot_state[NEXT] == SLOT_FILLING)
                                     : !((write_slot == SLOT_W'(slot)) && (slot_state[slot] == SLOT_FILLING)))) begin
          a_inv_number : assert (slot_number[NEXT] == slot_number[slot] + 1'b1);
        end
      end
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic [1:0] run_rises;
  logic       older_read;
  logic       zero_tap;
  logic       rerun;
  logic       rerun_zero;
  logic       wrap_read;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      run_rises <= '0;
    end else if (restart && (run_rises != '1)) begin
      run_rises <= run_rises + 1'b1;
    end
  end

  assign older_read = u_pfb.issuing && read_valid && (u_pfb.tap != '0);
  assign zero_tap   = u_pfb.issuing && !read_valid;
  assign rerun      = restart && (u_pfb.u_history.slot_valid != '0);
  assign rerun_zero = zero_tap && (run_rises == 2'd2);
  assign wrap_read  = u_pfb.issuing && read_valid && (read_slot > base_slot);

  always_ff @(posedge clk) begin
    if (reset_n) begin
      c_history_older_read : cover (older_read);
      c_history_zero_tap : cover (zero_tap);
      c_history_rerun : cover (rerun);
      c_history_rerun_zero : cover (rerun_zero);
      c_history_wrap : cover (wrap_read);
    end
  end

  // The wrap script keeps RUN set, so it meets the wrap and not the rerun
`ifdef GDC_FORMAL_WRAP
  localparam bit         KEEP_RUN = 1'b1;
  localparam logic [4:0] REACHED  = 5'b10011;
`else
  localparam bit         KEEP_RUN = 1'b0;
  localparam logic [4:0] REACHED  = 5'b01111;
`endif

  logic [4:0] hits;
  logic [4:0] covered;

  assign hits = {wrap_read, rerun_zero, rerun, older_read, zero_tap};

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      covered <= '0;
    end else begin
      covered <= covered | hits;
    end
  end

`ifdef GDC_FORMAL_REACH
  always_ff @(posedge clk) begin
    if (reset_n) begin
      a_reach_covers : assert (((covered | hits) & REACHED) != REACHED);
    end
  end
`endif

`ifdef GDC_FORMAL_SCENARIO
  // RUN is set from the start, cleared at the first tick and set again once
  // the bank has stopped, or kept set in the wrap script. The consumer is
  // always ready and each PFB frame's samples and transform come without a
  // gap.
  logic run_script;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      run_script <= 1'b1;
    end else if (timeline.tick && (run_rises == 2'd1) && !KEEP_RUN) begin
      run_script <= 1'b0;
    end else if (u_pfb.stopped) begin
      run_script <= 1'b1;
    end
  end

  assign run              = run_script;
  assign ready_choice     = 1'b1;
  assign sample_choice    = 1'b1;
  assign transform_choice = 1'b1;
`else
  assign run              = run_free;
  assign ready_choice     = ready_free;
  assign sample_choice    = sample_free;
  assign transform_choice = transform_free;
`endif

endmodule
