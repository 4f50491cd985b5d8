// =============================================================================
// gdc_halfband_pkg.sv : half-band decimator coefficients
// =============================================================================

package gdc_halfband_pkg;

  import gdc_pkg::*;

  // Distinct outer taps h[0], h[2] .. h[10] in Q17, mirrored about h[11]
  localparam int HALFBAND_PAIRS = 6;

  localparam logic signed [HALFBAND_COEF_W-1:0] HALFBAND_COEF [HALFBAND_PAIRS] = '{
    -18'sd101,
     18'sd539,
    -18'sd1763,
     18'sd4600,
    -18'sd11282,
     18'sd40775
  };

  // Centre tap h[11] is exactly one half, applied as a shift
  localparam int HALFBAND_CENTRE_SHIFT = 16;

  // History slots held in the context, and the delay line behind them
  localparam int HISTORY_SLOTS = 16;
  localparam int LINE_DEPTH    = HALFBAND_TAPS - 1;
  localparam int SAMPLE_W      = 2 * COND_W;
  localparam int HISTORY_W     = HISTORY_SLOTS * SAMPLE_W;
  localparam int HISTORY_BEATS = HISTORY_W / CTX_BEAT_W;

  // Line position of each history slot
  function automatic int slot_position(int slot);
    return (slot < 11) ? 2 * slot : 2 * (slot - 11) + 1;
  endfunction

endpackage
