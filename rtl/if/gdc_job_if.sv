// =============================================================================
// gdc_job_if.sv : channel-job descriptor handshake
// =============================================================================

interface gdc_job_if (
  input logic clk
);

  import gdc_pkg::*;

  logic      valid;
  logic      ready;
  job_desc_t desc;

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
