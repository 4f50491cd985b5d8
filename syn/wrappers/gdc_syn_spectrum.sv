// =============================================================================
// gdc_syn_spectrum.sv : flat-port synthesis wrapper for spectrum selection
// =============================================================================

module gdc_syn_spectrum
  import gdc_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,

  input  logic                        spectrum_valid,
  input  logic [SPEC_W-1:0]           spectrum_re,
  input  logic [SPEC_W-1:0]           spectrum_im,
  input  logic [BIN_W-1:0]            spectrum_index,
  input  logic                        spectrum_first,
  input  logic                        spectrum_last,
  input  logic [$bits(fwd_tag_t)-1:0] spectrum_tag,

  output logic                        pool_complete,
  output logic [SPEC_BUF_W-1:0]       pool_buffer,
  output logic [SUBBAND_W-1:0]        pool_subband,
  output logic [FRAME_NUMBER_W-1:0]   pool_frame,
  output logic                        pool_overload,
  output logic                        pool_overrun,
  output logic [SUBBAND_W-1:0]        pool_overrun_subband,
  output logic                        pool_release_valid,
  output logic [SPEC_BUF_W-1:0]       pool_release_buffer,

  input  logic                        job_valid,
  output logic                        job_ready,
  input  logic [JOB_DESC_W-1:0]       job_desc,

  input  logic                        profile_req,
  input  logic                        profile_write,
  input  logic [PROFILE_INDEX_W-1:0]  profile_index,
  input  logic [REG_W-1:0]            profile_wdata,
  output logic                        profile_done,
  output logic [REG_W-1:0]            profile_rdata,
  output logic                        profile_error,

  output logic                        window_valid,
  output logic [WINDOW_W-1:0]         window_re,
  output logic [WINDOW_W-1:0]         window_im,
  output logic [6:0]                window_index,
  output logic                        window_first,
  output logic                        window_last,
  output logic [JOB_DESC_W-1:0]       window_tag
);

  gdc_stream_if #(.W(SPEC_W), .INDEX_W(BIN_W), .TAG_W($bits(fwd_tag_t))) spectrum_link (.clk(clk));
  gdc_spectrum_if                                                        pool_link     (.clk(clk));
  gdc_job_if                                                             job_link      (.clk(clk));
  gdc_access_if #(.INDEX_W(PROFILE_INDEX_W), .DATA_W(REG_W))             profile_link  (.clk(clk));
  gdc_stream_if #(.W(WINDOW_W), .INDEX_W(7), .TAG_W(JOB_DESC_W))         window_link   (.clk(clk));

  // ===========================================================================
  // Port mapping
  // ===========================================================================

  assign spectrum_link.valid = spectrum_valid;
  assign spectrum_link.re    = spectrum_re;
  assign spectrum_link.im    = spectrum_im;
  assign spectrum_link.index = spectrum_index;
  assign spectrum_link.first = spectrum_first;
  assign spectrum_link.last  = spectrum_last;
  assign spectrum_link.tag   = spectrum_tag;

  assign pool_complete        = pool_link.complete;
  assign pool_buffer          = pool_link.buffer;
  assign pool_subband         = pool_link.subband;
  assign pool_frame           = pool_link.frame;
  assign pool_overload        = pool_link.overload;
  assign pool_overrun         = pool_link.overrun;
  assign pool_overrun_subband = pool_link.overrun_subband;
  assign pool_release_valid   = pool_link.release_valid;
  assign pool_release_buffer  = pool_link.release_buffer;

  assign job_link.valid = job_valid;
  assign job_ready      = job_link.ready;
  assign job_link.desc  = job_desc;

  assign profile_link.req   = profile_req;
  assign profile_link.write = profile_write;
  assign profile_link.index = profile_index;
  assign profile_link.wdata = profile_wdata;
  assign profile_done       = profile_link.done;
  assign profile_rdata      = profile_link.rdata;
  assign profile_error      = profile_link.error;

  assign window_valid = window_link.valid;
  assign window_re    = window_link.re;
  assign window_im    = window_link.im;
  assign window_index = window_link.index;
  assign window_first = window_link.first;
  assign window_last  = window_link.last;
  assign window_tag   = window_link.tag;

  gdc_spectrum_select u_spectrum (
    .clk         (clk),
    .rst_n       (rst_n),
    .spectrum_in (spectrum_link.sink),
    .pool        (pool_link.pool),
    .job_in      (job_link.sink),
    .profile     (profile_link.completer),
    .window      (window_link.source)
  );

endmodule
