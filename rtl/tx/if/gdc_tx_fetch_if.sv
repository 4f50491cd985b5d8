// =============================================================================
// gdc_tx_fetch_if.sv : channel job with its fetched symbol blocks
// =============================================================================

interface gdc_tx_fetch_if (
  input logic clk
);

  import gdc_tx_pkg::*;

  // Blocks base to base + 3 of the channel's window, block i in entry i.
  // present[i] is clear for a block that has not arrived.
  logic                         valid;
  logic                         ready;
  tx_job_desc_t                 desc;
  logic [TX_SEQUENCE_W-1:0]     base_sequence;
  tx_block_t                    blocks  [TX_FETCH_BLOCKS];
  logic [TX_FETCH_BLOCKS-1:0]   present;

  modport source (
    output valid,
    input  ready,
    output desc,
    output base_sequence,
    output blocks,
    output present
  );

  modport sink (
    input  valid,
    output ready,
    input  desc,
    input  base_sequence,
    input  blocks,
    input  present
  );

  modport monitor (
    input clk,
    input valid,
    input ready,
    input desc,
    input base_sequence,
    input blocks,
    input present
  );

endinterface
