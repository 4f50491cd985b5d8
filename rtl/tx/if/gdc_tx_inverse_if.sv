// =============================================================================
// gdc_tx_inverse_if.sv : inverse-job issue and spectrum release
// =============================================================================

interface gdc_tx_inverse_if (
  input logic clk
);

  import gdc_pkg::JOB_LIST_W;
  import gdc_tx_pkg::*;

  // jobs is the number of channel jobs issued into the spectrum before this
  // inverse job, which runs once all of them are accumulated
  logic                     valid;
  logic                     ready;
  tx_inverse_desc_t         desc;
  logic [JOB_LIST_W-1:0]    jobs;

  // The spectrum has been read by its inverse job and is free again
  logic                     release_valid;
  logic [TX_POOL_BUF_W-1:0] release_spectrum;

  modport scheduler (
    output valid,
    input  ready,
    output desc,
    output jobs,
    input  release_valid,
    input  release_spectrum
  );

  modport place (
    input  valid,
    output ready,
    input  desc,
    input  jobs,
    output release_valid,
    output release_spectrum
  );

  modport monitor (
    input clk,
    input valid,
    input ready,
    input desc,
    input jobs,
    input release_valid,
    input release_spectrum
  );

endinterface
