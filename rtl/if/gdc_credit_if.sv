// =============================================================================
// gdc_credit_if.sv : symbol-engine slot credit return
// =============================================================================

interface gdc_credit_if (
  input logic clk
);

  import gdc_pkg::*;

  logic                 valid;
  logic [CHANNEL_W-1:0] channel;

  modport engine (
    output valid,
    output channel
  );

  modport scheduler (
    input valid,
    input channel
  );

  modport monitor (
    input clk,
    input valid,
    input channel
  );

endinterface
