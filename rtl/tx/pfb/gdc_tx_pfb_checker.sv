// =============================================================================
// gdc_tx_pfb_checker.sv : assertions of the synthesis bank
// =============================================================================

module gdc_tx_pfb_checker
  import gdc_tx_pkg::*;
#(
  parameter  int SLOTS         = 26,
  parameter  int OUT_DEPTH     = 8,
  localparam int SLOT_W        = $clog2(SLOTS),
  localparam int TAP_W         = $clog2(TX_BANK_PRODUCTS),
  localparam int LEVEL_W       = $clog2(TX_OUT_FIFO_DEPTH + 1),
  localparam int BUF_COUNT_W   = $clog2(OUT_DEPTH + 1),
  localparam int FRAME_W       = gdc_pkg::FRAME_NUMBER_W
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      run,
  input logic                      restart,
  input logic                      stopped,

  input logic                      tick,
  input logic                      timeline_tick,
  input logic                      timeline_running,
  input logic [TX_PFB_FRAME_W-1:0] timeline_pfb_frame,
  input logic [FRAME_W-1:0]        timeline_frame,
  input logic [1:0]                open_frames,
  input logic [LEVEL_W-1:0]        level,
  input logic [LEVEL_W-1:0]        held,

  input logic                      stream_open,
  input logic                      subband_valid,
  input logic [7:0]                subband_index,
  input logic                      subband_first,
  input logic                      subband_last,

  input logic                      write_valid,
  input logic [2:0]                write_bank,
  input logic [SLOT_W-1:0]         write_slot,
  input logic [2*TX_BANK_LANES-1:0] hold_valid,
  input logic [SLOTS-1:0]          slot_valid,
  input logic                      frame_start,
  input logic                      frame_end,
  input logic                      issuing,
  input logic                      phase,
  input logic [SLOT_W-1:0]         base_slot,
  input logic [SLOT_W-1:0]         next_base_slot,
  input logic [SLOT_W-1:0]         read_slot,
  input logic [TAP_W-1:0]          tap,

  input logic                      fifo_write,
  input logic [LEVEL_W-1:0]        fifo_ram_count,
  input logic [BUF_COUNT_W-1:0]    fifo_buf_count,
  input logic                      m_axis_tvalid,
  input logic                      m_axis_tready,
  input logic [31:0]               m_axis_tdata,
  input logic [0:0]                m_axis_tuser,

  input logic                      clip_flag,
  input logic                      underflow_flag,
  input logic                      underflow_pulse,
  input logic                      event_valid,
  input logic [3:0]                event_kind,
  input logic [27:0]               event_info,

  input logic                      access_req,
  input logic                      access_done,
  input logic                      access_error,
  input logic                      coef_served
);

  localparam int COUNT_W    = TX_PFB_FRAME_W + FRAME_W;
  localparam int MAC_CLOCKS = TX_BANK_OUTPUTS * TX_BANK_PRODUCTS / TX_BANK_LANES;

  logic [COUNT_W-1:0] frame_count;
  logic [7:0]         expected_index;
  int                 issue_count;
  int                 tick_spacing;
  logic [SLOT_W-1:0]  slot_distance;
  logic [SLOT_W-1:0]  pass_count;
  logic               tap_exists;

  // ===========================================================================
  // Reset
  // ===========================================================================

  // An assertion that looks a clock back is disabled in the first clock after
  // reset, whose past still holds the state from before the reset edge. The
  // register is read through $sampled, because a four-state simulator reads a
  // disable condition after the clock's own updates.
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  // ===========================================================================
  // Timeline
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      frame_count <= '0;
    end else if (timeline_tick) begin
      frame_count <= frame_count + 1'b1;
    end
  end

  a_tick_numbers : assert property (
    @(posedge clk) disable iff (!rst_n)
    timeline_tick |-> {timeline_frame, timeline_pfb_frame} == frame_count
  );

  a_tick_running : assert property (
    @(posedge clk) disable iff (!rst_n) timeline_tick |-> timeline_running
  );

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      tick_spacing <= TX_PFB_FRAME_CLOCKS;
    end else if (timeline_tick) begin
      tick_spacing <= 1;
    end else if (tick_spacing < TX_PFB_FRAME_CLOCKS) begin
      tick_spacing <= tick_spacing + 1;
    end
  end

  a_tick_spacing : assert property (
    @(posedge clk) disable iff (!rst_n) timeline_tick |-> tick_spacing >= TX_PFB_FRAME_CLOCKS
  );

  a_tick_room : assert property (
    @(posedge clk) disable iff (!rst_n)
    tick |-> level <= LEVEL_W'(TX_OUT_FIFO_DEPTH - TX_BANK_OUTPUTS)
  );

  a_tick_one_stream : assert property (
    @(posedge clk) disable iff (!rst_n) tick |-> !stream_open
  );

  a_frames_ahead : assert property (
    @(posedge clk) disable iff (!rst_n) tick |-> open_frames <= 2'd2
  );

  a_stopped_empty : assert property (
    @(posedge clk) disable iff (!rst_n) stopped |-> open_frames == '0 && !issuing
  );

  // The last sample of a drain is written before the bank stops
  a_stopped_written : assert property (
    @(posedge clk) disable iff (!rst_n) stopped |-> !fifo_write
  );

  // ===========================================================================
  // Sub-band stream
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n || tick) begin
      expected_index <= '0;
    end else if (subband_valid && stream_open) begin
      expected_index <= expected_index + 1'b1;
    end
  end

  a_no_stray_sample : assert property (
    @(posedge clk) disable iff (!rst_n) subband_valid |-> stream_open
  );

  a_stream_order : assert property (
    @(posedge clk) disable iff (!rst_n)
    subband_valid && stream_open |-> subband_index == expected_index
                                    && subband_first == (expected_index == 8'd0)
                                    && subband_last == (expected_index == 8'd255)
  );

  // ===========================================================================
  // History
  // ===========================================================================

  assign slot_distance = (write_slot >= base_slot) ? write_slot - base_slot
                                                   : write_slot + SLOT_W'(SLOTS) - base_slot;

  // The transform written during a MAC pass lands one or two slots past the
  // newest one that the pass reads, never on a slot that it reads
  a_write_clear_of_reads : assert property (
    @(posedge clk) disable iff (!rst_n)
    write_valid && issuing |-> slot_distance == SLOT_W'(1) || slot_distance == SLOT_W'(2)
  );

  a_hold_free : assert property (
    @(posedge clk) disable iff (!rst_n)
    write_valid |-> !hold_valid[write_bank]
                    || !(issuing && (phase == write_bank[2]))
  );

  a_frame_written : assert property (
    @(posedge clk) disable iff (!rst_n) frame_start |-> slot_valid[next_base_slot]
  );

  // Passes since the rise of RUN, held at the top of the count, past the
  // oldest tap
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      pass_count <= '0;
    end else if (frame_start && (pass_count != '1)) begin
      pass_count <= pass_count + 1'b1;
    end
  end

  assign tap_exists = (pass_count > SLOT_W'(TX_BANK_HISTORY)) || (SLOT_W'(tap) < pass_count);

  // Tap t of a pass reads the slot t frames back from the pass's newest, and
  // that slot is valid exactly when its transform was made after the rise of
  // RUN
  a_read_slot : assert property (
    @(posedge clk) disable iff (!rst_n)
    issuing |-> read_slot == ((base_slot >= SLOT_W'(tap)) ? base_slot - SLOT_W'(tap)
                                                          : base_slot + SLOT_W'(SLOTS) - SLOT_W'(tap))
  );

  a_read_valid_age : assert property (
    @(posedge clk) disable iff (!rst_n) issuing |-> slot_valid[read_slot] == tap_exists
  );

  // MAC budget
  always_ff @(posedge clk) begin
    if (!rst_n || frame_start) begin
      issue_count <= 0;
    end else if (issuing) begin
      issue_count <= issue_count + 1;
    end
  end

  a_mac_budget : assert property (
    @(posedge clk) disable iff (!rst_n) frame_end |-> issue_count == MAC_CLOCKS - 1
  );

  // ===========================================================================
  // Output FIFO and stream
  // ===========================================================================

  a_valid_low_in_reset : assert property (
    @(posedge clk) !rst_n |-> !m_axis_tvalid
  );

  a_stream_stable : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata)
                                        && $stable(m_axis_tuser)
  );

  a_fifo_push : assert property (
    @(posedge clk) disable iff (!rst_n)
    fifo_write |-> fifo_ram_count < LEVEL_W'(TX_OUT_FIFO_DEPTH)
  );

  a_fifo_buffer : assert property (
    @(posedge clk) disable iff (!rst_n) fifo_buf_count <= BUF_COUNT_W'(OUT_DEPTH)
  );

  a_level : assert property (
    @(posedge clk) disable iff (!rst_n)
    held <= level && level <= LEVEL_W'(TX_OUT_FIFO_DEPTH)
  );

  // ===========================================================================
  // Errors and events
  // ===========================================================================

  a_event_kind : assert property (
    @(posedge clk) disable iff (!rst_n)
    event_valid |-> (event_kind == TX_EVENT_CLIP || event_kind == TX_EVENT_UNDERFLOW)
                    && event_info == '0
  );

  a_clip_event : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    $rose(clip_flag) |=> event_valid && event_kind == TX_EVENT_CLIP
  );

  a_underflow_event : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    $rose(underflow_flag) |=> ##[0:1] event_valid && event_kind == TX_EVENT_UNDERFLOW
  );

  a_underflow_running : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    underflow_pulse |-> $past(run)
  );

  // ===========================================================================
  // Coefficient access
  // ===========================================================================

  a_done_with_req : assert property (
    @(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    access_done |-> $past(access_req)
  );

  a_served_stopped : assert property (
    @(posedge clk) disable iff (!rst_n) coef_served |-> stopped && !run && !issuing
  );

  // ===========================================================================
  // Cover points
  // ===========================================================================

  c_back_to_back : cover property (
    @(posedge clk) disable iff (!rst_n) frame_end && frame_start
  );

  c_hold_waits : cover property (
    @(posedge clk) disable iff (!rst_n)
    write_valid && issuing && (phase == write_bank[2])
  );

  c_zero_tap : cover property (
    @(posedge clk) disable iff (!rst_n) issuing && !tap_exists
  );

  c_history_wrap : cover property (
    @(posedge clk) disable iff (!rst_n) issuing && (read_slot > base_slot) && slot_valid[read_slot]
  );

  c_three_open : cover property (
    @(posedge clk) disable iff (!rst_n) open_frames == 2'd3
  );

  c_fifo_full : cover property (
    @(posedge clk) disable iff (!rst_n) level == LEVEL_W'(TX_OUT_FIFO_DEPTH)
  );

  c_access_waits : cover property (
    @(posedge clk) disable iff (!rst_n) access_req && !run && !stopped
  );

endmodule
