// =============================================================================
// tb_mf_probe.sv : matched-filter check and power sums
// =============================================================================

module tb_mf_probe
  import gdc_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  valid,
  input logic signed [MF_W-1:0] re,
  input logic signed [MF_W-1:0] im,
  input logic [6:0]            index,
  input logic                  first,
  input logic                  last,
  input logic [JOB_DESC_W-1:0] tag
);

  localparam int PHASES = tb_top_load_pkg::PHASES;
  localparam int POINTS = FFT128_POINTS;

  typedef struct {
    int channel;
    int frame;
    bit done;
    int re[POINTS];
    int im[POINTS];
  } job_t;

  typedef struct {
    real re[MF_SAMPLES];
    real im[MF_SAMPLES];
  } twin_t;

  job_t  jobs[PHASES][$];
  int    lookup[PHASES][int];
  twin_t twins[PHASES][int];

  // ===========================================================================
  // Expected jobs and twin outputs
  // ===========================================================================

  task automatic load_phase(int phase);
    int    fd;
    int    count;
    job_t  job;
    twin_t reference;
    string word;

    fd = $fopen(tb_top_load_pkg::vector_path($sformatf("mf_%0d.txt", phase)), "r");
    if (fd == 0) return;
    while ($fscanf(fd, "%s %d %d %d", word, job.channel, job.frame, count) == 4) begin
      if (count != POINTS) $fatal(1, "mf_%0d.txt: job of %0d samples", phase, count);
      job.done = 1'b0;
      for (int t = 0; t < count; t++) begin
        if ($fscanf(fd, "%d %d", job.re[t], job.im[t]) != 2) $fatal(1, "short mf_%0d.txt", phase);
      end
      lookup[phase][job.channel*256+job.frame] = jobs[phase].size();
      jobs[phase].push_back(job);
    end
    $fclose(fd);

    fd = $fopen(tb_top_load_pkg::vector_path($sformatf("twin_%0d.txt", phase)), "r");
    if (fd == 0) return;
    while ($fscanf(fd, "%s %d %d %d", word, job.channel, job.frame, count) == 4) begin
      if (count != MF_SAMPLES) $fatal(1, "twin_%0d.txt: job of %0d samples", phase, count);
      for (int t = 0; t < count; t++) begin
        if ($fscanf(fd, "%f %f", reference.re[t], reference.im[t]) != 2)
          $fatal(1, "short twin_%0d.txt", phase);
      end
      twins[phase][job.channel*256+job.frame] = reference;
    end
    $fclose(fd);
  endtask

  initial begin
    for (int phase = 0; phase < PHASES; phase++) load_phase(phase);
  end

  // ===========================================================================
  // Check and sums
  // ===========================================================================

  job_desc_t desc;
  int        phase;
  int        current;
  int        key;
  int        next_index;
  int        output_index;
  int        channel;
  real       error_re;
  real       error_im;

  assign desc = job_desc_t'(tag);

  function automatic void fail(string message);
    if (tb_top_load_pkg::sample_errors < 20) $error("mf: %s", message);
    tb_top_load_pkg::sample_errors++;
  endfunction

  always @(posedge clk) begin
    phase = tb_top_pkg::phase;

    if (!rst_n || !tb_top_pkg::checks_on) begin
      current = -1;
    end else if (valid) begin
      if (first) begin
        if (current >= 0) fail($sformatf("job of channel %0d restarted before its last sample",
                                         jobs[phase][current].channel));
        key = int'(desc.channel) * 256 + int'(desc.frame);
        if (!lookup[phase].exists(key)) begin
          fail($sformatf("channel %0d frame %0d has no job in the model", desc.channel, desc.frame));
          current = -2;
        end else begin
          current = lookup[phase][key];
          if (jobs[phase][current].done)
            fail($sformatf("channel %0d frame %0d issued twice", desc.channel, desc.frame));
        end
        next_index = 0;
      end

      if (current == -1) begin
        fail("sample outside a job");
      end else if (current >= 0) begin
        if (int'(index) != next_index)
          fail($sformatf("channel %0d index %0d, expected %0d", jobs[phase][current].channel,
                         index, next_index));
        if (re != MF_W'(jobs[phase][current].re[index]) || im != MF_W'(jobs[phase][current].im[index]))
          fail($sformatf("channel %0d frame %0d y[%0d] expected (%0d, %0d) observed (%0d, %0d)",
                         jobs[phase][current].channel, jobs[phase][current].frame, index,
                         jobs[phase][current].re[index], jobs[phase][current].im[index], re, im));
        next_index = int'(index) + 1;

        // Only y[MF_FIRST .. MF_FIRST + MF_SAMPLES - 1] leave as matched-filter output
        if (int'(index) >= MF_FIRST && int'(index) < MF_FIRST + MF_SAMPLES) begin
          channel      = jobs[phase][current].channel;
          output_index = int'(index) - MF_FIRST;
          if (!tb_top_load_pkg::signal_power[phase].exists(channel)) begin
            tb_top_load_pkg::signal_power[phase][channel] = 0.0;
            tb_top_load_pkg::signal_count[phase][channel] = 0.0;
          end
          tb_top_load_pkg::signal_power[phase][channel] += real'(re) * real'(re) + real'(im) * real'(im);
          tb_top_load_pkg::signal_count[phase][channel] += 1.0;
          if (twins[phase].exists(key)) begin
            error_re = real'(re) - twins[phase][key].re[output_index];
            error_im = real'(im) - twins[phase][key].im[output_index];
            if (!tb_top_load_pkg::twin_power[phase].exists(channel)) begin
              tb_top_load_pkg::twin_power[phase][channel] = 0.0;
              tb_top_load_pkg::twin_error[phase][channel] = 0.0;
            end
            tb_top_load_pkg::twin_power[phase][channel] +=
                twins[phase][key].re[output_index] ** 2 + twins[phase][key].im[output_index] ** 2;
            tb_top_load_pkg::twin_error[phase][channel] += error_re ** 2 + error_im ** 2;
          end
        end
      end

      if (last) begin
        if (current >= 0) begin
          if (next_index != POINTS)
            fail($sformatf("channel %0d job ended after %0d samples", jobs[phase][current].channel,
                           next_index));
          jobs[phase][current].done = 1'b1;
          tb_top_load_pkg::jobs_checked[phase]++;
        end
        current = -1;
      end
    end
  end

endmodule
