// =============================================================================
// gdc_syn_tx_regs.sv : flat-port synthesis wrapper for the transmit registers
// =============================================================================

module gdc_syn_tx_regs
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  localparam int UNDERRUN_W = $clog2(TX_JOB_SAMPLES + 1)
) (
  input  logic                           clk,
  input  logic                           rst_n,

  input  logic                           psel,
  input  logic                           penable,
  input  logic                           pwrite,
  input  logic [15:0]                    paddr,
  input  logic [31:0]                    pwdata,
  input  logic [3:0]                     pstrb,
  input  logic [2:0]                     pprot,
  output logic [31:0]                    prdata,
  output logic                           pready,
  output logic                           pslverr,
  output logic                           irq,

  output logic                           run,
  output logic [TX_SCALE_W-1:0]          out_scale,
  output logic                           commit_request,
  input  logic                           commit_pending,
  input  logic                           commit_applied,
  input  logic                           commit_rejected,
  input  logic [3:0]                     reject_reason,
  input  logic [CHANNEL_FIELD_W-1:0]     reject_index,

  input  logic                           record_drop,
  input  logic                           underrun_valid,
  input  logic [UNDERRUN_W-1:0]          underrun_symbols,
  input  logic                           overrun_pulse,
  input  logic                           clip_pulse,
  input  logic                           underflow_pulse,
  input  logic                           clip_flag,
  input  logic                           underflow_flag,
  output logic                           clip_clear,
  output logic                           underflow_clear,

  input  logic                           input_event_valid,
  input  logic [$bits(event_t)-1:0]      input_event_entry,
  input  logic                           modulator_event_valid,
  input  logic [$bits(event_t)-1:0]      modulator_event_entry,
  input  logic                           scheduler_event_valid,
  input  logic [$bits(event_t)-1:0]      scheduler_event_entry,
  input  logic                           subband_event_valid,
  input  logic [$bits(event_t)-1:0]      subband_event_entry,
  input  logic                           bank_event_valid,
  input  logic [$bits(event_t)-1:0]      bank_event_entry,

  input  logic                           status_store_valid,
  input  logic [CHANNEL_W-1:0]           status_store_channel,
  input  logic [TX_STATUS_W-1:0]         status_store_status,

  output logic                           chan_req,
  output logic                           chan_write,
  output logic [CHAN_INDEX_W-1:0]        chan_index,
  output logic [REG_W-1:0]               chan_wdata,
  input  logic                           chan_done,
  input  logic [REG_W-1:0]               chan_rdata,
  input  logic                           chan_error,

  output logic                           status_req,
  output logic                           status_write,
  output logic [STATUS_INDEX_W-1:0]      status_index,
  output logic [REG_W-1:0]               status_wdata,
  input  logic                           status_done,
  input  logic [REG_W-1:0]               status_rdata,
  input  logic                           status_error,

  output logic                           profile_req,
  output logic                           profile_write,
  output logic [TX_PROFILE_INDEX_W-1:0]  profile_index,
  output logic [REG_W-1:0]               profile_wdata,
  input  logic                           profile_done,
  input  logic [REG_W-1:0]               profile_rdata,
  input  logic                           profile_error,

  output logic                           coef_req,
  output logic                           coef_write,
  output logic [TX_PFB_COEF_INDEX_W-1:0] coef_index,
  output logic [REG_W-1:0]               coef_wdata,
  input  logic                           coef_done,
  input  logic [REG_W-1:0]               coef_rdata,
  input  logic                           coef_error,

  output logic                           pulse_req,
  output logic                           pulse_write,
  output logic [TX_PULSE_INDEX_W-1:0]    pulse_index,
  output logic [REG_W-1:0]               pulse_wdata,
  input  logic                           pulse_done,
  input  logic [REG_W-1:0]               pulse_rdata,
  input  logic                           pulse_error
);

  gdc_event_if   input_link     (.clk(clk));
  gdc_event_if   modulator_link (.clk(clk));
  gdc_event_if   scheduler_link (.clk(clk));
  gdc_event_if   subband_link   (.clk(clk));
  gdc_event_if   bank_link      (.clk(clk));
  gdc_tx_done_if store_link     (.clk(clk));

  gdc_access_if #(.INDEX_W(CHAN_INDEX_W),        .DATA_W(REG_W)) chan_link    (.clk(clk));
  gdc_access_if #(.INDEX_W(STATUS_INDEX_W),      .DATA_W(REG_W)) status_link  (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PROFILE_INDEX_W),  .DATA_W(REG_W)) profile_link (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PFB_COEF_INDEX_W), .DATA_W(REG_W)) coef_link    (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PULSE_INDEX_W),    .DATA_W(REG_W)) pulse_link   (.clk(clk));

  // ===========================================================================
  // Port mapping
  // ===========================================================================

  assign input_link.valid     = input_event_valid;
  assign input_link.entry     = input_event_entry;
  assign modulator_link.valid = modulator_event_valid;
  assign modulator_link.entry = modulator_event_entry;
  assign scheduler_link.valid = scheduler_event_valid;
  assign scheduler_link.entry = scheduler_event_entry;
  assign subband_link.valid   = subband_event_valid;
  assign subband_link.entry   = subband_event_entry;
  assign bank_link.valid      = bank_event_valid;
  assign bank_link.entry      = bank_event_entry;

  assign store_link.valid   = status_store_valid;
  assign store_link.channel = status_store_channel;
  assign store_link.status  = status_store_status;

  assign chan_req        = chan_link.req;
  assign chan_write      = chan_link.write;
  assign chan_index      = chan_link.index;
  assign chan_wdata      = chan_link.wdata;
  assign chan_link.done  = chan_done;
  assign chan_link.rdata = chan_rdata;
  assign chan_link.error = chan_error;

  assign status_req        = status_link.req;
  assign status_write      = status_link.write;
  assign status_index      = status_link.index;
  assign status_wdata      = status_link.wdata;
  assign status_link.done  = status_done;
  assign status_link.rdata = status_rdata;
  assign status_link.error = status_error;

  assign profile_req        = profile_link.req;
  assign profile_write      = profile_link.write;
  assign profile_index      = profile_link.index;
  assign profile_wdata      = profile_link.wdata;
  assign profile_link.done  = profile_done;
  assign profile_link.rdata = profile_rdata;
  assign profile_link.error = profile_error;

  assign coef_req        = coef_link.req;
  assign coef_write      = coef_link.write;
  assign coef_index      = coef_link.index;
  assign coef_wdata      = coef_link.wdata;
  assign coef_link.done  = coef_done;
  assign coef_link.rdata = coef_rdata;
  assign coef_link.error = coef_error;

  assign pulse_req        = pulse_link.req;
  assign pulse_write      = pulse_link.write;
  assign pulse_index      = pulse_link.index;
  assign pulse_wdata      = pulse_link.wdata;
  assign pulse_link.done  = pulse_done;
  assign pulse_link.rdata = pulse_rdata;
  assign pulse_link.error = pulse_error;

  gdc_tx_regs #(
    .UNDERRUN_W (UNDERRUN_W)
  ) u_regs (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .pprot            (pprot),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .irq              (irq),
    .run              (run),
    .out_scale        (out_scale),
    .commit_request   (commit_request),
    .commit_pending   (commit_pending),
    .commit_applied   (commit_applied),
    .commit_rejected  (commit_rejected),
    .reject_reason    (reject_reason),
    .reject_index     (reject_index),
    .record_drop      (record_drop),
    .underrun_valid   (underrun_valid),
    .underrun_symbols (underrun_symbols),
    .overrun_pulse    (overrun_pulse),
    .clip_pulse       (clip_pulse),
    .underflow_pulse  (underflow_pulse),
    .clip_flag        (clip_flag),
    .underflow_flag   (underflow_flag),
    .clip_clear       (clip_clear),
    .underflow_clear  (underflow_clear),
    .input_event      (input_link.sink),
    .modulator_event  (modulator_link.sink),
    .scheduler_event  (scheduler_link.sink),
    .subband_event    (subband_link.sink),
    .bank_event       (bank_link.sink),
    .status_store     (store_link.monitor),
    .chan_access      (chan_link.requester),
    .status_access    (status_link.requester),
    .profile_access   (profile_link.requester),
    .coef_access      (coef_link.requester),
    .pulse_access     (pulse_link.requester)
  );

endmodule
