// =============================================================================
// gdc_syn_output.sv : flat-port synthesis wrapper for the output formatter
// =============================================================================

module gdc_syn_output
  import gdc_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  output logic                       m_axis_tvalid,
  input  logic                       m_axis_tready,
  output logic [63:0]                m_axis_tdata,
  output logic                       event_pending,
  output logic                       event_lost,

  input  logic                       record_valid,
  input  logic [$bits(record_t)-1:0] record_data,
  input  logic                       record_job_end,
  output logic                       record_dropped,

  input  logic                       front_valid,
  input  logic [$bits(event_t)-1:0]  front_entry,

  input  logic                       scheduler_valid,
  input  logic [$bits(event_t)-1:0]  scheduler_entry,

  input  logic                       engine_valid,
  input  logic [$bits(event_t)-1:0]  engine_entry,

  output logic                       drop_valid,
  output logic [$bits(event_t)-1:0]  drop_entry,

  input  logic                       event_req,
  input  logic                       event_write,
  input  logic [EVENT_INDEX_W-1:0]   event_index,
  input  logic [REG_W-1:0]           event_wdata,
  output logic                       event_done,
  output logic [REG_W-1:0]           event_rdata,
  output logic                       event_error
);

  gdc_record_if                                            record_link    (.clk(clk));
  gdc_event_if                                             front_link     (.clk(clk));
  gdc_event_if                                             scheduler_link (.clk(clk));
  gdc_event_if                                             engine_link    (.clk(clk));
  gdc_event_if                                             drop_link      (.clk(clk));
  gdc_access_if #(.INDEX_W(EVENT_INDEX_W), .DATA_W(REG_W)) event_link     (.clk(clk));

  // ===========================================================================
  // Port mapping
  // ===========================================================================

  assign record_link.valid   = record_valid;
  assign record_link.record  = record_data;
  assign record_link.job_end = record_job_end;
  assign record_dropped      = record_link.dropped;

  assign front_link.valid = front_valid;
  assign front_link.entry = front_entry;

  assign scheduler_link.valid = scheduler_valid;
  assign scheduler_link.entry = scheduler_entry;

  assign engine_link.valid = engine_valid;
  assign engine_link.entry = engine_entry;

  assign drop_valid = drop_link.valid;
  assign drop_entry = drop_link.entry;

  assign event_link.req   = event_req;
  assign event_link.write = event_write;
  assign event_link.index = event_index;
  assign event_link.wdata = event_wdata;
  assign event_done       = event_link.done;
  assign event_rdata      = event_link.rdata;
  assign event_error      = event_link.error;

  gdc_output u_output (
    .clk             (clk),
    .rst_n           (rst_n),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .event_pending   (event_pending),
    .event_lost      (event_lost),
    .record_in       (record_link.sink),
    .front_event     (front_link.sink),
    .scheduler_event (scheduler_link.sink),
    .engine_event    (engine_link.sink),
    .drop_event      (drop_link.source),
    .event_access    (event_link.completer)
  );

endmodule
