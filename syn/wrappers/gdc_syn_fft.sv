// =============================================================================
// gdc_syn_fft.sv : flat-port synthesis wrapper for one FFT engine
// =============================================================================

module gdc_syn_fft
  import gdc_pkg::*;
#(
  parameter  int POINTS  = FFT256_POINTS,

  // Engine settings as placed in the receiver
  localparam bit FORWARD = (POINTS == FFT1024_POINTS),
  localparam bit MATCHED = (POINTS == FFT128_POINTS),
  localparam int W_IN    = FORWARD ? SUB_W : MATCHED ? WINDOW_W : FOLD_W,
  localparam int W       = FORWARD ? FFT1024_W : MATCHED ? FFT128_W : FFT256_W,
  localparam int W_OUT   = FORWARD ? SPEC_W : MATCHED ? MF_W : SUB_W,
  localparam int INDEX_W = $clog2(POINTS),
  localparam int TAG_W   = FORWARD ? $bits(fwd_tag_t) : MATCHED ? JOB_DESC_W : $bits(fold_tag_t)
) (
  input  logic               clk,
  input  logic               rst_n,

  input  logic               in_valid,
  input  logic [W_IN-1:0]    in_re,
  input  logic [W_IN-1:0]    in_im,
  input  logic [INDEX_W-1:0] in_index,
  input  logic               in_first,
  input  logic               in_last,
  input  logic [TAG_W-1:0]   in_tag,

  output logic               out_valid,
  output logic [W_OUT-1:0]   out_re,
  output logic [W_OUT-1:0]   out_im,
  output logic [INDEX_W-1:0] out_index,
  output logic               out_first,
  output logic               out_last,
  output logic [TAG_W-1:0]   out_tag
);

  localparam int          OUT_SHIFT = FORWARD ? SPEC_SHIFT : MATCHED ? MF_SHIFT : SUB_SHIFT;
  localparam logic [31:0] SHIFTS    = FORWARD ? 32'(FFT1024_SHIFTS) :
                                      MATCHED ? 32'(FFT128_SHIFTS) : 32'(FFT256_SHIFTS);

  gdc_stream_if #(.W(W_IN),  .INDEX_W(INDEX_W), .TAG_W(TAG_W)) in_link  (.clk(clk));
  gdc_stream_if #(.W(W_OUT), .INDEX_W(INDEX_W), .TAG_W(TAG_W)) out_link (.clk(clk));

  // ===========================================================================
  // Port mapping
  // ===========================================================================

  assign in_link.valid = in_valid;
  assign in_link.re    = in_re;
  assign in_link.im    = in_im;
  assign in_link.index = in_index;
  assign in_link.first = in_first;
  assign in_link.last  = in_last;
  assign in_link.tag   = in_tag;

  assign out_valid = out_link.valid;
  assign out_re    = out_link.re;
  assign out_im    = out_link.im;
  assign out_index = out_link.index;
  assign out_first = out_link.first;
  assign out_last  = out_link.last;
  assign out_tag   = out_link.tag;

  gdc_fft #(
    .POINTS        (POINTS),
    .INVERSE       (!FORWARD),
    .W_IN          (W_IN),
    .W             (W),
    .W_OUT         (W_OUT),
    .OUT_SHIFT     (OUT_SHIFT),
    .SHIFTS        (SHIFTS),
    .NATURAL_ORDER (!FORWARD),
    .TAG_W         (TAG_W)
  ) u_fft (
    .clk   (clk),
    .rst_n (rst_n),
    .in    (in_link.sink),
    .out   (out_link.source)
  );

endmodule
