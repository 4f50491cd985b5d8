// =============================================================================
// gdc_syn_subband.sv : flat-port synthesis wrapper for the sub-band buffer
// =============================================================================

module gdc_syn_subband
  import gdc_pkg::*;
(
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         run,

  input  logic                         subband_valid,
  input  logic [SUB_W-1:0]             subband_re,
  input  logic [SUB_W-1:0]             subband_im,
  input  logic [7:0]                 subband_index,
  input  logic                         subband_first,
  input  logic                         subband_last,
  input  logic [$bits(fold_tag_t)-1:0] subband_tag,

  output logic                         slot_start,
  output logic [SUBBAND_W-1:0]         slot_slot,
  output logic [SUBBAND_W-1:0]         slot_subband,
  output logic [FRAME_NUMBER_W-1:0]    slot_frame,
  output logic                         slot_primed,
  input  logic                         slot_issue,
  output logic                         slot_done,

  output logic                         job_valid,
  output logic [SUB_W-1:0]             job_re,
  output logic [SUB_W-1:0]             job_im,
  output logic [9:0]                job_index,
  output logic                         job_first,
  output logic                         job_last,
  output logic [$bits(fwd_tag_t)-1:0]  job_tag
);

  gdc_stream_if #(.W(SUB_W), .INDEX_W(8), .TAG_W($bits(fold_tag_t))) subband_link (.clk(clk));
  gdc_slot_if                                                        slot_link    (.clk(clk));
  gdc_stream_if #(.W(SUB_W), .INDEX_W(10), .TAG_W($bits(fwd_tag_t))) job_link     (.clk(clk));

  // ===========================================================================
  // Port mapping
  // ===========================================================================

  assign subband_link.valid = subband_valid;
  assign subband_link.re    = subband_re;
  assign subband_link.im    = subband_im;
  assign subband_link.index = subband_index;
  assign subband_link.first = subband_first;
  assign subband_link.last  = subband_last;
  assign subband_link.tag   = subband_tag;

  assign slot_start      = slot_link.start;
  assign slot_slot       = slot_link.slot;
  assign slot_subband    = slot_link.subband;
  assign slot_frame      = slot_link.frame;
  assign slot_primed     = slot_link.primed;
  assign slot_link.issue = slot_issue;
  assign slot_done       = slot_link.done;

  assign job_valid = job_link.valid;
  assign job_re    = job_link.re;
  assign job_im    = job_link.im;
  assign job_index = job_link.index;
  assign job_first = job_link.first;
  assign job_last  = job_link.last;
  assign job_tag   = job_link.tag;

  gdc_subband_buffer u_subband (
    .clk        (clk),
    .rst_n      (rst_n),
    .run        (run),
    .subband_in (subband_link.sink),
    .slot       (slot_link.timer),
    .job_out    (job_link.source)
  );

endmodule
