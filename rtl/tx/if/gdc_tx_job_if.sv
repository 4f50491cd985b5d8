// =============================================================================
// gdc_tx_job_if.sv : transmit channel-job descriptor handshake
// =============================================================================

interface gdc_tx_job_if (
  input logic clk
);

  import gdc_tx_pkg::*;

  logic         valid;
  logic         ready;
  tx_job_desc_t desc;

  modport source (
    output valid,
    input  ready,
    output desc
  );

  modport sink (
    input  valid,
    output ready,
    input  desc
  );

  modport monitor (
    input clk,
    input valid,
    input ready,
    input desc
  );

endinterface
