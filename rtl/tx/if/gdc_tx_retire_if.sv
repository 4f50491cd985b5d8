// =============================================================================
// gdc_tx_retire_if.sv : end of a channel job in the modulator
// =============================================================================

interface gdc_tx_retire_if (
  input logic clk
);

  import gdc_pkg::CHANNEL_W;
  import gdc_pkg::FRAME_NUMBER_W;
  import gdc_tx_pkg::*;

  // advance counts the window blocks that no later job reads, from the
  // base on, and includes the block of an ended burst
  logic                          valid;
  logic [CHANNEL_W-1:0]          channel;
  logic [TX_QUEUE_BLOCK_W:0]     advance;
  logic                          running;
  logic [TX_COUNT_W-1:0]         underrun_count;
  logic [FRAME_NUMBER_W-1:0]     start_frame;

  modport source (
    output valid,
    output channel,
    output advance,
    output running,
    output underrun_count,
    output start_frame
  );

  modport sink (
    input valid,
    input channel,
    input advance,
    input running,
    input underrun_count,
    input start_frame
  );

  modport monitor (
    input clk,
    input valid,
    input channel,
    input advance,
    input running,
    input underrun_count,
    input start_frame
  );

endinterface
