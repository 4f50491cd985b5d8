// =============================================================================
// gdc_pfb_overload.sv : input overload detector
// =============================================================================

module gdc_pfb_overload
  import gdc_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        restart,
  input  overload_cfg_t               cfg,
  input  logic                        clear,
  input  logic                        sample_valid,
  input  logic signed [IN_W-1:0]      sample_re,
  input  logic signed [IN_W-1:0]      sample_im,
  input  logic                        sample_user,
  input  logic [OVERLOAD_SLOT_W-1:0]  frame_slot,
  input  logic                        frame_first,
  input  logic [OVERLOAD_SLOT_W-1:0]  query_slot,
  output logic                        query_overload,
  output logic                        flag,
  output logic                        event_valid,
  output logic [OVERLOAD_COUNT_W-1:0] windows
);

  localparam int COUNT_W = $bits(cfg.window) + 1;

  logic signed [IN_W:0]       upper;
  logic signed [IN_W:0]       re_wide;
  logic signed [IN_W:0]       im_wide;
  logic signed [IN_W:0]       lower;
  logic                       hit_valid;
  logic                       hit;
  logic [OVERLOAD_SLOT_W-1:0] hit_slot;
  logic                       hit_first;
  logic [COUNT_W-1:0]         hits;
  logic [COUNT_W-1:0]         hits_next;
  logic [COUNT_W-2:0]         position;
  logic                       window_end;
  logic                       over;
  logic                       window_flagged;
  logic [OVERLOAD_SLOTS-1:0]  frame_overload;

  // Threshold bounds
  always_ff @(posedge clk) begin
    upper <= $signed({1'b0, cfg.threshold});
    lower <= -$signed({1'b0, cfg.threshold});
  end

  // Sample compare
  assign re_wide = (IN_W + 1)'(sample_re);
  assign im_wide = (IN_W + 1)'(sample_im);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_valid <= 1'b0;
    end else begin
      hit_valid <= sample_valid;
    end
  end

  always_ff @(posedge clk) begin
    hit       <= sample_user
                 || (re_wide >= upper) || (re_wide <= lower)
                 || (im_wide >= upper) || (im_wide <= lower);
    hit_slot  <= frame_slot;
    hit_first <= frame_first;
  end

  // Window count
  assign hits_next = hits + COUNT_W'(hit);
  assign over      = hits_next >= COUNT_W'(cfg.limit);

  assign window_end = position == cfg.window - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      hits           <= '0;
      position       <= '0;
      frame_overload <= '0;
    end else if (hit_valid) begin
      if (window_end) begin
        hits     <= '0;
        position <= '0;
      end else begin
        hits     <= hits_next;
        position <= position + 1'b1;
      end
      frame_overload[hit_slot] <= over || (frame_overload[hit_slot] && !hit_first);
    end
  end

  assign query_overload = frame_overload[query_slot];

  // Overloaded windows, sticky flag and event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_flagged <= 1'b0;
      windows        <= '0;
      flag           <= 1'b0;
      event_valid    <= 1'b0;
    end else begin
      event_valid <= 1'b0;
      if (restart) begin
        window_flagged <= 1'b0;
      end else if (hit_valid) begin
        window_flagged <= over && !window_end;
        if (over && !window_flagged && windows != '1) begin
          windows <= windows + 1'b1;
        end
      end

      // An overloaded sample wins over a clear in the same clock
      if (hit_valid && over) begin
        flag        <= 1'b1;
        event_valid <= !flag;
      end else if (clear) begin
        flag <= 1'b0;
      end
    end
  end

endmodule
