// =============================================================================
// gdc_subband_timer.sv : slot and frame timeline of the forward jobs
// =============================================================================

module gdc_subband_timer
  import gdc_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      run,
  // The scaled timeline counts clocks and ignores the frames
  // verilator lint_off UNUSEDSIGNAL
  input  logic                      frame_end,
  input  logic [PFB_FRAME_W-1:0]    frame_tag,
  input  logic                      frame_run_start,
  // verilator lint_on UNUSEDSIGNAL
  output logic                      start,
  output logic [SUBBAND_W-1:0]      slot,
  output logic [SUBBAND_W-1:0]      subband,
  output logic [FRAME_NUMBER_W-1:0] frame,
  output logic                      primed
);

  function automatic logic [SUBBAND_W-1:0] reverse(input logic [SUBBAND_W-1:0] value);
    for (int bit_index = 0; bit_index < SUBBAND_W; bit_index++) begin
      reverse[bit_index] = value[SUBBAND_W-1-bit_index];
    end
  endfunction

  if (!TIME_SCALED) begin : g_frames

    // =========================================================================
    // Timeline counted in PFB frames
    // =========================================================================

    localparam int SLOT_W     = $clog2(SLOT_PFB_FRAMES);
    localparam int PRIME_W    = $clog2(FIRST_PRIMED_PFB_FRAME + 1);
    localparam int FRAME_LEAD = FRAME_PFB_FRAMES - FIRST_PRIMED_PFB_FRAME % FRAME_PFB_FRAMES;

    // Frame n of PFB frame 1 is floor((1 - F0) / 512), which is -3
    localparam logic [FRAME_NUMBER_W-1:0] FIRST_FRAME_NUMBER =
      FRAME_NUMBER_W'(-((FIRST_PRIMED_PFB_FRAME + FRAME_PFB_FRAMES - 2) / FRAME_PFB_FRAMES));

    logic [PFB_FRAME_W-1:0]    position;
    logic [PRIME_W-1:0]        frames_seen;
    logic [PRIME_W-1:0]        next_seen;
    logic [FRAME_NUMBER_W-1:0] frame_number;
    logic [FRAME_NUMBER_W-1:0] next_frame_number;

    // Position in the frame of the PFB frame that begins now
    assign position  = frame_tag + PFB_FRAME_W'(FRAME_LEAD + 1);
    assign next_seen = frame_run_start ? PRIME_W'(1)
                     : (frames_seen == PRIME_W'(FIRST_PRIMED_PFB_FRAME)) ? frames_seen
                     : frames_seen + 1'b1;
    assign next_frame_number = frame_run_start ? FIRST_FRAME_NUMBER
                             : (position == '0) ? frame_number + 1'b1
                             : frame_number;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        frames_seen  <= '0;
        frame_number <= '0;
        start        <= 1'b0;
        slot         <= '0;
        subband      <= '0;
        frame        <= '0;
        primed       <= 1'b0;
      end else begin
        start <= 1'b0;
        if (frame_end) begin
          frames_seen  <= next_seen;
          frame_number <= next_frame_number;

          if (run && (SLOT_W == 0 || position[SLOT_W-1:0] == '0)) begin
            start   <= 1'b1;
            slot    <= position[PFB_FRAME_W-1 -: SUBBAND_W];
            subband <= reverse(position[PFB_FRAME_W-1 -: SUBBAND_W]);
            frame   <= next_frame_number;
            primed  <= next_seen == PRIME_W'(FIRST_PRIMED_PFB_FRAME);
          end
        end
      end
    end

  end else begin : g_clocks

    // =========================================================================
    // Scaled timeline counted in clocks, primed from the start
    // =========================================================================

    localparam int CLOCK_W = $clog2(SLOT_CLOCKS);

    logic [CLOCK_W-1:0]   clock_count;
    logic [SUBBAND_W-1:0] next_slot;

    assign next_slot = slot + 1'b1;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        clock_count <= '0;
        start       <= 1'b0;
        slot        <= '1;
        subband     <= '0;
        frame       <= '1;
        primed      <= 1'b1;
      end else begin
        start <= 1'b0;
        if (run) begin
          clock_count <= (clock_count == CLOCK_W'(SLOT_CLOCKS - 1)) ? '0 : clock_count + 1'b1;
          if (clock_count == '0) begin
            start   <= 1'b1;
            slot    <= next_slot;
            subband <= reverse(next_slot);
            if (next_slot == '0) begin
              frame <= frame + 1'b1;
            end
          end
        end
      end
    end

  end

endmodule
