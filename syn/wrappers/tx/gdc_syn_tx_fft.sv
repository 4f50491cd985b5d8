// =============================================================================
// gdc_syn_tx_fft.sv : flat-port synthesis wrapper for one transmit FFT
// =============================================================================

module gdc_syn_tx_fft
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  parameter  int POINTS  = TX_JOB_POINTS,

  // Engine settings as placed in the transmitter
  localparam bit CHANNEL = (POINTS == TX_JOB_POINTS),
  localparam int W_IN    = CHANNEL ? TX_MOD_W : TX_POOL_W,
  localparam int W       = CHANNEL ? TX_FFT128_W : TX_FFT1024_W,
  localparam int W_OUT   = CHANNEL ? TX_CHAN_BIN_W : TX_SUB_W,
  localparam int INDEX_W = $clog2(POINTS),
  localparam int TAG_W   = CHANNEL ? TX_CHAN_TAG_W : TX_BLOCK_TAG_W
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

  localparam int          OUT_SHIFT = CHANNEL ? TX_CHAN_BIN_SHIFT : TX_SUB_SHIFT;
  localparam logic [31:0] SHIFTS    = CHANNEL ? 32'(TX_FFT128_SHIFTS) : 32'(TX_FFT1024_SHIFTS);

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
    .INVERSE       (!CHANNEL),
    .W_IN          (W_IN),
    .W             (W),
    .W_OUT         (W_OUT),
    .OUT_SHIFT     (OUT_SHIFT),
    .SHIFTS        (SHIFTS),
    .NATURAL_ORDER (CHANNEL),
    .TAG_W         (TAG_W),
    .ROUND_EVEN    (TX_FFT_EVEN),
    .PIPELINE      (1'b1)
  ) u_fft (
    .clk   (clk),
    .rst_n (rst_n),
    .in    (in_link.sink),
    .out   (out_link.source)
  );

endmodule
