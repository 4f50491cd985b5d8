// =============================================================================
// gdc_record_if.sv : symbol records into the output formatter
// =============================================================================

interface gdc_record_if (
  input logic clk
);

  import gdc_pkg::*;

  logic    valid;
  record_t record;

  // Last record of a job, for the per-job drop event
  logic    job_end;

  // Record dropped at a full FIFO, in the same clock as valid
  logic    dropped;

  modport source (
    output valid,
    output record,
    output job_end,
    input  dropped
  );

  modport sink (
    input  valid,
    input  record,
    input  job_end,
    output dropped
  );

  modport monitor (
    input clk,
    input valid,
    input record,
    input job_end,
    input dropped
  );

endinterface
