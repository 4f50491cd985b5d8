// =============================================================================
// gdc_tx_subband.sv : sub-band overlap-add buffer and bank reads
// =============================================================================

module gdc_tx_subband
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 run,
  gdc_stream_if.sink           block_in,
  gdc_tx_timeline_if.follower  timeline,
  gdc_stream_if.source         samples_out,
  gdc_event_if.source          overrun_event,
  output logic                 overrun_pulse
);

  localparam int HALF_W       = $clog2(TX_SUB_HALF);
  localparam int WORD_W       = 2 * TX_SUB_W;
  localparam int TAIL_DEPTH   = SUBBANDS * TX_SUB_HALF;
  localparam int DONE_DEPTH   = SUBBANDS * 2 * TX_SUB_HALF;
  localparam int POSITION_W   = FRAME_NUMBER_W + TX_PFB_FRAME_W;
  localparam int SLOT_SHIFT   = $clog2(TX_SLOT_PFB_FRAMES);
  localparam int BRANCH_W     = $clog2(TX_BANK_BRANCHES);
  localparam int FIFO_DEPTH   = 8;
  localparam int FIFO_PTR_W   = $clog2(FIFO_DEPTH);
  localparam int READ_STAGES  = RAM_READ_LATENCY;
  localparam int MACRO_W      = 39;

  // One 2048x39 macro column per word. A wider word doubles the macros of
  // both memories.
  if (WORD_W > MACRO_W) begin : g_wide_word
    $error("gdc_tx_subband: %0d-bit words need two macro columns", WORD_W);
  end

  localparam logic signed [TX_SUB_W-1:0] SUB_MAX = {1'b0, {(TX_SUB_W - 1){1'b1}}};
  localparam logic signed [TX_SUB_W-1:0] SUB_MIN = {1'b1, {(TX_SUB_W - 1){1'b0}}};

  function automatic logic signed [TX_SUB_W-1:0] add_sub(logic signed [TX_SUB_W-1:0] a,
                                                         logic signed [TX_SUB_W-1:0] b);
    logic signed [TX_SUB_W:0]   sum;
    logic signed [TX_SUB_W-1:0] result;
    sum = (TX_SUB_W + 1)'(a) + (TX_SUB_W + 1)'(b);
    if (sum[TX_SUB_W] != sum[TX_SUB_W-1]) begin
      result = sum[TX_SUB_W] ? SUB_MIN : SUB_MAX;
    end else begin
      result = sum[TX_SUB_W-1:0];
    end
    return result;
  endfunction

  function automatic logic signed [TX_SUB_W-1:0] negate_sub(logic signed [TX_SUB_W-1:0] value);
    return (value == SUB_MIN) ? SUB_MAX : -value;
  endfunction

  // First PFB frame of a sub-band's block within its frame
  function automatic logic [TX_PFB_FRAME_W-1:0] block_start(logic [SUBBAND_W-1:0] subband);
    logic [SUBBAND_W-1:0] reversed;
    for (int bit_index = 0; bit_index < SUBBAND_W; bit_index++) begin
      reversed[bit_index] = subband[SUBBAND_W-1-bit_index];
    end
    return TX_PFB_FRAME_W'(reversed) << SLOT_SHIFT;
  endfunction

  // ===========================================================================
  // Run edge and flags
  // ===========================================================================

  logic run_previous;
  logic restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_previous <= 1'b0;
    end else begin
      run_previous <= run;
    end
  end

  assign restart = run && !run_previous;

  logic [SUBBANDS-1:0]      tail_valid;
  logic [SUBBANDS-1:0][1:0] ready;
  logic [SUBBANDS-1:0][1:0] ready_pair;

  // Block end, ahead of the pipeline that it reaches back into
  logic                     block_end;
  logic                     in_time;
  logic                     end_tail_valid;
  logic [SUBBAND_W-1:0]     done_subband;
  logic                     done_empty;
  logic [SUBBANDS-1:0]      tail_now;

  assign end_tail_valid = in_time && !done_empty;

  always_comb begin
    tail_now = tail_valid;
    if (block_end) begin
      tail_now[done_subband] = end_tail_valid;
    end
  end

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic                       in_valid;
  logic                       in_first;
  logic                       in_last;
  logic [TX_BIN_W-1:0]        in_index;
  logic signed [TX_SUB_W-1:0] in_re;
  logic signed [TX_SUB_W-1:0] in_im;
  tx_block_tag_t              in_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= block_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    in_first <= block_in.first;
    in_last  <= block_in.last;
    in_index <= TX_BIN_W'(block_in.index);
    in_re    <= block_in.re;
    in_im    <= block_in.im;
    in_tag   <= block_in.tag;
  end

  // ===========================================================================
  // Block in progress
  // ===========================================================================

  logic                 taking;
  tx_block_tag_t        job_tag;
  logic                 job_tail_valid;
  tx_block_tag_t        head_tag;
  logic                 head_tail_valid;
  logic                 head_valid;
  logic                 block_begin;
  logic [SUBBAND_W-1:0] head_subband;

  assign head_tag        = in_first ? in_tag : job_tag;
  assign head_tail_valid = in_first ? tail_now[in_tag.subband] : job_tail_valid;
  assign head_valid      = in_valid && (in_first || taking);
  assign block_begin     = in_valid && in_first;
  assign head_subband    = head_tag.subband;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taking <= 1'b0;
    end else if (in_valid && in_first) begin
      taking <= !in_last;
    end else if (in_valid && in_last) begin
      taking <= 1'b0;
    end
  end

  // Back-to-back blocks of one sub-band (an inverse backlog after an overrun)
  // begin before the earlier block's end has set its tail-valid bit, so that
  // end also updates the bit carried by the later block's samples.
  always_ff @(posedge clk) begin
    if (block_begin) begin
      job_tag        <= in_tag;
      job_tail_valid <= restart ? 1'b0 : tail_now[in_tag.subband];
    end else if (block_end && (done_subband == job_tag.subband)) begin
      job_tail_valid <= end_tail_valid;
    end
  end

  // ===========================================================================
  // Tail memory
  // ===========================================================================

  // Index j reads the kept tail, and its partner j + 512 in the next clock
  // writes the new tail at the same address
  logic                head_upper;
  logic [WORD_W-1:0]   tail_word;

  assign head_upper = in_index[TX_BIN_W-1];

  gdc_ram_sp #(
    .DEPTH (TAIL_DEPTH),
    .WIDTH (WORD_W),
    .MACRO ("2048x39")
  ) u_tail_ram (
    .clk        (clk),
    .enable     (head_valid),
    .write      (head_upper),
    .address    ({head_subband, in_index[HALF_W-1:0]}),
    .write_data ({in_im, in_re}),
    .read_data  (tail_word)
  );

  // ===========================================================================
  // Overlap-add pipeline
  // ===========================================================================

  logic                       add_valid      [1:READ_STAGES];
  logic [HALF_W-1:0]          add_index      [1:READ_STAGES];
  logic [SUBBAND_W-1:0]       add_subband    [1:READ_STAGES];
  logic [FRAME_NUMBER_W-1:0]  add_frame      [1:READ_STAGES];
  logic                       add_empty      [1:READ_STAGES];
  logic                       add_tail_valid [1:READ_STAGES];
  logic signed [TX_SUB_W-1:0] add_re         [1:READ_STAGES];
  logic signed [TX_SUB_W-1:0] add_im         [1:READ_STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= READ_STAGES; stage++) begin
        add_valid[stage] <= 1'b0;
      end
    end else begin
      add_valid[1] <= head_valid && !head_upper;
      for (int stage = 2; stage <= READ_STAGES; stage++) begin
        add_valid[stage] <= add_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    add_index[1]      <= in_index[HALF_W-1:0];
    add_subband[1]    <= head_subband;
    add_frame[1]      <= head_tag.frame;
    add_empty[1]      <= head_tag.empty;
    add_tail_valid[1] <= (block_end && (done_subband == head_subband)) ? end_tail_valid : head_tail_valid;
    add_re[1]         <= in_re;
    add_im[1]         <= in_im;
    for (int stage = 2; stage <= READ_STAGES; stage++) begin
      add_index[stage]      <= add_index[stage-1];
      add_subband[stage]    <= add_subband[stage-1];
      add_frame[stage]      <= add_frame[stage-1];
      add_empty[stage]      <= add_empty[stage-1];
      add_tail_valid[stage] <= (block_end && (done_subband == add_subband[stage-1])) ? end_tail_valid
                                                                                       : add_tail_valid[stage-1];
      add_re[stage]         <= add_re[stage-1];
      add_im[stage]         <= add_im[stage-1];
    end
  end

  logic                       done_valid;
  logic [HALF_W-1:0]          done_index;
  logic [FRAME_NUMBER_W-1:0]  done_frame;
  logic signed [TX_SUB_W-1:0] done_re;
  logic signed [TX_SUB_W-1:0] done_im;
  logic signed [TX_SUB_W-1:0] kept_re;
  logic signed [TX_SUB_W-1:0] kept_im;

  assign kept_re = tail_word[TX_SUB_W-1:0];
  assign kept_im = tail_word[WORD_W-1:TX_SUB_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= add_valid[READ_STAGES];
    end
  end

  always_ff @(posedge clk) begin
    done_index   <= add_index[READ_STAGES];
    done_subband <= add_subband[READ_STAGES];
    done_frame   <= add_frame[READ_STAGES];
    done_empty   <= add_empty[READ_STAGES];
    done_re      <= add_tail_valid[READ_STAGES] ? add_sub(add_re[READ_STAGES], kept_re) : add_re[READ_STAGES];
    done_im      <= add_tail_valid[READ_STAGES] ? add_sub(add_im[READ_STAGES], kept_im) : add_im[READ_STAGES];
  end

  // ===========================================================================
  // Timeline position and the in-time check
  // ===========================================================================

  logic                      tick;
  logic                      started;
  logic [POSITION_W-1:0]     position;
  logic [POSITION_W-1:0]     position_now;
  logic                      started_now;
  logic [POSITION_W-1:0]     deadline;
  logic [POSITION_W-1:0]     margin;
  logic                      late;

  assign tick         = timeline.tick && timeline.running;
  assign position_now = tick ? {timeline.frame, timeline.pfb_frame} : position;
  assign started_now  = tick || started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started  <= 1'b0;
      position <= '0;
    end else if (tick) begin
      started  <= 1'b1;
      position <= {timeline.frame, timeline.pfb_frame};
    end else if (restart) begin
      started  <= 1'b0;
    end
  end

  // A block is in time when its last sample is written before the tick of
  // its first read
  assign block_end = done_valid && (done_index == HALF_W'(TX_SUB_HALF - 1));
  assign deadline  = {done_frame, block_start(done_subband)};
  assign margin    = deadline - position_now;
  assign in_time   = !started_now || ((margin != '0) && !margin[POSITION_W-1]);
  assign late      = block_end && !in_time;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overrun_event.valid <= 1'b0;
      overrun_pulse       <= 1'b0;
    end else begin
      overrun_event.valid <= late;
      overrun_pulse       <= late;
    end
  end

  always_ff @(posedge clk) begin
    if (late) begin
      overrun_event.entry.kind <= event_type_e'(TX_EVENT_SUBBAND_OVERRUN);
      overrun_event.entry.info <= {12'd0, done_frame, 8'(done_subband)};
    end
  end

  // ===========================================================================
  // Completed half-blocks
  // ===========================================================================

  logic                   read_issue;
  logic [SUBBAND_W-1:0]   read_subband;
  logic                   read_half;
  logic [HALF_W-1:0]      read_index;
  logic [WORD_W-1:0]      done_word;

  gdc_ram_sp #(
    .DEPTH (DONE_DEPTH),
    .WIDTH (WORD_W),
    .MACRO ("2048x39")
  ) u_done_ram (
    .clk        (clk),
    .enable     (done_valid || read_issue),
    .write      (done_valid),
    .address    (done_valid ? {done_subband, done_frame[0], done_index}
                            : {read_subband, read_half, read_index}),
    .write_data ({done_im, done_re}),
    .read_data  (done_word)
  );

  // ===========================================================================
  // Bank walk
  // ===========================================================================

  logic                      walk_active;
  logic [BRANCH_W-1:0]       walk_branch;
  logic [TX_PFB_FRAME_W-1:0] walk_pfb;
  logic [FRAME_NUMBER_W-1:0] walk_frame;
  logic [SUBBAND_W-1:0]      walk_subband;
  logic                      walk_in_range;
  logic [TX_PFB_FRAME_W-1:0] walk_start;
  logic                      walk_before;
  logic [TX_PFB_FRAME_W-1:0] walk_sample;
  logic [FRAME_NUMBER_W-1:0] walk_block;
  logic                      walk_advance;
  logic                      walk_begin;

  logic                      pick_valid;
  logic                      pick_use;
  logic                      pick_negate;
  logic [BRANCH_W-1:0]       pick_branch;
  logic [SUBBAND_W-1:0]      pick_subband;
  logic                      pick_half;
  logic [HALF_W-1:0]         pick_index;
  logic [FRAME_NUMBER_W-1:0] pick_block;
  logic                      pick_take;
  logic [FIFO_PTR_W:0]       credit;

  assign walk_subband  = SUBBAND_W'(walk_branch);
  assign walk_in_range = (32'(walk_branch) < SUBBANDS);
  assign walk_start    = block_start(walk_subband);
  assign walk_before   = walk_pfb < walk_start;
  assign walk_sample   = walk_pfb - walk_start;
  assign walk_block    = walk_frame - FRAME_NUMBER_W'(walk_before);
  assign walk_advance  = walk_active && (!pick_valid || pick_take);
  assign walk_begin    = walk_advance && walk_in_range && (walk_sample == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
      walk_branch <= '0;
    end else if (tick) begin
      walk_active <= 1'b1;
      walk_branch <= '0;
    end else if (walk_advance) begin
      walk_active <= (walk_branch != BRANCH_W'(TX_BANK_BRANCHES - 1));
      walk_branch <= walk_branch + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tick) begin
      walk_pfb   <= timeline.pfb_frame;
      walk_frame <= timeline.frame;
    end
  end

  // A read waits for a clock without a completed write, and for room in the
  // FIFO counting the reads in flight
  assign pick_take = pick_valid && (!pick_use || !done_valid) && (credit != (FIFO_PTR_W + 1)'(FIFO_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else if (walk_advance) begin
      pick_valid <= 1'b1;
    end else if (pick_take) begin
      pick_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_advance) begin
      pick_use     <= walk_in_range && ready[walk_subband][walk_block[0]] && !restart
                   && (ready_pair[walk_subband][walk_block[0]] == walk_block[1]);
      pick_negate  <= walk_branch[0] && walk_pfb[0];
      pick_branch  <= walk_branch;
      pick_subband <= walk_subband;
      pick_half    <= walk_block[0];
      pick_index   <= HALF_W'(walk_sample);
      pick_block   <= walk_block;
    end
  end

  assign read_issue   = pick_take && pick_use;
  assign read_subband = pick_subband;
  assign read_half    = pick_half;
  assign read_index   = pick_index;

  // ===========================================================================
  // Ready flags and tail-valid bits
  // ===========================================================================

  // The walk clears the other half at a block's first sample, so a half that
  // gets no new block reads as zero. The second frame bit kept with each half
  // keeps a block written a frame early from being read as the one before.
  always_ff @(posedge clk) begin
    if (block_end) begin
      ready_pair[done_subband][done_frame[0]] <= done_frame[1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      ready      <= '0;
      tail_valid <= '0;
    end else begin
      if (walk_begin) begin
        ready[walk_subband][~walk_block[0]] <= 1'b0;
      end
      if (block_begin) begin
        ready[in_tag.subband][in_tag.frame[0]] <= 1'b0;
      end
      if (block_end) begin
        ready[done_subband][done_frame[0]] <= in_time;
        tail_valid[done_subband]           <= in_time && !done_empty;
      end
    end
  end

  // ===========================================================================
  // Read pipeline and FIFO
  // ===========================================================================

  logic                read_valid  [1:READ_STAGES];
  logic                read_use    [1:READ_STAGES];
  logic                read_negate [1:READ_STAGES];
  logic [BRANCH_W-1:0] read_branch [1:READ_STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= READ_STAGES; stage++) begin
        read_valid[stage] <= 1'b0;
      end
    end else begin
      read_valid[1] <= pick_take;
      for (int stage = 2; stage <= READ_STAGES; stage++) begin
        read_valid[stage] <= read_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    read_use[1]    <= pick_use;
    read_negate[1] <= pick_negate;
    read_branch[1] <= pick_branch;
    for (int stage = 2; stage <= READ_STAGES; stage++) begin
      read_use[stage]    <= read_use[stage-1];
      read_negate[stage] <= read_negate[stage-1];
      read_branch[stage] <= read_branch[stage-1];
    end
  end

  logic signed [TX_SUB_W-1:0] sample_re;
  logic signed [TX_SUB_W-1:0] sample_im;
  logic signed [TX_SUB_W-1:0] stored_re;
  logic signed [TX_SUB_W-1:0] stored_im;

  assign stored_re = read_use[READ_STAGES] ? done_word[TX_SUB_W-1:0] : '0;
  assign stored_im = read_use[READ_STAGES] ? done_word[WORD_W-1:TX_SUB_W] : '0;
  assign sample_re = read_negate[READ_STAGES] ? negate_sub(stored_re) : stored_re;
  assign sample_im = read_negate[READ_STAGES] ? negate_sub(stored_im) : stored_im;

  logic [WORD_W-1:0]     fifo_word   [FIFO_DEPTH];
  logic [BRANCH_W-1:0]   fifo_branch [FIFO_DEPTH];
  logic [FIFO_PTR_W-1:0] fifo_write;
  logic [FIFO_PTR_W-1:0] fifo_read;
  logic [FIFO_PTR_W:0]   fifo_count;
  logic                  fifo_push;
  logic                  fifo_pop;

  assign fifo_push = read_valid[READ_STAGES];
  assign fifo_pop  = (fifo_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_write <= '0;
      fifo_read  <= '0;
      fifo_count <= '0;
      credit     <= '0;
    end else begin
      if (fifo_push) begin
        fifo_write <= fifo_write + 1'b1;
      end
      if (fifo_pop) begin
        fifo_read <= fifo_read + 1'b1;
      end
      fifo_count <= fifo_count + (FIFO_PTR_W + 1)'(fifo_push) - (FIFO_PTR_W + 1)'(fifo_pop);
      credit     <= credit + (FIFO_PTR_W + 1)'(pick_take) - (FIFO_PTR_W + 1)'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_word[fifo_write]   <= {sample_im, sample_re};
      fifo_branch[fifo_write] <= read_branch[READ_STAGES];
    end
  end

  // ===========================================================================
  // Bank output
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      samples_out.valid <= 1'b0;
    end else begin
      samples_out.valid <= fifo_pop;
    end
  end

  always_ff @(posedge clk) begin
    samples_out.re    <= fifo_word[fifo_read][TX_SUB_W-1:0];
    samples_out.im    <= fifo_word[fifo_read][WORD_W-1:TX_SUB_W];
    samples_out.index <= fifo_branch[fifo_read];
    samples_out.first <= (fifo_branch[fifo_read] == '0);
    samples_out.last  <= (fifo_branch[fifo_read] == BRANCH_W'(TX_BANK_BRANCHES - 1));
    samples_out.tag   <= '0;
  end

endmodule
