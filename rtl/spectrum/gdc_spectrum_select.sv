// =============================================================================
// gdc_spectrum_select.sv : spectrum pool, bin window and profile
// =============================================================================

module gdc_spectrum_select
  import gdc_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,
  gdc_stream_if.sink        spectrum_in,
  gdc_spectrum_if.pool      pool,
  gdc_job_if.sink           job_in,
  gdc_access_if.completer   profile,
  gdc_stream_if.source      window
);

  localparam int PROFILE_ADDR_W = $clog2(PROFILES * PROFILE_BINS);
  localparam int PRODUCT_W      = SPEC_W + PROFILE_COEF_W;

  typedef enum logic [1:0] {
    BUFFER_FREE,
    BUFFER_FILLING,
    BUFFER_HELD
  } buffer_state_e;

  // ===========================================================================
  // Spectrum input register
  // ===========================================================================

  logic                      in_valid;
  logic                      in_first;
  logic                      in_last;
  logic [BIN_W-1:0]          in_bin;
  logic signed [SPEC_W-1:0]  in_re;
  logic signed [SPEC_W-1:0]  in_im;
  fwd_tag_t                  in_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= spectrum_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    in_first <= spectrum_in.first;
    in_last  <= spectrum_in.last;
    in_bin   <= spectrum_in.index;
    in_re    <= spectrum_in.re;
    in_im    <= spectrum_in.im;
    in_tag   <= spectrum_in.tag;
  end

  // ===========================================================================
  // Buffer ownership
  // ===========================================================================

  buffer_state_e         buffer_state [SPEC_POOL];
  logic [SPEC_POOL-1:0]  buffer_free;
  logic                  any_free;
  logic [SPEC_BUF_W-1:0] free_buffer;
  logic [SPEC_BUF_W-1:0] fill_buffer;
  logic                  filling;
  logic                  claim;
  logic                  fill_write;
  logic                  fill_done;
  logic [SPEC_BUF_W-1:0] write_buffer;
  logic                  release_now;
  logic [SPEC_BUF_W-1:0] release_buffer;

  always_comb begin
    any_free    = 1'b0;
    free_buffer = '0;
    for (int buffer = SPEC_POOL - 1; buffer >= 0; buffer--) begin
      buffer_free[buffer] = (buffer_state[buffer] == BUFFER_FREE);
      if (buffer_free[buffer]) begin
        any_free    = 1'b1;
        free_buffer = SPEC_BUF_W'(buffer);
      end
    end
  end

  assign claim        = in_valid && in_first && any_free;
  assign fill_write   = claim || (in_valid && !in_first && filling);
  assign fill_done    = fill_write && in_last;
  assign write_buffer = claim ? free_buffer : fill_buffer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int buffer = 0; buffer < SPEC_POOL; buffer++) begin
        buffer_state[buffer] <= BUFFER_FREE;
      end
    end else begin
      for (int buffer = 0; buffer < SPEC_POOL; buffer++) begin
        if (fill_done && (write_buffer == SPEC_BUF_W'(buffer))) begin
          buffer_state[buffer] <= BUFFER_HELD;
        end else if (claim && (free_buffer == SPEC_BUF_W'(buffer))) begin
          buffer_state[buffer] <= BUFFER_FILLING;
        end else if (release_now && (release_buffer == SPEC_BUF_W'(buffer))) begin
          buffer_state[buffer] <= BUFFER_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling <= 1'b0;
    end else if (in_valid && in_first) begin
      filling <= any_free && !in_last;
    end else if (in_valid && in_last) begin
      filling <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (claim) begin
      fill_buffer <= free_buffer;
    end
  end

  // ===========================================================================
  // Pool status
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool.complete      <= 1'b0;
      pool.overrun       <= 1'b0;
      pool.release_valid <= 1'b0;
    end else begin
      pool.complete      <= fill_done;
      pool.overrun       <= in_valid && in_first && !any_free;
      pool.release_valid <= release_now;
    end
  end

  always_ff @(posedge clk) begin
    if (claim) begin
      pool.subband  <= in_tag.subband;
      pool.frame    <= in_tag.frame;
      pool.overload <= in_tag.overload;
    end
    if (fill_done) begin
      pool.buffer <= write_buffer;
    end
    if (in_valid && in_first) begin
      pool.overrun_subband <= in_tag.subband;
    end
    if (release_now) begin
      pool.release_buffer <= release_buffer;
    end
  end

  // ===========================================================================
  // Descriptor queue
  // ===========================================================================

  job_desc_t                 pending;
  logic                      pending_valid;
  job_desc_t                 job;
  logic                      job_valid;
  logic [WINDOW_INDEX_W-1:0] position;
  logic                      job_final;
  logic                      access_waiting;
  logic                      advance;

  // A profile access that waits at the end of a job delays the next job by
  // one clock and takes the free RAM cycle, so back-to-back jobs cannot hold
  // it off
  assign job_in.ready = rst_n && !pending_valid;
  assign job_final    = job_valid && (position == WINDOW_INDEX_W'(PROFILE_BINS - 1));
  assign advance      = pending_valid && (!job_valid || (job_final && !access_waiting));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
    end else if (job_in.valid && job_in.ready) begin
      pending_valid <= 1'b1;
    end else if (advance) begin
      pending_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (job_in.valid && job_in.ready) begin
      pending <= job_in.desc;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
      position  <= '0;
    end else if (advance) begin
      job_valid <= 1'b1;
      position  <= '0;
    end else if (job_final) begin
      job_valid <= 1'b0;
      position  <= '0;
    end else if (job_valid) begin
      position  <= position + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      job <= pending;
    end
  end

  assign release_now    = job_final && job.last_of_spectrum;
  assign release_buffer = job.spectrum;

  // ===========================================================================
  // Window addresses
  // ===========================================================================

  // Input r sits at bin offset + r, with r - 128 for the upper half
  logic [BIN_W-1:0]          read_bin;
  logic [PROFILE_ADDR_W-1:0] profile_address;
  logic                      read_negate;

  assign read_bin        = BIN_W'(job.bin_offset) + BIN_W'($signed(position));
  assign profile_address = {job.profile, ~position[WINDOW_INDEX_W-1], position[WINDOW_INDEX_W-2:0]};
  assign read_negate     = job.bin_offset[0] && job.frame[0];

  // ===========================================================================
  // Spectrum buffers
  // ===========================================================================

  logic [2*SPEC_W-1:0]  buffer_data [SPEC_POOL];
  logic [SPEC_POOL-1:0] buffer_write;
  logic [SPEC_POOL-1:0] buffer_read;

  for (genvar buffer = 0; buffer < SPEC_POOL; buffer++) begin : g_buffer
    assign buffer_write[buffer] = fill_write && (write_buffer == SPEC_BUF_W'(buffer));
    assign buffer_read[buffer]  = job_valid && (job.spectrum == SPEC_BUF_W'(buffer));

    // Tiles of 256x32 fill 75% of their bits, against 31% for 2048x39
    gdc_ram_sp #(
      .DEPTH (SPEC_BINS),
      .WIDTH (2 * SPEC_W),
      .MACRO ("256x32")
    ) u_ram (
      .clk        (clk),
      .enable     (buffer_write[buffer] || buffer_read[buffer]),
      .write      (buffer_write[buffer]),
      .address    (buffer_write[buffer] ? in_bin : read_bin),
      .write_data ({in_im, in_re}),
      .read_data  (buffer_data[buffer])
    );
  end

  // ===========================================================================
  // Profile memory
  // ===========================================================================

  logic [PROFILE_COEF_W-1:0] profile_data;

  // Window reads take priority, so an access waits for a free cycle
  gdc_profile_port u_profile (
    .clk          (clk),
    .rst_n        (rst_n),
    .read_valid   (job_valid),
    .read_address (profile_address),
    .read_data    (profile_data),
    .waiting      (access_waiting),
    .access       (profile)
  );

  // ===========================================================================
  // Read pipeline
  // ===========================================================================

  logic                      read_valid [RAM_READ_LATENCY];
  logic [SPEC_BUF_W-1:0]     read_buffer [RAM_READ_LATENCY];
  logic [WINDOW_INDEX_W-1:0] read_position [RAM_READ_LATENCY];
  logic                      read_flip [RAM_READ_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < RAM_READ_LATENCY; stage++) begin
        read_valid[stage] <= 1'b0;
      end
    end else begin
      read_valid[0] <= job_valid;
      for (int stage = 1; stage < RAM_READ_LATENCY; stage++) begin
        read_valid[stage] <= read_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    read_buffer[0]   <= job.spectrum;
    read_position[0] <= position;
    read_flip[0]     <= read_negate;
    for (int stage = 1; stage < RAM_READ_LATENCY; stage++) begin
      read_buffer[stage]   <= read_buffer[stage-1];
      read_position[stage] <= read_position[stage-1];
      read_flip[stage]     <= read_flip[stage-1];
    end
  end

  // ===========================================================================
  // Profile multiply
  // ===========================================================================

  logic                        product_valid;
  logic [WINDOW_INDEX_W-1:0]   product_position;
  logic                        product_flip;
  logic signed [SPEC_W-1:0]    bin_re;
  logic signed [SPEC_W-1:0]    bin_im;
  logic signed [PRODUCT_W-1:0] product_re;
  logic signed [PRODUCT_W-1:0] product_im;

  assign bin_re = buffer_data[read_buffer[RAM_READ_LATENCY-1]][SPEC_W-1:0];
  assign bin_im = buffer_data[read_buffer[RAM_READ_LATENCY-1]][2*SPEC_W-1:SPEC_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= read_valid[RAM_READ_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    product_position <= read_position[RAM_READ_LATENCY-1];
    product_flip     <= read_flip[RAM_READ_LATENCY-1];
    product_re       <= bin_re * $signed(profile_data);
    product_im       <= bin_im * $signed(profile_data);
  end

  // ===========================================================================
  // Requantize
  // ===========================================================================

  logic                       scaled_valid;
  logic signed [WINDOW_W-1:0] scaled_re;
  logic signed [WINDOW_W-1:0] scaled_im;
  logic [WINDOW_INDEX_W-1:0]  scaled_position;
  logic                       scaled_flip;

  gdc_requantize #(
    .IN_W  (PRODUCT_W),
    .SHIFT (WINDOW_SHIFT),
    .OUT_W (WINDOW_W)
  ) u_scale (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (product_valid),
    .in_re     (product_re),
    .in_im     (product_im),
    .out_valid (scaled_valid),
    .out_re    (scaled_re),
    .out_im    (scaled_im)
  );

  always_ff @(posedge clk) begin
    scaled_position <= product_position;
    scaled_flip     <= product_flip;
  end

  // ===========================================================================
  // Odd shift correction and output
  // ===========================================================================

  localparam logic signed [WINDOW_W-1:0] WINDOW_MIN = {1'b1, {(WINDOW_W - 1){1'b0}}};
  localparam logic signed [WINDOW_W-1:0] WINDOW_MAX = {1'b0, {(WINDOW_W - 1){1'b1}}};

  function automatic logic signed [WINDOW_W-1:0] negate(logic signed [WINDOW_W-1:0] value);
    return (value == WINDOW_MIN) ? WINDOW_MAX : -value;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window.valid <= 1'b0;
    end else begin
      window.valid <= scaled_valid;
    end
  end

  // The job register still holds this job when its first bin leaves
  always_ff @(posedge clk) begin
    window.re    <= scaled_flip ? negate(scaled_re) : scaled_re;
    window.im    <= scaled_flip ? negate(scaled_im) : scaled_im;
    window.index <= scaled_position;
    window.first <= (scaled_position == '0);
    window.last  <= (scaled_position == WINDOW_INDEX_W'(PROFILE_BINS - 1));
    if (scaled_valid && (scaled_position == '0)) begin
      window.tag <= job;
    end
  end

endmodule
