// =============================================================================
// gdc_formal_fft.sv : transform stand-in with free output timing
// =============================================================================

// Takes the place of gdc_fft in a proof that reads only the transform's
// stream control. Each input transform gives one output transform of POINTS
// points in natural order, at any time after its last input point and with
// any gaps, in the order of the inputs.
module gdc_fft #(
  parameter int          POINTS        = 256,
  parameter bit          INVERSE       = 1'b1,
  parameter int          W_IN          = 20,
  parameter int          W             = 21,
  parameter int          W_OUT         = 19,
  parameter int          OUT_SHIFT     = 0,
  parameter logic [31:0] SHIFTS        = 32'h0000_00ff,
  parameter bit          NATURAL_ORDER = 1'b1,
  parameter int          TAG_W         = 1,
  parameter bit          ROUND_EVEN    = 1'b0,
  parameter bit          PIPELINE      = 1'b0
) (
  input logic          clk,
  input logic          rst_n,
  gdc_stream_if.sink   in,
  gdc_stream_if.source out
);

  localparam int LEVELS  = $clog2(POINTS);
  localparam int PENDING = 4;

  // Output pacing, driven by the harness through a hierarchical assignment.
  // An undriven variable would be tied to x by the front end and fold the
  // output to zero.
  logic go;

  logic [$clog2(PENDING + 1)-1:0] pending;
  logic                           sending;
  logic [LEVELS-1:0]              point;
  logic                           emit;
  logic                           taken;

  assign taken = in.valid && in.last;
  assign emit  = go && (sending || (pending != '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      sending <= 1'b0;
      point   <= '0;
    end else begin
      pending <= pending + ($bits(pending))'(taken)
               - ($bits(pending))'(emit && !sending);
      if (emit) begin
        sending <= (point != LEVELS'(POINTS - 1));
        point   <= point + 1'b1;
      end
    end
  end

  always_comb begin
    if (taken) begin
      assume (pending != ($bits(pending))'(PENDING));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid <= 1'b0;
    end else begin
      out.valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    out.index <= point;
    out.first <= (point == '0);
    out.last  <= (point == LEVELS'(POINTS - 1));
    out.re    <= '0;
    out.im    <= '0;
    out.tag   <= '0;
  end

endmodule
