// =============================================================================
// gdc_pfb.sv : polyphase front end
// =============================================================================

module gdc_pfb
  import gdc_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        run,
  input  overload_cfg_t               overload_cfg,
  input  logic                        overflow_clear,
  input  logic                        overload_clear,
  output logic                        stopped,
  output logic                        overflow_flag,
  output logic [OVERFLOW_COUNT_W-1:0] overflow_count,
  output logic                        overload_flag,
  input  logic                        s_axis_tvalid,
  output logic                        s_axis_tready,
  input  logic [2*IN_W-1:0]           s_axis_tdata,
  input  logic                        s_axis_tuser,
  gdc_access_if.completer             coef_access,
  gdc_event_if.source                 event_out,
  gdc_stream_if.source                fold_out
);

  // ===========================================================================
  // Structure
  // ===========================================================================

  localparam int SAMPLE_W      = 2 * IN_W;
  localparam int BANK_DEPTH    = PFB_LINE_DEPTH / PFB_LINE_BANKS;
  localparam int ROW_W         = $clog2(BANK_DEPTH);
  localparam int BANK_W        = $clog2(PFB_LINE_BANKS);
  localparam int POSITION_W    = $clog2(PFB_DECIMATION);
  localparam int FRAME_COUNT_W = PFB_FRAME_W;
  localparam int PAIR_BRANCHES = 2 * PFB_LANES;
  localparam int GROUPS        = PFB_BRANCHES / PAIR_BRANCHES;
  localparam int GROUP_W       = $clog2(GROUPS);
  localparam int PAIR_W        = $clog2(PAIR_BRANCHES);
  localparam int BRANCH_W      = $clog2(PFB_BRANCHES);
  localparam int TAP_W         = $clog2(PFB_TAPS_PER_BRANCH);
  localparam int FIFO_PTR_W    = $clog2(PFB_FIFO_DEPTH);
  localparam int MAC_DELAY     = RAM_READ_LATENCY + 3;
  localparam int SHIFTED_W     = PFB_ACC_W + 1 - FOLD_SHIFT;

  // Rows between taps of one branch, and rows per PFB frame
  localparam int TAP_ROWS   = PFB_BRANCHES / PFB_LINE_BANKS;
  localparam int FRAME_ROWS = PFB_DECIMATION / PFB_LINE_BANKS;

  localparam logic signed [FOLD_W-1:0] FOLD_MAX = {1'b0, {(FOLD_W - 1) {1'b1}}};
  localparam logic signed [FOLD_W-1:0] FOLD_MIN = {1'b1, {(FOLD_W - 1) {1'b0}}};
  localparam logic signed [PFB_ACC_W:0] ROUND_HALF = 1 << (FOLD_SHIFT - 1);

  typedef struct packed {
    logic valid;
    logic phase;
    logic first;
  } lane_ctrl_t;

  typedef struct packed {
    logic                   valid;
    logic                   capture;
    logic [GROUP_W-1:0]     group;
    logic [PFB_FRAME_W-1:0] frame;
    logic                   run_start;
  } capture_ctrl_t;

  // ===========================================================================
  // Input and run control
  // ===========================================================================

  logic                         in_valid;
  logic [SAMPLE_W-1:0]          in_data;
  logic                         in_user;
  logic                         accepting;
  logic                         take;
  logic                         drop;
  logic                         restart;
  logic                         drained;
  logic [POSITION_W-1:0]        accept_position;
  logic [FRAME_COUNT_W-1:0]     accept_frame;
  logic [SAMPLE_W-1:0]          fifo_data [PFB_FIFO_DEPTH];
  logic [FIFO_PTR_W-1:0]        fifo_head;
  logic [FIFO_PTR_W-1:0]        fifo_tail;
  logic [FIFO_PTR_W:0]          fifo_count;
  logic                         fifo_full;
  logic                         fifo_empty;
  logic                         line_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= s_axis_tvalid;
    end
  end

  always_ff @(posedge clk) begin
    in_data <= s_axis_tdata;
    in_user <= s_axis_tuser;
  end

  // Ready follows the reset input itself, so it is low exactly in the reset
  // clocks and a sample is taken in the first clock after reset
  assign s_axis_tready = rst_n;

  gdc_run_control u_run (
    .clk     (clk),
    .rst_n   (rst_n),
    .run     (run),
    .drained (drained),
    .restart (restart),
    .active  (accepting),
    .stopped (stopped)
  );

  assign take = in_valid && accepting && !fifo_full;
  assign drop = in_valid && accepting && fifo_full;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      accept_position <= '0;
      accept_frame    <= '0;
    end else if (take) begin
      accept_position <= accept_position + 1'b1;
      if (accept_position == '1) begin
        accept_frame <= accept_frame + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Input FIFO
  // ===========================================================================

  assign fifo_full  = fifo_count == (FIFO_PTR_W + 1)'(PFB_FIFO_DEPTH);
  assign fifo_empty = fifo_count == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_head  <= '0;
      fifo_tail  <= '0;
      fifo_count <= '0;
    end else begin
      if (take) begin
        fifo_tail <= fifo_tail + 1'b1;
      end
      if (line_write) begin
        fifo_head <= fifo_head + 1'b1;
      end
      fifo_count <= fifo_count + (FIFO_PTR_W + 1)'(take) - (FIFO_PTR_W + 1)'(line_write);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      fifo_data[fifo_tail] <= in_data;
    end
  end

  // ===========================================================================
  // Overflow and overload
  // ===========================================================================

  logic                        overflow_rise;
  logic                        overflow_event;
  logic [OVERFLOW_COUNT_W-1:0] overflow_info;
  logic                        overload_event;
  logic [OVERLOAD_COUNT_W-1:0] overload_windows;
  logic [OVERLOAD_SLOT_W-1:0]  query_slot;
  logic                        query_overload;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_flag  <= 1'b0;
      overflow_count <= '0;
      overflow_rise  <= 1'b0;
      overflow_event <= 1'b0;
      overflow_info  <= '0;
    end else begin
      overflow_rise  <= drop && !overflow_flag;
      overflow_event <= overflow_rise;
      if (overflow_rise) begin
        overflow_info <= overflow_count;
      end
      if (drop) begin
        overflow_flag <= 1'b1;
        if (overflow_count != '1) begin
          overflow_count <= overflow_count + 1'b1;
        end
      end else if (overflow_clear) begin
        overflow_flag  <= 1'b0;
        overflow_count <= '0;
      end
    end
  end

  gdc_pfb_overload u_overload (
    .clk            (clk),
    .rst_n          (rst_n),
    .restart        (restart),
    .cfg            (overload_cfg),
    .clear          (overload_clear),
    .sample_valid   (take),
    .sample_re      (in_data[IN_W-1:0]),
    .sample_im      (in_data[SAMPLE_W-1:IN_W]),
    .sample_user    (in_user),
    .frame_slot     (accept_frame[OVERLOAD_SLOT_W-1:0]),
    .frame_first    (accept_position == '0),
    .query_slot     (query_slot),
    .query_overload (query_overload),
    .flag           (overload_flag),
    .event_valid    (overload_event),
    .windows        (overload_windows)
  );

  // A drop and an overload hit come from different input cycles, and both
  // paths are two clocks deep, so the two events never meet.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_out.valid <= 1'b0;
      event_out.entry <= '0;
    end else begin
      event_out.valid <= overflow_event || overload_event;
      if (overflow_event) begin
        event_out.entry.kind <= EVENT_INPUT_OVERFLOW;
        event_out.entry.info <= 28'(overflow_info);
      end else begin
        event_out.entry.kind <= EVENT_ADC_OVERLOAD;
        event_out.entry.info <= 28'(overload_windows);
      end
    end
  end

  // ===========================================================================
  // Delay line writes
  // ===========================================================================

  logic [POSITION_W-1:0]    write_position;
  logic [ROW_W-1:0]         write_row;
  logic [FRAME_COUNT_W-1:0] write_frame;
  logic [FRAME_COUNT_W-1:0] fold_frame;
  logic                     first_fold;
  logic [FRAME_COUNT_W-1:0] frames_ahead;
  logic [BANK_W-1:0]        write_bank;
  logic                     issuing;
  logic                     phase;
  logic                     bank_busy;
  logic                     line_guard;

  // Each lane reads the upper four banks in phase 0 and the lower four in
  // phase 1, so every bank has a free cycle in two.
  assign write_bank   = write_position[BANK_W-1:0];
  assign bank_busy    = issuing && (write_bank[BANK_W-1] != phase);
  assign frames_ahead = write_frame - fold_frame;

  // Frame f+2 lands on the oldest samples of fold f, so its writes wait until
  // fold f has issued. Only a source faster than nominal gets this far.
  assign line_guard   = frames_ahead > FRAME_COUNT_W'(1);
  assign line_write   = !fifo_empty && !bank_busy && !line_guard;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      write_position <= '0;
      write_row      <= '0;
      write_frame    <= '0;
    end else if (line_write) begin
      write_position <= write_position + 1'b1;
      if (write_bank == '1) begin
        write_row <= (write_row == ROW_W'(BANK_DEPTH - 1)) ? '0 : write_row + 1'b1;
      end
      if (write_position == '1) begin
        write_frame <= write_frame + 1'b1;
      end
    end
  end

  // ===========================================================================
  // MAC sequencer
  // ===========================================================================

  logic [TAP_W-1:0]   tap;
  logic [GROUP_W-1:0] group;
  logic [ROW_W-1:0]   base_row;
  logic [ROW_W-1:0]   group_row;
  logic [ROW_W-1:0]   tap_row;
  logic [ROW_W-1:0]   next_group_row;
  logic [ROW_W-1:0]   next_tap_row;
  logic [ROW_W-1:0]   next_base_row;
  logic               fold_start;
  logic               group_end;
  logic               fold_end;
  lane_ctrl_t         issue_lane;
  capture_ctrl_t      issue_capture;

  assign fold_start = !issuing && (frames_ahead != '0) && !stopped;
  assign group_end  = issuing && phase && (tap == TAP_W'(PFB_TAPS_PER_BRANCH - 1));
  assign fold_end   = group_end && (group == '1);

  // Row arithmetic modulo the bank depth
  assign next_group_row = (group_row == '0) ? ROW_W'(BANK_DEPTH - 1) : group_row - 1'b1;
  assign next_tap_row   = (tap_row < ROW_W'(TAP_ROWS)) ? tap_row + ROW_W'(BANK_DEPTH - TAP_ROWS)
                                                       : tap_row - ROW_W'(TAP_ROWS);
  assign next_base_row  = (base_row >= ROW_W'(BANK_DEPTH - FRAME_ROWS))
                          ? base_row - ROW_W'(BANK_DEPTH - FRAME_ROWS)
                          : base_row + ROW_W'(FRAME_ROWS);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      issuing    <= 1'b0;
      phase      <= 1'b0;
      tap        <= '0;
      group      <= '0;
      fold_frame <= '0;
      first_fold <= 1'b1;
      base_row   <= ROW_W'(FRAME_ROWS - 1);
      group_row  <= '0;
      tap_row    <= '0;
    end else if (fold_start) begin
      issuing   <= 1'b1;
      phase     <= 1'b0;
      tap       <= '0;
      group     <= '0;
      group_row <= base_row;
      tap_row   <= base_row;
    end else if (issuing) begin
      phase <= !phase;
      if (group_end) begin
        tap       <= '0;
        group     <= group + 1'b1;
        group_row <= next_group_row;
        tap_row   <= next_group_row;
        if (fold_end) begin
          issuing    <= 1'b0;
          fold_frame <= fold_frame + 1'b1;
          first_fold <= 1'b0;
          base_row   <= next_base_row;
        end
      end else if (phase) begin
        tap     <= tap + 1'b1;
        tap_row <= next_tap_row;
      end
    end
  end

  always_comb begin
    issue_lane.valid        = issuing;
    issue_lane.phase        = phase;
    issue_lane.first        = (tap == '0);
    issue_capture.valid     = issuing;
    issue_capture.capture   = group_end;
    issue_capture.group     = group;
    issue_capture.frame     = fold_frame[PFB_FRAME_W-1:0];
    issue_capture.run_start = first_fold;
  end

  // ===========================================================================
  // Delay line and coefficient banks
  // ===========================================================================

  logic [SAMPLE_W-1:0]          line_data [PFB_LINE_BANKS];
  logic signed [PFB_COEF_W-1:0] coef [PFB_LANES];
  lane_ctrl_t                   lane_pipe [RAM_READ_LATENCY];
  capture_ctrl_t                capture_pipe [MAC_DELAY];
  lane_ctrl_t                   data_ctrl;
  capture_ctrl_t                capture_ctrl;

  for (genvar bank = 0; bank < PFB_LINE_BANKS; bank++) begin : g_line
    logic read_bank;
    logic write_this;

    assign read_bank  = issuing && ((bank >= PFB_LINE_BANKS / 2) != phase);
    assign write_this = line_write && (write_bank == BANK_W'(bank));

    gdc_ram_sp #(
      .DEPTH (BANK_DEPTH),
      .WIDTH (SAMPLE_W),
      .MACRO ("256x32")
    ) u_ram (
      .clk        (clk),
      .enable     (read_bank || write_this),
      .write      (write_this),
      .address    (write_this ? write_row : tap_row),
      .write_data (fifo_data[fifo_head]),
      .read_data  (line_data[bank])
    );
  end

  gdc_pfb_coef u_coef (
    .clk         (clk),
    .rst_n       (rst_n),
    .run         (run),
    .stopped     (stopped),
    .read_enable (issuing),
    .read_row    ({tap, group, phase}),
    .coef        (coef),
    .access      (coef_access)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_pipe    <= '{default: '0};
      capture_pipe <= '{default: '0};
    end else begin
      lane_pipe[0]    <= issue_lane;
      capture_pipe[0] <= issue_capture;
      for (int stage = 1; stage < RAM_READ_LATENCY; stage++) begin
        lane_pipe[stage] <= lane_pipe[stage-1];
      end
      for (int stage = 1; stage < MAC_DELAY; stage++) begin
        capture_pipe[stage] <= capture_pipe[stage-1];
      end
    end
  end

  assign data_ctrl    = lane_pipe[RAM_READ_LATENCY-1];
  assign capture_ctrl = capture_pipe[MAC_DELAY-1];

  // ===========================================================================
  // MAC lanes
  // ===========================================================================

  logic signed [PFB_ACC_W-1:0] hold_re [PAIR_BRANCHES];
  logic signed [PFB_ACC_W-1:0] hold_im [PAIR_BRANCHES];
  logic signed [PFB_ACC_W-1:0] recent_re [PFB_LANES];
  logic signed [PFB_ACC_W-1:0] recent_im [PFB_LANES];
  logic signed [PFB_ACC_W-1:0] previous_re [PFB_LANES];
  logic signed [PFB_ACC_W-1:0] previous_im [PFB_LANES];

  for (genvar lane = 0; lane < PFB_LANES; lane++) begin : g_lane
    logic [SAMPLE_W-1:0] sample;

    // Lane l reads bank 7-l in phase 0 and bank 3-l in phase 1
    assign sample = data_ctrl.phase ? line_data[PFB_LINE_BANKS / 2 - 1 - lane]
                                    : line_data[PFB_LINE_BANKS - 1 - lane];

    gdc_pfb_lane u_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid       (data_ctrl.valid),
      .first       (data_ctrl.first),
      .sample_re   (sample[IN_W-1:0]),
      .sample_im   (sample[SAMPLE_W-1:IN_W]),
      .coef        (coef[lane]),
      .recent_re   (recent_re[lane]),
      .recent_im   (recent_im[lane]),
      .previous_re (previous_re[lane]),
      .previous_im (previous_im[lane])
    );
  end

  // Phase 0 branches sit in previous, phase 1 branches in recent
  always_ff @(posedge clk) begin
    if (capture_ctrl.capture) begin
      for (int lane = 0; lane < PFB_LANES; lane++) begin
        hold_re[lane]             <= previous_re[lane];
        hold_im[lane]             <= previous_im[lane];
        hold_re[PFB_LANES + lane] <= recent_re[lane];
        hold_im[PFB_LANES + lane] <= recent_im[lane];
      end
    end
  end

  // ===========================================================================
  // Output rounding
  // ===========================================================================

  logic                        serial_active;
  logic [PAIR_W-1:0]           serial_count;
  logic [GROUP_W-1:0]          serial_group;
  logic [PFB_FRAME_W-1:0]      serial_frame;
  logic                        serial_run_start;
  logic                        round_valid;
  logic signed [PFB_ACC_W:0]   round_re;
  logic signed [PFB_ACC_W:0]   round_im;
  logic [BRANCH_W-1:0]   round_index;
  fold_tag_t                   round_tag;
  logic signed [SHIFTED_W-1:0] shifted_re;
  logic signed [SHIFTED_W-1:0] shifted_im;

  assign query_slot = serial_frame[OVERLOAD_SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      serial_active <= 1'b0;
      serial_count  <= '0;
      round_valid   <= 1'b0;
    end else begin
      round_valid <= serial_active;
      if (capture_ctrl.capture) begin
        serial_active <= 1'b1;
        serial_count  <= '0;
      end else if (serial_active) begin
        serial_count <= serial_count + 1'b1;
        if (serial_count == '1) begin
          serial_active <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_ctrl.capture) begin
      serial_group     <= capture_ctrl.group;
      serial_frame     <= capture_ctrl.frame;
      serial_run_start <= capture_ctrl.run_start;
    end
  end

  always_ff @(posedge clk) begin
    round_re            <= (PFB_ACC_W + 1)'(hold_re[serial_count]) + ROUND_HALF;
    round_im            <= (PFB_ACC_W + 1)'(hold_im[serial_count]) + ROUND_HALF;
    round_index         <= {serial_group, serial_count};
    round_tag.pfb_frame <= serial_frame;
    round_tag.overload  <= query_overload;
    round_tag.run_start <= serial_run_start;
  end

  assign shifted_re = SHIFTED_W'(round_re >>> FOLD_SHIFT);
  assign shifted_im = SHIFTED_W'(round_im >>> FOLD_SHIFT);

  function automatic logic signed [FOLD_W-1:0] saturate(input logic signed [SHIFTED_W-1:0] value);
    if (value > SHIFTED_W'(FOLD_MAX)) begin
      return FOLD_MAX;
    end else if (value < SHIFTED_W'(FOLD_MIN)) begin
      return FOLD_MIN;
    end
    return FOLD_W'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fold_out.valid <= 1'b0;
    end else begin
      fold_out.valid <= round_valid;
    end
  end

  always_ff @(posedge clk) begin
    fold_out.re    <= saturate(shifted_re);
    fold_out.im    <= saturate(shifted_im);
    fold_out.index <= round_index;
    fold_out.first <= (round_index == '0);
    fold_out.last  <= (round_index == '1);
    fold_out.tag   <= round_tag;
  end

  // ===========================================================================
  // Drain
  // ===========================================================================

  logic mac_busy;

  always_comb begin
    mac_busy = issuing || capture_ctrl.valid || serial_active || round_valid;
    for (int stage = 0; stage < MAC_DELAY - 1; stage++) begin
      mac_busy = mac_busy || capture_pipe[stage].valid;
    end
  end

  assign drained = fifo_empty && (frames_ahead == '0) && !mac_busy;

endmodule
