// =============================================================================
// gdc_eqy_tx_mod_shaper.sv : flat-port shell of the pulse shaper for eqy
// =============================================================================

module gdc_eqy_tx_mod_shaper
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  parameter int SYMBOL_SLOTS = 64,
  parameter int SLOT_BIAS    = 7,
  parameter int CODE_W       = 4
) (
  input  logic                                     clk,
  input  logic                                     rst_n,

  input  logic                                     start,
  output logic                                     start_ready,
  input  logic [TX_TIMING_W-1:0]                   start_timing,
  input  logic [RATE_STEP_W-1:0]                   rate_step,
  input  logic [NCO_PHASE_W-1:0]                   theta,
  input  logic [NCO_PHASE_W-1:0]                   increment,
  input  logic [TX_GAIN_W-1:0]                     gain,
  input  logic [2:0]                               octant_offset,
  input  logic [SYMBOL_SLOTS-1:0][CODE_W-1:0]      codes,
  input  logic [TX_CHAN_TAG_W-1:0]                 tag,

  output logic                                     pulse_read,
  output logic [$clog2(TX_PULSE_PHASES)-1:0]       pulse_phase,
  input  logic [TX_PULSE_SPAN-1:0][TX_PULSE_W-1:0] pulse_low,
  input  logic [TX_PULSE_SPAN-1:0][TX_PULSE_W-1:0] pulse_high,

  output logic                                     out_valid,
  output logic signed [TX_MOD_W-1:0]               out_re,
  output logic signed [TX_MOD_W-1:0]               out_im,
  output logic [6:0]                               out_index,
  output logic                                     out_first,
  output logic                                     out_last,
  output logic [TX_CHAN_TAG_W-1:0]                 out_tag
);

  gdc_stream_if #(.W(TX_MOD_W), .INDEX_W(7), .TAG_W(TX_CHAN_TAG_W)) out (.clk(clk));

  logic [CODE_W-1:0]             code_array [SYMBOL_SLOTS];
  logic signed [TX_PULSE_W-1:0]  low_array  [TX_PULSE_SPAN];
  logic signed [TX_PULSE_W-1:0]  high_array [TX_PULSE_SPAN];

  for (genvar slot = 0; slot < SYMBOL_SLOTS; slot++) begin : g_code
    assign code_array[slot] = codes[slot];
  end

  for (genvar tap = 0; tap < TX_PULSE_SPAN; tap++) begin : g_pulse
    assign low_array[tap]  = pulse_low[tap];
    assign high_array[tap] = pulse_high[tap];
  end

  gdc_tx_mod_shaper #(
    .SYMBOL_SLOTS (SYMBOL_SLOTS),
    .SLOT_BIAS    (SLOT_BIAS),
    .CODE_W       (CODE_W)
  ) u_shaper (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start),
    .start_ready   (start_ready),
    .start_timing  (start_timing),
    .rate_step     (rate_step),
    .theta         (theta),
    .increment     (increment),
    .gain          (gain),
    .octant_offset (octant_offset),
    .codes         (code_array),
    .tag           (tag),
    .pulse_read    (pulse_read),
    .pulse_phase   (pulse_phase),
    .pulse_low     (low_array),
    .pulse_high    (high_array),
    .out           (out)
  );

  assign out_valid = out.valid;
  assign out_re    = out.re;
  assign out_im    = out.im;
  assign out_index = out.index;
  assign out_first = out.first;
  assign out_last  = out.last;
  assign out_tag   = out.tag;

endmodule
