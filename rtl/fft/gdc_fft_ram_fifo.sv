// =============================================================================
// gdc_fft_ram_fifo.sv : FIFO in single-port RAM with paired words
// =============================================================================

module gdc_fft_ram_fifo #(
  parameter int    DEPTH         = 512,
  parameter int    WIDTH         = 52,
  parameter string MACRO         = "2048x39",
  parameter int    SELECT_COPIES = 1
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             push,
  input  logic [WIDTH-1:0] push_data,
  input  logic             drop,
  output logic             odd,
  input  logic             pop,
  output logic             head_valid,
  output logic [WIDTH-1:0] head_data
);

  import gdc_pkg::*;

  localparam int WORDS          = DEPTH / 2;
  localparam int WORD_W         = 2 * WIDTH;
  localparam int ADDRESS_W      = $clog2(WORDS);
  localparam int WORD_COUNT_W   = $clog2(WORDS + 1);
  localparam int PREFETCH_WORDS = 4;
  localparam int RESERVED_W     = $clog2(PREFETCH_WORDS + 1);

  logic                      half_valid;
  logic [WIDTH-1:0]          half_data;
  logic                      pending_valid;
  logic [WORD_W-1:0]         pending_data;
  logic                      read_slot;
  logic                      do_write;
  logic                      do_read;
  logic [ADDRESS_W-1:0]      write_address;
  logic [ADDRESS_W-1:0]      read_address;
  logic [WORD_COUNT_W-1:0]   ram_words;
  logic [RESERVED_W-1:0]     reserved;
  logic [RAM_READ_LATENCY-1:0] read_issued;
  logic [WORD_W-1:0]         read_data;
  logic                      word_valid;
  logic [WORD_W-1:0]         word_data;
  logic                      word_pop;
  logic                      upper_half;

  // ===========================================================================
  // Pair assembly
  // ===========================================================================

  // Words hold pairs of entries. A drop discards an open pair's lower entry,
  // which the stage counts as stale, so that a stray point cannot leave the
  // last entry of a later transform waiting for a partner.
  logic pair_closed;
  logic dropped;

  assign odd         = half_valid;
  assign dropped     = drop && half_valid;
  assign pair_closed = push && half_valid && !drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_valid    <= 1'b0;
      pending_valid <= 1'b0;
    end else begin
      if (dropped) begin
        half_valid <= push;
      end else if (push) begin
        half_valid <= !half_valid;
      end
      if (pair_closed) begin
        pending_valid <= 1'b1;
      end else if (do_write) begin
        pending_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push && (!half_valid || dropped)) begin
      half_data <= push_data;
    end
    if (pair_closed) begin
      pending_data <= {push_data, half_data};
    end
  end

  // ===========================================================================
  // Port schedule
  // ===========================================================================

  // Writes and reads take alternate clocks, so each side gets one word (two
  // entries) every second clock, which sustains one push and one pop per clock.
  assign do_write = !read_slot && pending_valid;
  assign do_read  = read_slot && (ram_words != '0) && (reserved < RESERVED_W'(PREFETCH_WORDS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_slot     <= 1'b0;
      write_address <= '0;
      read_address  <= '0;
      ram_words     <= '0;
      reserved      <= '0;
      read_issued   <= '0;
    end else begin
      read_slot <= !read_slot;
      if (do_write) begin
        write_address <= write_address + 1'b1;
      end
      if (do_read) begin
        read_address <= read_address + 1'b1;
      end
      ram_words   <= ram_words + WORD_COUNT_W'(do_write) - WORD_COUNT_W'(do_read);
      reserved    <= reserved + RESERVED_W'(do_read) - RESERVED_W'(word_pop);
      read_issued <= {read_issued[RAM_READ_LATENCY-2:0], do_read};
    end
  end

  gdc_ram_sp #(
    .DEPTH (WORDS),
    .WIDTH (WORD_W),
    .MACRO (MACRO)
  ) u_ram (
    .clk        (clk),
    .enable     (do_write || do_read),
    .write      (do_write),
    .address    (do_write ? write_address : read_address),
    .write_data (pending_data),
    .read_data  (read_data)
  );

  // ===========================================================================
  // Prefetch and head
  // ===========================================================================

  gdc_fft_fifo #(
    .DEPTH (PREFETCH_WORDS),
    .WIDTH (WORD_W)
  ) u_prefetch (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (read_issued[RAM_READ_LATENCY-1]),
    .push_data  (read_data),
    .pop        (word_pop),
    .head_valid (word_valid),
    .head_data  (word_data)
  );

  assign word_pop   = pop && upper_half;
  assign head_valid = word_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upper_half <= 1'b0;
    end else if (pop) begin
      upper_half <= !upper_half;
    end
  end

  // With SELECT_COPIES above 1 the half select is held once for each part of
  // the head, in kept registers that synthesis must not merge, because one
  // select for the whole head missed the clock on its fan-out
  if (SELECT_COPIES > 1) begin : g_select_copies
    localparam int PART = (WIDTH + SELECT_COPIES - 1) / SELECT_COPIES;

    (* keep *) logic upper_copy [SELECT_COPIES];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        upper_copy <= '{default: 1'b0};
      end else if (pop) begin
        upper_copy <= '{default: !upper_half};
      end
    end

    always_comb begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        head_data[bit_index] = upper_copy[bit_index / PART] ? word_data[WIDTH + bit_index]
                                                            : word_data[bit_index];
      end
    end
  end else begin : g_select
    assign head_data = upper_half ? word_data[WORD_W-1:WIDTH] : word_data[WIDTH-1:0];
  end

endmodule
