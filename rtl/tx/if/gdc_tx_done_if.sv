// =============================================================================
// gdc_tx_done_if.sv : channel job done, with the status to store
// =============================================================================

interface gdc_tx_done_if (
  input logic clk
);

  import gdc_pkg::CHANNEL_W;
  import gdc_tx_pkg::*;

  logic                 valid;
  logic [CHANNEL_W-1:0] channel;
  tx_status_t           status;

  modport source (
    output valid,
    output channel,
    output status
  );

  modport sink (
    input valid,
    input channel,
    input status
  );

  modport monitor (
    input clk,
    input valid,
    input channel,
    input status
  );

endinterface
