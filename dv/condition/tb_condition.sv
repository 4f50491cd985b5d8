// =============================================================================
// tb_condition.sv : conditioning unit testbench
// =============================================================================

module tb_condition;

  import gdc_pkg::*;

  localparam int WATCHDOG_CLOCKS = 200000;
  localparam int MF_POINTS       = FFT128_POINTS;
  localparam int TRUNCATE_AT     = 70;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  gdc_stream_if #(.W(MF_W), .INDEX_W(7), .TAG_W(JOB_DESC_W)) mf (.clk(clk));
  gdc_stream_if #(.W(COND_W), .INDEX_W(6), .TAG_W(JOB_DESC_W)) out (.clk(clk));
  gdc_ctx_if ctx (.clk(clk));

  gdc_condition dut (
    .clk   (clk),
    .rst_n (rst_n),
    .mf    (mf.sink),
    .ctx   (ctx.client),
    .out   (out.source)
  );

  // ===========================================================================
  // Vectors
  // ===========================================================================

  typedef struct {
    int channel;
    int fine_freq;
    int halfbands;
    int restart;
    int truncate;
    int re [MF_POINTS];
    int im [MF_POINTS];
  } job_t;

  typedef struct {
    int channel;
    int index;
    int re;
    int im;
  } sample_t;

  string   test_name;
  string   vector_dir;
  int      seed;
  int      load_latency;
  int      job_gap;
  int      ready_percent;
  job_t    jobs [$];
  sample_t expected [$];

  task automatic read_vectors();
    int file;
    int count;
    job_t job;
    sample_t sample;
    file = $fopen({vector_dir, "/", test_name, ".stim"}, "r");
    if (file == 0) $fatal(1, "cannot open stimulus for %s", test_name);
    void'($fscanf(file, "%d %d %d", load_latency, job_gap, ready_percent));
    void'($fscanf(file, "%d", count));
    repeat (count) begin
      void'($fscanf(file, "%d %d %d %d %d", job.channel, job.fine_freq, job.halfbands,
                    job.restart, job.truncate));
      for (int t = 0; t < MF_POINTS; t++) begin
        void'($fscanf(file, "%d %d", job.re[t], job.im[t]));
      end
      jobs.push_back(job);
    end
    $fclose(file);

    file = $fopen({vector_dir, "/", test_name, ".exp"}, "r");
    if (file == 0) $fatal(1, "cannot open expected samples for %s", test_name);
    void'($fscanf(file, "%d", count));
    repeat (count) begin
      void'($fscanf(file, "%d %d %d %d", sample.channel, sample.index, sample.re, sample.im));
      expected.push_back(sample);
    end
    $fclose(file);
  endtask

  // ===========================================================================
  // Context memory
  // ===========================================================================

  logic [CTX_BEAT_W-1:0] context_memory [CHANNELS][COND_CTX_BEATS];
  int                    load_countdown;
  int                    load_beat;
  logic [CHANNEL_W-1:0]  load_channel;
  logic                  load_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_active   <= 1'b0;
      ctx.load_valid <= 1'b0;
    end else begin
      ctx.load_valid <= 1'b0;
      if (ctx.load_req && load_latency <= 1) begin
        load_active    <= 1'b1;
        load_channel   <= ctx.load_channel;
        load_countdown <= 0;
        load_beat      <= 1;
        ctx.load_valid <= 1'b1;
        ctx.load_index <= '0;
        ctx.load_data  <= context_memory[ctx.load_channel][0];
      end else if (ctx.load_req) begin
        load_active    <= 1'b1;
        load_channel   <= ctx.load_channel;
        load_countdown <= load_latency - 2;
        load_beat      <= 0;
      end else if (load_active) begin
        if (load_countdown > 0) begin
          load_countdown <= load_countdown - 1;
        end else begin
          ctx.load_valid <= 1'b1;
          ctx.load_index <= CTX_BEAT_INDEX_W'(load_beat);
          ctx.load_data  <= context_memory[load_channel][load_beat];
          load_beat      <= load_beat + 1;
          load_active    <= (load_beat != COND_CTX_BEATS - 1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && ctx.store_valid && ctx.store_ready) begin
      context_memory[ctx.store_channel][ctx.store_index] <= ctx.store_data;
    end
  end

  always_ff @(posedge clk) begin
    ctx.store_ready <= ($urandom_range(99) < ready_percent);
  end

  // ===========================================================================
  // Output check
  // ===========================================================================

  int   checked = 0;
  int   errors = 0;
  logic ignore_output;

  always @(posedge clk) begin
    if (rst_n && out.valid && !ignore_output) begin
      job_desc_t tag;
      sample_t   want;
      tag = job_desc_t'(out.tag);
      if (expected.size() == 0) begin
        $error("unexpected sample: channel %0d index %0d", tag.channel, out.index);
        errors++;
      end else begin
        want = expected.pop_front();
        if (int'(tag.channel) != want.channel || int'(out.index) != want.index
            || int'(out.re) != want.re || int'(out.im) != want.im) begin
          $error("sample %0d: expected channel %0d index %0d (%0d, %0d), got channel %0d index %0d (%0d, %0d)",
                 checked, want.channel, want.index, want.re, want.im, tag.channel, out.index,
                 out.re, out.im);
          errors++;
        end
        if (out.first != (want.index == 0)) begin
          $error("sample %0d: first flag wrong", checked);
          errors++;
        end
        if (out.last != (expected.size() == 0 || expected[0].index == 0)) begin
          $error("sample %0d: last flag wrong", checked);
          errors++;
        end
        checked++;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  job_desc_t current;

  // Valid drops only for a real gap, so back-to-back jobs stay contiguous
  task automatic idle(int clocks);
    if (clocks > 0) begin
      mf.valid <= 1'b0;
      repeat (clocks) @(posedge clk);
    end
  endtask

  task automatic send_job(job_t job);
    current                  = '0;
    current.channel          = CHANNEL_W'(job.channel);
    current.fine_freq        = FINE_FREQ_W'(job.fine_freq);
    current.halfbands        = HALFBANDS_W'(job.halfbands);
    current.restart          = job.restart[0];
    current.frame            = FRAME_NUMBER_W'($urandom);
    current.bin_offset       = BIN_OFFSET_W'($urandom);
    current.rate_step        = RATE_STEP_W'($urandom);
    current.last_of_spectrum = 1'($urandom);
    ignore_output <= (job.truncate != 0);
    for (int t = 0; t < MF_POINTS; t++) begin
      if (job.truncate != 0 && t == TRUNCATE_AT) begin
        mf.valid      <= 1'b0;
        rst_n         <= 1'b0;
        repeat (test_name == "reset_one" ? 1 : 5) @(posedge clk);
        rst_n         <= 1'b1;
        ignore_output <= 1'b0;
        return;
      end
      mf.valid <= 1'b1;
      mf.re    <= MF_W'(job.re[t]);
      mf.im    <= MF_W'(job.im[t]);
      mf.index <= 7'(t);
      mf.first <= (t == 0);
      mf.last  <= (t == MF_POINTS - 1);
      mf.tag   <= current;
      @(posedge clk);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test");
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/condition/vectors";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_vectors();

    rst_n         = 1'b0;
    mf.valid      = 1'b0;
    ignore_output = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    foreach (jobs[number]) begin
      send_job(jobs[number]);
      if (job_gap > 0) idle($urandom_range(job_gap));
    end
    idle(400);

    check_contexts();
    if (expected.size() != 0) begin
      $error("%0d expected samples never came out", expected.size());
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED %s (%0d samples)", test_name, checked);
    $finish;
  end

  task automatic check_contexts();
    int file;
    int count;
    int channel;
    int beat;
    logic [63:0] word;
    file = $fopen({vector_dir, "/", test_name, ".ctx"}, "r");
    if (file == 0) $fatal(1, "cannot open expected contexts for %s", test_name);
    void'($fscanf(file, "%d", count));
    repeat (count * COND_CTX_BEATS) begin
      void'($fscanf(file, "%d %d %h", channel, beat, word));
      if (context_memory[channel][beat] !== word) begin
        $error("context of channel %0d beat %0d: expected %016h, got %016h", channel, beat, word,
               context_memory[channel][beat]);
        errors++;
      end
    end
    $fclose(file);
  endtask

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
