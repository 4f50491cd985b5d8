// =============================================================================
// gdc_eqy_tx_modulator.sv : flat-port shell of the modulator for eqy
// =============================================================================

module gdc_eqy_tx_modulator
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,

  // Fetch
  input  logic                                fetch_valid,
  output logic                                fetch_ready,
  input  tx_job_desc_t                        fetch_desc,
  input  logic [TX_SEQUENCE_W-1:0]            fetch_base_sequence,
  input  tx_block_t                           fetch_blocks [TX_FETCH_BLOCKS],
  input  logic [TX_FETCH_BLOCKS-1:0]          fetch_present,

  // Samples
  output logic                                out_valid,
  output logic signed [TX_MOD_W-1:0]          out_re,
  output logic signed [TX_MOD_W-1:0]          out_im,
  output logic [6:0]                          out_index,
  output logic                                out_first,
  output logic                                out_last,
  output logic [TX_CHAN_TAG_W-1:0]            out_tag,

  // Retire
  output logic                                retire_valid,
  output logic [CHANNEL_W-1:0]                retire_channel,
  output logic [TX_QUEUE_BLOCK_W:0]           retire_advance,
  output logic                                retire_running,
  output logic [TX_COUNT_W-1:0]               retire_underrun_count,
  output logic [FRAME_NUMBER_W-1:0]           retire_start_frame,

  // Pulse table access
  input  logic                                pulse_req,
  input  logic                                pulse_write,
  input  logic [TX_PULSE_INDEX_W-1:0]         pulse_index,
  input  logic [31:0]                         pulse_wdata,
  output logic                                pulse_done,
  output logic [31:0]                         pulse_rdata,
  output logic                                pulse_error,

  // Events and underruns
  output logic                                event_valid,
  output event_t                              event_entry,
  output logic                                underrun_valid,
  output logic [$clog2(TX_JOB_SAMPLES+1)-1:0] underrun_symbols
);

  gdc_tx_fetch_if fetch (.clk(clk));
  gdc_stream_if #(.W(TX_MOD_W), .INDEX_W(7), .TAG_W(TX_CHAN_TAG_W)) out (.clk(clk));
  gdc_tx_retire_if retire (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PULSE_INDEX_W), .DATA_W(32)) pulse (.clk(clk));
  gdc_event_if event_out (.clk(clk));

  assign fetch.valid         = fetch_valid;
  assign fetch_ready         = fetch.ready;
  assign fetch.desc          = fetch_desc;
  assign fetch.base_sequence = fetch_base_sequence;
  assign fetch.blocks        = fetch_blocks;
  assign fetch.present       = fetch_present;

  assign out_valid = out.valid;
  assign out_re    = out.re;
  assign out_im    = out.im;
  assign out_index = out.index;
  assign out_first = out.first;
  assign out_last  = out.last;
  assign out_tag   = out.tag;

  assign retire_valid          = retire.valid;
  assign retire_channel        = retire.channel;
  assign retire_advance        = retire.advance;
  assign retire_running        = retire.running;
  assign retire_underrun_count = retire.underrun_count;
  assign retire_start_frame    = retire.start_frame;

  assign pulse.req   = pulse_req;
  assign pulse.write = pulse_write;
  assign pulse.index = pulse_index;
  assign pulse.wdata = pulse_wdata;
  assign pulse_done  = pulse.done;
  assign pulse_rdata = pulse.rdata;
  assign pulse_error = pulse.error;

  assign event_valid = event_out.valid;
  assign event_entry = event_out.entry;

  gdc_tx_modulator u_modulator (
    .clk              (clk),
    .rst_n            (rst_n),
    .fetch            (fetch.sink),
    .out              (out.source),
    .retire           (retire.source),
    .pulse            (pulse.completer),
    .event_out        (event_out.source),
    .underrun_valid   (underrun_valid),
    .underrun_symbols (underrun_symbols)
  );

endmodule
