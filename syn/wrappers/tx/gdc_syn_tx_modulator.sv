// =============================================================================
// gdc_syn_tx_modulator.sv : flat-port synthesis wrapper for the modulator
// =============================================================================

module gdc_syn_tx_modulator
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  localparam int POINT_W    = $clog2(TX_JOB_POINTS),
  localparam int UNDERRUN_W = $clog2(TX_JOB_SAMPLES + 1)
) (
  input  logic                                  clk,
  input  logic                                  rst_n,

  input  logic                                  fetch_valid,
  output logic                                  fetch_ready,
  input  logic [TX_JOB_DESC_W-1:0]              fetch_desc,
  input  logic [TX_SEQUENCE_W-1:0]              fetch_base_sequence,
  input  logic [TX_FETCH_BLOCKS*TX_BLOCK_W-1:0] fetch_blocks,
  input  logic [TX_FETCH_BLOCKS-1:0]            fetch_present,

  output logic                                  out_valid,
  output logic [TX_MOD_W-1:0]                   out_re,
  output logic [TX_MOD_W-1:0]                   out_im,
  output logic [POINT_W-1:0]                    out_index,
  output logic                                  out_first,
  output logic                                  out_last,
  output logic [TX_CHAN_TAG_W-1:0]              out_tag,

  output logic                                  retire_valid,
  output logic [CHANNEL_W-1:0]                  retire_channel,
  output logic [TX_QUEUE_BLOCK_W:0]             retire_advance,
  output logic                                  retire_running,
  output logic [TX_COUNT_W-1:0]                 retire_underrun_count,
  output logic [FRAME_NUMBER_W-1:0]             retire_start_frame,

  input  logic                                  pulse_req,
  input  logic                                  pulse_write,
  input  logic [TX_PULSE_INDEX_W-1:0]           pulse_index,
  input  logic [REG_W-1:0]                      pulse_wdata,
  output logic                                  pulse_done,
  output logic [REG_W-1:0]                      pulse_rdata,
  output logic                                  pulse_error,

  output logic                                  event_valid,
  output logic [$bits(event_t)-1:0]             event_entry,
  output logic                                  underrun_valid,
  output logic [UNDERRUN_W-1:0]                 underrun_symbols
);

  gdc_tx_fetch_if                                                         fetch_link  (.clk(clk));
  gdc_stream_if #(.W(TX_MOD_W), .INDEX_W(POINT_W), .TAG_W(TX_CHAN_TAG_W)) out_link    (.clk(clk));
  gdc_tx_retire_if                                                        retire_link (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PULSE_INDEX_W), .DATA_W(REG_W))             pulse_link  (.clk(clk));
  gdc_event_if                                                            event_link  (.clk(clk));

  // ===========================================================================
  // Port mapping
  // ===========================================================================

  assign fetch_link.valid         = fetch_valid;
  assign fetch_ready              = fetch_link.ready;
  assign fetch_link.desc          = fetch_desc;
  assign fetch_link.base_sequence = fetch_base_sequence;
  assign fetch_link.present       = fetch_present;

  for (genvar block = 0; block < TX_FETCH_BLOCKS; block++) begin : g_block
    assign fetch_link.blocks[block] = fetch_blocks[block*TX_BLOCK_W +: TX_BLOCK_W];
  end

  assign out_valid = out_link.valid;
  assign out_re    = out_link.re;
  assign out_im    = out_link.im;
  assign out_index = out_link.index;
  assign out_first = out_link.first;
  assign out_last  = out_link.last;
  assign out_tag   = out_link.tag;

  assign retire_valid          = retire_link.valid;
  assign retire_channel        = retire_link.channel;
  assign retire_advance        = retire_link.advance;
  assign retire_running        = retire_link.running;
  assign retire_underrun_count = retire_link.underrun_count;
  assign retire_start_frame    = retire_link.start_frame;

  assign pulse_link.req   = pulse_req;
  assign pulse_link.write = pulse_write;
  assign pulse_link.index = pulse_index;
  assign pulse_link.wdata = pulse_wdata;
  assign pulse_done       = pulse_link.done;
  assign pulse_rdata      = pulse_link.rdata;
  assign pulse_error      = pulse_link.error;

  assign event_valid = event_link.valid;
  assign event_entry = event_link.entry;

  gdc_tx_modulator u_modulator (
    .clk              (clk),
    .rst_n            (rst_n),
    .fetch            (fetch_link.sink),
    .out              (out_link.source),
    .retire           (retire_link.source),
    .pulse            (pulse_link.completer),
    .event_out        (event_link.source),
    .underrun_valid   (underrun_valid),
    .underrun_symbols (underrun_symbols)
  );

endmodule
