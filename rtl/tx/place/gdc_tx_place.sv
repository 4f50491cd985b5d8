// =============================================================================
// gdc_tx_place.sv : bin placement, accumulation pool and inverse feed
// =============================================================================

module gdc_tx_place
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,
  gdc_stream_if.sink        bins_in,
  gdc_access_if.completer   profile,
  gdc_tx_inverse_if.place   inverse,
  gdc_stream_if.source      spectrum_out
);

  localparam int CHAN_BINS      = TX_JOB_POINTS;
  localparam int CHAN_BIN_IDX_W = $clog2(CHAN_BINS);
  localparam int BANK_DEPTH     = TX_SPEC_BINS / 2;
  localparam int BANK_ADDR_W    = TX_BIN_W - 1;
  localparam int PRODUCT_W      = TX_CHAN_BIN_W + TX_PROFILE_COEF_W;
  localparam int QUEUE_DEPTH    = TX_POOL;
  localparam int QUEUE_PTR_W    = $clog2(QUEUE_DEPTH);

  // Read-modify-write: slot S reads, the sum is written at S + RMW_LATENCY.
  // The latency is odd, so the write meets the bank the read leaves free.
  localparam int RMW_LATENCY = RAM_READ_LATENCY + 4;
  localparam int PIPE_DEPTH  = RMW_LATENCY;

  // The forwarding taps below are those of a latency of 7
  if (RMW_LATENCY != 7) begin : g_bad_latency
    $error("gdc_tx_place: forwarding is built for a read-modify-write latency of 7");
  end

  localparam logic signed [TX_POOL_W-1:0] POOL_MAX = {1'b0, {(TX_POOL_W - 1){1'b1}}};
  localparam logic signed [TX_POOL_W-1:0] POOL_MIN = {1'b1, {(TX_POOL_W - 1){1'b0}}};

  typedef enum logic [1:0] {
    FORWARD_NONE,
    FORWARD_2,
    FORWARD_4,
    FORWARD_6
  } forward_e;

  // One channel bin with its job's placement fields
  typedef struct packed {
    logic                            swap;
    logic [CHAN_BIN_IDX_W-1:0]       bin;
    logic signed [TX_CHAN_BIN_W-1:0] re;
    logic signed [TX_CHAN_BIN_W-1:0] im;
    logic [TX_POOL_BUF_W-1:0]        spectrum;
    logic [BIN_OFFSET_W-1:0]         offset;
    logic [PROFILE_W-1:0]            profile;
    logic                            negate;
  } element_t;

  function automatic logic signed [TX_POOL_W-1:0] negate_pool(logic signed [TX_POOL_W-1:0] value);
    return (value == POOL_MIN) ? POOL_MAX : -value;
  endfunction

  function automatic logic signed [TX_POOL_W-1:0] add_pool(logic signed [TX_POOL_W-1:0] a,
                                                           logic signed [TX_POOL_W-1:0] b);
    logic signed [TX_POOL_W:0] sum;
    logic signed [TX_POOL_W-1:0] result;
    sum = (TX_POOL_W + 1)'(a) + (TX_POOL_W + 1)'(b);
    if (sum[TX_POOL_W] != sum[TX_POOL_W-1]) begin
      result = sum[TX_POOL_W] ? POOL_MIN : POOL_MAX;
    end else begin
      result = sum[TX_POOL_W-1:0];
    end
    return result;
  endfunction

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic                            in_valid;
  logic                            in_first;
  logic                            in_last;
  logic [CHAN_BIN_IDX_W-1:0]       in_bin;
  logic signed [TX_CHAN_BIN_W-1:0] in_re;
  logic signed [TX_CHAN_BIN_W-1:0] in_im;
  logic [TX_POOL_BUF_W-1:0]        in_spectrum;
  logic [BIN_OFFSET_W-1:0]         in_offset;
  logic [PROFILE_W-1:0]            in_profile;
  logic                            in_odd_frame;

  // Placement reads neither the channel nor the frame above its parity
  /* verilator lint_off UNUSEDSIGNAL */
  tx_chan_tag_t                    tag_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tag_word = bins_in.tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= bins_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    in_first     <= bins_in.first;
    in_last      <= bins_in.last;
    in_bin       <= CHAN_BIN_IDX_W'(bins_in.index);
    in_re        <= bins_in.re;
    in_im        <= bins_in.im;
    in_spectrum  <= tag_word.spectrum;
    in_offset    <= tag_word.bin_offset;
    in_profile   <= tag_word.profile;
    in_odd_frame <= tag_word.frame[0];
  end

  // ===========================================================================
  // Job fields and bank phase
  // ===========================================================================

  // Slot S uses bank phase(S). A job whose bin 0 would land on the other bank
  // is taken in swapped pairs (1, 0, 3, 2, ...), so no job boundary ever
  // breaks the alternation and the read and write never meet one bank.
  logic                           phase;
  logic                           taking;
  logic [TX_POOL_BUF_W-1:0]       job_spectrum;
  logic [BIN_OFFSET_W-1:0]        job_offset;
  logic [PROFILE_W-1:0]           job_profile;
  logic                           job_negate;
  logic                           job_swap;
  logic [TX_POOL_BUF_W-1:0]       head_spectrum;
  logic [BIN_OFFSET_W-1:0]        head_offset;
  logic [PROFILE_W-1:0]           head_profile;
  logic                           head_negate;
  logic                           head_swap;
  logic                           head_valid;

  assign head_spectrum = in_first ? in_spectrum : job_spectrum;
  assign head_offset   = in_first ? in_offset : job_offset;
  assign head_profile  = in_first ? in_profile : job_profile;
  assign head_negate   = in_first ? (in_offset[0] && in_odd_frame) : job_negate;
  assign head_swap     = in_first ? (in_offset[0] != phase) : job_swap;
  assign head_valid    = in_valid && (in_first || taking);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase  <= 1'b0;
      taking <= 1'b0;
    end else begin
      phase <= ~phase;
      if (in_valid && in_first) begin
        taking <= !in_last;
      end else if (in_valid && in_last) begin
        taking <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_first) begin
      job_spectrum <= head_spectrum;
      job_offset   <= head_offset;
      job_profile  <= head_profile;
      job_negate   <= head_negate;
      job_swap     <= head_swap;
    end
  end

  // ===========================================================================
  // Pair reorder
  // ===========================================================================

  logic     order_valid [3];
  element_t order       [3];

  assign order_valid[0]    = head_valid;
  assign order[0].swap     = head_swap;
  assign order[0].bin      = in_bin;
  assign order[0].re       = in_re;
  assign order[0].im       = in_im;
  assign order[0].spectrum = head_spectrum;
  assign order[0].offset   = head_offset;
  assign order[0].profile  = head_profile;
  assign order[0].negate   = head_negate;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_valid[1] <= 1'b0;
      order_valid[2] <= 1'b0;
    end else begin
      order_valid[1] <= order_valid[0];
      order_valid[2] <= order_valid[1];
    end
  end

  always_ff @(posedge clk) begin
    order[1] <= order[0];
    order[2] <= order[1];
  end

  logic     pick_odd;
  logic     pick_normal;
  logic     pick_even;
  logic     pick;
  element_t picked;

  assign pick_odd    = order_valid[0] && order[0].swap && order[0].bin[0];
  assign pick_normal = order_valid[1] && !order[1].swap;
  assign pick_even   = order_valid[2] && order[2].swap && !order[2].bin[0];
  assign pick        = pick_odd || pick_normal || pick_even;

  always_comb begin
    if (pick_odd) begin
      picked = order[0];
    end else if (pick_normal) begin
      picked = order[1];
    end else begin
      picked = order[2];
    end
  end

  // ===========================================================================
  // Slot register
  // ===========================================================================

  logic                            slot_valid;
  logic [TX_BIN_W-1:0]             slot_target;
  logic [TX_POOL_BUF_W-1:0]        slot_spectrum;
  logic [TX_PROFILE_INDEX_W-1:0]   slot_profile_address;
  logic signed [TX_CHAN_BIN_W-1:0] slot_re;
  logic signed [TX_CHAN_BIN_W-1:0] slot_im;
  logic                            slot_negate;
  logic                            slot_last;

  // Bin r stands for offset r - 128 above 63, its 7-bit signed value
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
    end else begin
      slot_valid <= pick;
    end
  end

  always_ff @(posedge clk) begin
    slot_target          <= TX_BIN_W'(picked.offset) + TX_BIN_W'($signed(picked.bin));
    slot_spectrum        <= picked.spectrum;
    slot_profile_address <= {picked.profile, ~picked.bin[CHAN_BIN_IDX_W-1],
                             picked.bin[CHAN_BIN_IDX_W-2:0]};
    slot_re              <= picked.re;
    slot_im              <= picked.im;
    slot_negate          <= picked.negate;
    slot_last            <= picked.swap ? (picked.bin == CHAN_BIN_IDX_W'(CHAN_BINS - 2))
                                        : (picked.bin == CHAN_BIN_IDX_W'(CHAN_BINS - 1));
  end

  // ===========================================================================
  // Accumulation pipeline
  // ===========================================================================

  // Stage k holds the slot of k clocks ago. Stage RMW_LATENCY writes.
  logic                            pipe_valid    [1:PIPE_DEPTH];
  logic [TX_BIN_W-1:0]             pipe_target   [1:PIPE_DEPTH];
  logic [TX_POOL_BUF_W-1:0]        pipe_spectrum [1:PIPE_DEPTH];
  logic                            pipe_last     [1:PIPE_DEPTH];
  logic                            pipe_touched  [1:PIPE_DEPTH];
  forward_e                        pipe_forward  [1:PIPE_DEPTH];
  logic                            pipe_negate   [1:PIPE_DEPTH];
  logic signed [TX_CHAN_BIN_W-1:0] pipe_re       [1:RAM_READ_LATENCY];
  logic signed [TX_CHAN_BIN_W-1:0] pipe_im       [1:RAM_READ_LATENCY];

  logic [TX_POOL-1:0][TX_SPEC_BINS-1:0] marks;
  logic                                 slot_touched;
  forward_e                             slot_forward;

  assign slot_touched = marks[slot_spectrum][slot_target];

  // Only a slot of the same bank, two, four or six clocks older, can still
  // hold the bin in flight
  always_comb begin
    slot_forward = FORWARD_NONE;
    if (pipe_valid[6] && (pipe_target[6] == slot_target) && (pipe_spectrum[6] == slot_spectrum)) begin
      slot_forward = FORWARD_6;
    end
    if (pipe_valid[4] && (pipe_target[4] == slot_target) && (pipe_spectrum[4] == slot_spectrum)) begin
      slot_forward = FORWARD_4;
    end
    if (pipe_valid[2] && (pipe_target[2] == slot_target) && (pipe_spectrum[2] == slot_spectrum)) begin
      slot_forward = FORWARD_2;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= PIPE_DEPTH; stage++) begin
        pipe_valid[stage] <= 1'b0;
      end
    end else begin
      pipe_valid[1] <= slot_valid;
      for (int stage = 2; stage <= PIPE_DEPTH; stage++) begin
        pipe_valid[stage] <= pipe_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    pipe_target[1]   <= slot_target;
    pipe_spectrum[1] <= slot_spectrum;
    pipe_last[1]     <= slot_last;
    pipe_touched[1]  <= slot_touched;
    pipe_forward[1]  <= slot_forward;
    pipe_negate[1]   <= slot_negate;
    pipe_re[1]       <= slot_re;
    pipe_im[1]       <= slot_im;
    for (int stage = 2; stage <= PIPE_DEPTH; stage++) begin
      pipe_target[stage]   <= pipe_target[stage-1];
      pipe_spectrum[stage] <= pipe_spectrum[stage-1];
      pipe_last[stage]     <= pipe_last[stage-1];
      pipe_touched[stage]  <= pipe_touched[stage-1];
      pipe_forward[stage]  <= pipe_forward[stage-1];
      pipe_negate[stage]   <= pipe_negate[stage-1];
    end
    for (int stage = 2; stage <= RAM_READ_LATENCY; stage++) begin
      pipe_re[stage] <= pipe_re[stage-1];
      pipe_im[stage] <= pipe_im[stage-1];
    end
  end

  // ===========================================================================
  // Pool banks
  // ===========================================================================

  localparam int READ_AT  = RAM_READ_LATENCY;
  localparam int WRITE_AT = RMW_LATENCY;

  logic                        reader_active;
  logic [TX_BIN_W-1:0]         reader_bin;
  logic [TX_POOL_BUF_W-1:0]    reader_spectrum;
  logic                        reader_empty;
  logic signed [TX_POOL_W-1:0] sum_re;
  logic signed [TX_POOL_W-1:0] sum_im;
  logic [2*TX_POOL_W-1:0]      bank_data [TX_POOL][2];
  logic                        write_slot;
  logic                        reader_uses;

  assign write_slot  = pipe_valid[WRITE_AT];
  assign reader_uses = reader_active && !reader_empty;

  for (genvar buffer = 0; buffer < TX_POOL; buffer++) begin : g_spectrum
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic                   accumulate_read;
      logic                   accumulate_write;
      logic                   inverse_read;
      logic [BANK_ADDR_W-1:0] address;

      assign accumulate_read  = slot_valid && (slot_spectrum == TX_POOL_BUF_W'(buffer))
                             && (slot_target[0] == 1'(bank));
      assign accumulate_write = write_slot && (pipe_spectrum[WRITE_AT] == TX_POOL_BUF_W'(buffer))
                             && (pipe_target[WRITE_AT][0] == 1'(bank));
      assign inverse_read     = reader_uses && (reader_spectrum == TX_POOL_BUF_W'(buffer))
                             && (reader_bin[0] == 1'(bank));

      always_comb begin
        if (accumulate_write) begin
          address = pipe_target[WRITE_AT][TX_BIN_W-1:1];
        end else if (accumulate_read) begin
          address = slot_target[TX_BIN_W-1:1];
        end else begin
          address = reader_bin[TX_BIN_W-1:1];
        end
      end

      gdc_ram_sp #(
        .DEPTH (BANK_DEPTH),
        .WIDTH (2 * TX_POOL_W),
        .MACRO ("256x32")
      ) u_ram (
        .clk        (clk),
        .enable     (accumulate_read || accumulate_write || inverse_read),
        .write      (accumulate_write),
        .address    (address),
        .write_data ({sum_im, sum_re}),
        .read_data  (bank_data[buffer][bank])
      );
    end
  end

  // ===========================================================================
  // Profile memory and access port
  // ===========================================================================

  logic [TX_PROFILE_COEF_W-1:0] profile_data;
  logic                         unused_waiting;

  // Slots take priority, so an access waits for a clock without one. The
  // coefficient returns sign-extended to the data width.
  gdc_profile_port #(
    .DEPTH       (PROFILES * CHAN_BINS),
    .WIDTH       (TX_PROFILE_COEF_W),
    .SIGNED_READ (1'b1)
  ) u_profile (
    .clk          (clk),
    .rst_n        (rst_n),
    .read_valid   (slot_valid),
    .read_address (slot_profile_address),
    .read_data    (profile_data),
    .waiting      (unused_waiting),
    .access       (profile)
  );

  // ===========================================================================
  // Profile multiply, requantize and odd shift
  // ===========================================================================

  logic signed [PRODUCT_W-1:0] product_re;
  logic signed [PRODUCT_W-1:0] product_im;
  logic [2*TX_POOL_W-1:0]      old_word [READ_AT+1:WRITE_AT-1];
  logic                        scaled_valid;
  logic signed [TX_POOL_W-1:0] scaled_re;
  logic signed [TX_POOL_W-1:0] scaled_im;
  logic signed [TX_POOL_W-1:0] term_re;
  logic signed [TX_POOL_W-1:0] term_im;

  always_ff @(posedge clk) begin
    product_re          <= pipe_re[READ_AT] * $signed(profile_data);
    product_im          <= pipe_im[READ_AT] * $signed(profile_data);
    old_word[READ_AT+1] <= bank_data[pipe_spectrum[READ_AT]][pipe_target[READ_AT][0]];
    for (int stage = READ_AT + 2; stage < WRITE_AT; stage++) begin
      old_word[stage] <= old_word[stage-1];
    end
  end

  gdc_requantize #(
    .IN_W  (PRODUCT_W),
    .SHIFT (TX_PLACE_SHIFT),
    .OUT_W (TX_POOL_W)
  ) u_scale (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (pipe_valid[READ_AT+1]),
    .in_re     (product_re),
    .in_im     (product_im),
    .out_valid (scaled_valid),
    .out_re    (scaled_re),
    .out_im    (scaled_im)
  );

  always_ff @(posedge clk) begin
    if (scaled_valid) begin
      term_re <= pipe_negate[READ_AT+2] ? negate_pool(scaled_re) : scaled_re;
      term_im <= pipe_negate[READ_AT+2] ? negate_pool(scaled_im) : scaled_im;
    end
  end

  // ===========================================================================
  // Add with forwarding
  // ===========================================================================

  // sum_history[k] is the sum of the slot k + 1 clocks older than the slot
  // being added
  logic [2*TX_POOL_W-1:0]      sum_history [1:5];
  logic [2*TX_POOL_W-1:0]      old_value;
  logic signed [TX_POOL_W-1:0] old_re;
  logic signed [TX_POOL_W-1:0] old_im;

  always_comb begin
    case (pipe_forward[WRITE_AT-1])
      FORWARD_2: old_value = sum_history[1];
      FORWARD_4: old_value = sum_history[3];
      FORWARD_6: old_value = sum_history[5];
      default:   old_value = pipe_touched[WRITE_AT-1] ? old_word[WRITE_AT-1] : '0;
    endcase
  end

  assign old_re = old_value[TX_POOL_W-1:0];
  assign old_im = old_value[2*TX_POOL_W-1:TX_POOL_W];

  always_ff @(posedge clk) begin
    sum_re         <= add_pool(old_re, term_re);
    sum_im         <= add_pool(old_im, term_im);
    sum_history[1] <= {sum_im, sum_re};
    for (int stage = 2; stage <= 5; stage++) begin
      sum_history[stage] <= sum_history[stage-1];
    end
  end

  // ===========================================================================
  // Jobs accumulated per spectrum
  // ===========================================================================

  logic [JOB_LIST_W-1:0]    accumulated [TX_POOL];
  logic                     release_now;
  logic [TX_POOL_BUF_W-1:0] release_buffer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int buffer = 0; buffer < TX_POOL; buffer++) begin
        accumulated[buffer] <= '0;
      end
    end else begin
      for (int buffer = 0; buffer < TX_POOL; buffer++) begin
        if (release_now && (release_buffer == TX_POOL_BUF_W'(buffer))) begin
          accumulated[buffer] <= '0;
        end else if (write_slot && pipe_last[WRITE_AT]
                     && (pipe_spectrum[WRITE_AT] == TX_POOL_BUF_W'(buffer))) begin
          accumulated[buffer] <= accumulated[buffer] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // First-touch marks
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marks <= '0;
    end else begin
      if (release_now) begin
        marks[release_buffer] <= '0;
      end
      if (slot_valid) begin
        marks[slot_spectrum][slot_target] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Inverse job queue
  // ===========================================================================

  tx_inverse_desc_t       queue_desc [QUEUE_DEPTH];
  logic [JOB_LIST_W-1:0]  queue_jobs [QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_write;
  logic [QUEUE_PTR_W-1:0] queue_read;
  logic [QUEUE_PTR_W:0]   queue_count;
  logic                   queue_push;
  logic                   queue_pop;
  tx_inverse_desc_t       head_desc;
  logic                   head_ready;

  assign inverse.ready = rst_n && (queue_count != (QUEUE_PTR_W + 1)'(QUEUE_DEPTH));
  assign queue_push    = inverse.valid && inverse.ready;
  assign head_desc     = queue_desc[queue_read];
  assign head_ready    = head_desc.empty || (accumulated[head_desc.spectrum] >= queue_jobs[queue_read]);
  assign queue_pop     = (queue_count != '0) && !reader_active && head_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_read  <= '0;
      queue_count <= '0;
    end else begin
      if (queue_push) begin
        queue_write <= queue_write + 1'b1;
      end
      if (queue_pop) begin
        queue_read <= queue_read + 1'b1;
      end
      queue_count <= queue_count + (QUEUE_PTR_W + 1)'(queue_push) - (QUEUE_PTR_W + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_desc[queue_write] <= inverse.desc;
      queue_jobs[queue_write] <= inverse.jobs;
    end
  end

  // ===========================================================================
  // Inverse reader
  // ===========================================================================

  tx_block_tag_t reader_tag;
  logic          reader_touched;

  assign reader_touched = marks[reader_spectrum][reader_bin];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reader_active <= 1'b0;
      reader_bin    <= '0;
    end else if (queue_pop) begin
      reader_active <= 1'b1;
      reader_bin    <= '0;
    end else if (reader_active) begin
      reader_active <= (reader_bin != TX_BIN_W'(TX_SPEC_BINS - 1));
      reader_bin    <= reader_bin + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      reader_spectrum    <= head_desc.spectrum;
      reader_empty       <= head_desc.empty;
      reader_tag.subband <= head_desc.subband;
      reader_tag.frame   <= head_desc.frame;
      reader_tag.empty   <= head_desc.empty;
    end
  end

  logic                     feed_valid    [1:RAM_READ_LATENCY];
  logic [TX_BIN_W-1:0]      feed_bin      [1:RAM_READ_LATENCY];
  logic                     feed_touched  [1:RAM_READ_LATENCY];
  logic [TX_POOL_BUF_W-1:0] feed_spectrum [1:RAM_READ_LATENCY];
  logic                     feed_empty    [1:RAM_READ_LATENCY];
  tx_block_tag_t            feed_tag      [1:RAM_READ_LATENCY];
  logic [2*TX_POOL_W-1:0]   feed_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= RAM_READ_LATENCY; stage++) begin
        feed_valid[stage] <= 1'b0;
      end
    end else begin
      feed_valid[1] <= reader_active;
      for (int stage = 2; stage <= RAM_READ_LATENCY; stage++) begin
        feed_valid[stage] <= feed_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    feed_bin[1]      <= reader_bin;
    feed_touched[1]  <= reader_touched && !reader_empty;
    feed_spectrum[1] <= reader_spectrum;
    feed_empty[1]    <= reader_empty;
    feed_tag[1]      <= reader_tag;
    for (int stage = 2; stage <= RAM_READ_LATENCY; stage++) begin
      feed_bin[stage]      <= feed_bin[stage-1];
      feed_touched[stage]  <= feed_touched[stage-1];
      feed_spectrum[stage] <= feed_spectrum[stage-1];
      feed_empty[stage]    <= feed_empty[stage-1];
      feed_tag[stage]      <= feed_tag[stage-1];
    end
  end

  assign feed_word = bank_data[feed_spectrum[RAM_READ_LATENCY]][feed_bin[RAM_READ_LATENCY][0]];

  // ===========================================================================
  // Spectrum output and release
  // ===========================================================================

  localparam int FEED = RAM_READ_LATENCY;

  assign release_now    = feed_valid[FEED] && !feed_empty[FEED]
                       && (feed_bin[FEED] == TX_BIN_W'(TX_SPEC_BINS - 1));
  assign release_buffer = feed_spectrum[FEED];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spectrum_out.valid    <= 1'b0;
      inverse.release_valid <= 1'b0;
    end else begin
      spectrum_out.valid    <= feed_valid[FEED];
      inverse.release_valid <= release_now;
    end
  end

  always_ff @(posedge clk) begin
    spectrum_out.re          <= feed_touched[FEED] ? feed_word[TX_POOL_W-1:0] : '0;
    spectrum_out.im          <= feed_touched[FEED] ? feed_word[2*TX_POOL_W-1:TX_POOL_W] : '0;
    spectrum_out.index       <= feed_bin[FEED];
    spectrum_out.first       <= (feed_bin[FEED] == '0);
    spectrum_out.last        <= (feed_bin[FEED] == TX_BIN_W'(TX_SPEC_BINS - 1));
    spectrum_out.tag         <= feed_tag[FEED];
    inverse.release_spectrum <= release_buffer;
  end

endmodule
