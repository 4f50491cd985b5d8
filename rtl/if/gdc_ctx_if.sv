// =============================================================================
// gdc_ctx_if.sv : context load and store port
// =============================================================================

interface gdc_ctx_if (
  input logic clk
);

  import gdc_pkg::*;

  // Load of one channel, beats in index order
  logic                        load_req;
  logic [CHANNEL_W-1:0]        load_channel;
  logic                        load_valid;
  logic [CTX_BEAT_INDEX_W-1:0] load_index;
  logic [CTX_BEAT_W-1:0]       load_data;

  // Store, one beat per clock in any order
  logic                        store_valid;
  logic [CHANNEL_W-1:0]        store_channel;
  logic [CTX_BEAT_INDEX_W-1:0] store_index;
  logic [CTX_BEAT_W-1:0]       store_data;
  logic                        store_ready;

  modport client (
    output load_req,
    output load_channel,
    input  load_valid,
    input  load_index,
    input  load_data,
    output store_valid,
    output store_channel,
    output store_index,
    output store_data,
    input  store_ready
  );

  modport manager (
    input  load_req,
    input  load_channel,
    output load_valid,
    output load_index,
    output load_data,
    input  store_valid,
    input  store_channel,
    input  store_index,
    input  store_data,
    output store_ready
  );

  modport monitor (
    input clk,
    input load_req,
    input load_channel,
    input load_valid,
    input load_index,
    input load_data,
    input store_valid,
    input store_channel,
    input store_index,
    input store_data,
    input store_ready
  );

endinterface
