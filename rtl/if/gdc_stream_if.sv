// =============================================================================
// gdc_stream_if.sv : complex sample stream without backpressure
// =============================================================================

interface gdc_stream_if #(
  parameter int W       = 16,
  parameter int INDEX_W = 8,
  parameter int TAG_W   = 1
) (
  input logic clk
);

  logic                      valid;
  logic signed [W-1:0]       re;
  logic signed [W-1:0]       im;
  logic        [INDEX_W-1:0] index;
  logic                      first;
  logic                      last;
  logic        [TAG_W-1:0]   tag;

  modport source (
    output valid,
    output re,
    output im,
    output index,
    output first,
    output last,
    output tag
  );

  modport sink (
    input valid,
    input re,
    input im,
    input index,
    input first,
    input last,
    input tag
  );

  modport monitor (
    input clk,
    input valid,
    input re,
    input im,
    input index,
    input first,
    input last,
    input tag
  );

endinterface
