// =============================================================================
// gdc_syn_tx_input.sv : flat-port synthesis wrapper for the symbol input
// =============================================================================

module gdc_syn_tx_input
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,

  input  logic                                   s_axis_tvalid,
  output logic                                   s_axis_tready,
  input  logic [TX_RECORD_W-1:0]                 s_axis_tdata,

  output logic                                   m_req_tvalid,
  input  logic                                   m_req_tready,
  output logic [TX_REQUEST_W-1:0]                m_req_tdata,

  input  logic                                   job_valid,
  output logic                                   job_ready,
  input  logic [TX_JOB_DESC_W-1:0]               job_desc,

  output logic                                   fetch_valid,
  input  logic                                   fetch_ready,
  output logic [TX_JOB_DESC_W-1:0]               fetch_desc,
  output logic [TX_SEQUENCE_W-1:0]               fetch_base_sequence,
  output logic [TX_FETCH_BLOCKS*TX_BLOCK_W-1:0]  fetch_blocks,
  output logic [TX_FETCH_BLOCKS-1:0]             fetch_present,

  input  logic                                   retire_valid,
  input  logic [CHANNEL_W-1:0]                   retire_channel,
  input  logic [TX_QUEUE_BLOCK_W:0]              retire_advance,
  input  logic                                   retire_running,
  input  logic [TX_COUNT_W-1:0]                  retire_underrun_count,
  input  logic [FRAME_NUMBER_W-1:0]              retire_start_frame,

  output logic                                   done_valid,
  output logic [CHANNEL_W-1:0]                   done_channel,
  output logic [TX_STATUS_W-1:0]                 done_status,

  input  logic [CHANNELS-1:0]                    channel_enabled,
  output logic                                   drop_pulse,
  output logic                                   event_valid,
  output logic [$bits(event_t)-1:0]              event_entry
);

  gdc_tx_job_if    job_link    (.clk(clk));
  gdc_tx_fetch_if  fetch_link  (.clk(clk));
  gdc_tx_retire_if retire_link (.clk(clk));
  gdc_tx_done_if   done_link   (.clk(clk));
  gdc_event_if     event_link  (.clk(clk));

  // ===========================================================================
  // Port mapping
  // ===========================================================================

  assign job_link.valid = job_valid;
  assign job_ready      = job_link.ready;
  assign job_link.desc  = job_desc;

  assign fetch_valid         = fetch_link.valid;
  assign fetch_link.ready    = fetch_ready;
  assign fetch_desc          = fetch_link.desc;
  assign fetch_base_sequence = fetch_link.base_sequence;
  assign fetch_present       = fetch_link.present;

  for (genvar block = 0; block < TX_FETCH_BLOCKS; block++) begin : g_block
    assign fetch_blocks[block*TX_BLOCK_W +: TX_BLOCK_W] = fetch_link.blocks[block];
  end

  assign retire_link.valid          = retire_valid;
  assign retire_link.channel        = retire_channel;
  assign retire_link.advance        = retire_advance;
  assign retire_link.running        = retire_running;
  assign retire_link.underrun_count = retire_underrun_count;
  assign retire_link.start_frame    = retire_start_frame;

  assign done_valid   = done_link.valid;
  assign done_channel = done_link.channel;
  assign done_status  = done_link.status;

  assign event_valid = event_link.valid;
  assign event_entry = event_link.entry;

  gdc_tx_input u_input (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tdata    (s_axis_tdata),
    .m_req_tvalid    (m_req_tvalid),
    .m_req_tready    (m_req_tready),
    .m_req_tdata     (m_req_tdata),
    .job             (job_link.sink),
    .fetch           (fetch_link.source),
    .retire          (retire_link.sink),
    .done            (done_link.source),
    .channel_enabled (channel_enabled),
    .drop_pulse      (drop_pulse),
    .events          (event_link.source)
  );

endmodule
