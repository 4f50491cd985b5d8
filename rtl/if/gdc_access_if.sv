// =============================================================================
// gdc_access_if.sv : indirect register access into a unit
// =============================================================================

interface gdc_access_if #(
  parameter int INDEX_W = 12,
  parameter int DATA_W  = 32
) (
  input logic clk
);

  // req is held until done, and rdata and error are valid with done
  logic               req;
  logic               write;
  logic [INDEX_W-1:0] index;
  logic [DATA_W-1:0]  wdata;
  logic               done;
  logic [DATA_W-1:0]  rdata;
  logic               error;

  modport requester (
    output req,
    output write,
    output index,
    output wdata,
    input  done,
    input  rdata,
    input  error
  );

  modport completer (
    input  req,
    input  write,
    input  index,
    input  wdata,
    output done,
    output rdata,
    output error
  );

  modport monitor (
    input clk,
    input req,
    input write,
    input index,
    input wdata,
    input done,
    input rdata,
    input error
  );

endinterface
