// =============================================================================
// gdc_event_if.sv : event into the event queue
// =============================================================================

interface gdc_event_if (
  input logic clk
);

  import gdc_pkg::*;

  logic   valid;
  event_t entry;

  modport source (
    output valid,
    output entry
  );

  modport sink (
    input valid,
    input entry
  );

  modport monitor (
    input clk,
    input valid,
    input entry
  );

endinterface
