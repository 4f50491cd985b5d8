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

  modport source (
    output valid,
    output record,
    output job_end
  );

  modport sink (
    input valid,
    input record,
    input job_end
  );

  modport monitor (
    input clk,
    input valid,
    input record,
    input job_end
  );

endinterface
