// =============================================================================
// tb_stream_monitor.sv : per-job stream check against the model
// =============================================================================

module tb_stream_monitor
  import gdc_pkg::*;
#(
  parameter int    W       = MF_W,
  parameter int    INDEX_W = 7,
  parameter int    TAG_W   = JOB_DESC_W,
  parameter int    POINT   = tb_top_pkg::POINT_MF,
  parameter string NAME    = "mf"
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      valid,
  input logic signed [W-1:0]       re,
  input logic signed [W-1:0]       im,
  input logic        [INDEX_W-1:0] index,
  input logic                      first,
  input logic                      last,
  input logic        [TAG_W-1:0]   tag
);

  localparam int POINTS = FFT128_POINTS;
  localparam int PHASES = 2;

  typedef struct {
    int channel;
    int frame;
    bit restart;
    bit done;
    int count;
    int re[POINTS];
    int im[POINTS];
  } job_t;

  job_t jobs[PHASES][$];
  int   lookup[PHASES][int];

  // ===========================================================================
  // Expected jobs
  // ===========================================================================

  task automatic load_phase(int phase);
    int    fd;
    int    restart;
    job_t  job;
    string word;
    fd = $fopen(tb_top_pkg::vector_path($sformatf("%s_%0d.txt", NAME, phase)), "r");
    if (fd == 0) return;
    while ($fscanf(fd, "%s %d %d %d %d", word, job.channel, job.frame, restart, job.count) == 5) begin
      job.restart = restart != 0;
      job.done    = 1'b0;
      for (int t = 0; t < job.count; t++) begin
        if ($fscanf(fd, "%d %d", job.re[t], job.im[t]) != 2) $fatal(1, "short %s file", NAME);
      end
      lookup[phase][job.channel*256+job.frame] = jobs[phase].size();
      jobs[phase].push_back(job);
    end
    $fclose(fd);
  endtask

  initial begin
    for (int phase = 0; phase < PHASES; phase++) load_phase(phase);
  end

  // ===========================================================================
  // Stream check
  // ===========================================================================

  job_desc_t desc;
  int        phase;
  int        current;
  int        next_index;

  assign desc = job_desc_t'(tag);

  task automatic fail(string message);
    if (tb_top_pkg::stream_errors[POINT] < 20) $error("%s: %s", NAME, message);
    tb_top_pkg::stream_errors[POINT]++;
  endtask

  always @(posedge clk) begin
    phase = tb_top_pkg::phase;

    if (!rst_n || !tb_top_pkg::checks_on) begin
      current = -1;
    end else if (valid) begin
      if (first) begin
        if (current >= 0) fail($sformatf("job of channel %0d restarted before its last sample",
                                         jobs[phase][current].channel));
        if (!lookup[phase].exists(int'(desc.channel) * 256 + int'(desc.frame))) begin
          fail($sformatf("channel %0d frame %0d has no job in the model", desc.channel, desc.frame));
          current = -2;
        end else begin
          current = lookup[phase][int'(desc.channel)*256+int'(desc.frame)];
          if (jobs[phase][current].done)
            fail($sformatf("channel %0d frame %0d issued twice", desc.channel, desc.frame));
          if (desc.restart != jobs[phase][current].restart)
            fail($sformatf("channel %0d frame %0d restart %0d, expected %0d", desc.channel,
                           desc.frame, desc.restart, jobs[phase][current].restart));
        end
        next_index = 0;
      end

      if (current == -1) begin
        fail("sample outside a job");
      end else if (current >= 0) begin
        if (int'(index) != next_index) fail($sformatf("channel %0d index %0d, expected %0d",
                                                      jobs[phase][current].channel, index,
                                                      next_index));
        if (re != W'(jobs[phase][current].re[index]) || im != W'(jobs[phase][current].im[index]))
          fail($sformatf("channel %0d frame %0d y[%0d] expected (%0d, %0d) observed (%0d, %0d)",
                         jobs[phase][current].channel, jobs[phase][current].frame, index,
                         jobs[phase][current].re[index], jobs[phase][current].im[index], re, im));
        next_index = int'(index) + 1;
      end

      if (last) begin
        if (current >= 0) begin
          if (next_index != jobs[phase][current].count)
            fail($sformatf("channel %0d job ended after %0d samples", jobs[phase][current].channel,
                           next_index));
          jobs[phase][current].done = 1'b1;
          tb_top_pkg::jobs_checked[POINT][phase]++;
        end
        current = -1;
      end
    end
  end

endmodule
