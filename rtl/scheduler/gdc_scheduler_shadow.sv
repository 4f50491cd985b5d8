// =============================================================================
// gdc_scheduler_shadow.sv : shadow channel table and CHAN access
// =============================================================================

module gdc_scheduler_shadow
  import gdc_pkg::*;
#(
  parameter type ENTRY_T   = chan_entry_t,
  parameter bit  TX_LAYOUT = 1'b0
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 commit_pending,
  gdc_access_if.completer      chan_access,
  output logic                 clear_done,
  input  logic                 build_read,
  input  logic [CHANNEL_W-1:0] build_channel,
  output logic                 build_grant,
  output ENTRY_T               build_entry
);

  // ===========================================================================
  // Word layout
  // ===========================================================================

  // Stored words are slices of the entry, most significant first. The
  // transmit layout moves the profile into word 0 and holds the gain in word 1.
  localparam int WORD0_W = 1 + $bits(mod_e) + SUBBAND_FIELD_W + BIN_OFFSET_W
                         + (TX_LAYOUT ? PROFILE_W : 0);
  localparam int WORD2_W = RATE_STEP_W;
  localparam int WORD1_W = $bits(ENTRY_T) - WORD0_W - WORD2_W;
  localparam int WORD_SELECT_W = $clog2(CHAN_WORD_STRIDE);

  localparam int ENABLE_LSB     = 0;
  localparam int MOD_LSB        = 4;
  localparam int SUBBAND_LSB    = 8;
  localparam int BIN_OFFSET_LSB = 16;
  localparam int FINE_FREQ_LSB  = 0;
  localparam int PROFILE_LSB    = 16;
  localparam int HALFBANDS_LSB  = 20;
  localparam int RATE_STEP_LSB  = 0;
  localparam int TX_PROFILE_LSB = 28;
  localparam int TX_GAIN_LSB    = 16;

  logic [WORD0_W-1:0]   word0_packed;
  logic [WORD1_W-1:0]   word1_packed;
  logic [31:0]          loaded_word [CHAN_WORD_STRIDE];

  typedef enum logic [1:0] {
    ACCESS_IDLE,
    ACCESS_READ,
    ACCESS_DONE
  } access_state_e;


  // ===========================================================================
  // Clearing walk
  // ===========================================================================

  // Every entry is written disabled after reset, and CHAN access waits for it
  logic                 clear_active;
  logic [CHANNEL_W-1:0] clear_channel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_active  <= 1'b1;
      clear_channel <= '0;
    end else if (clear_active) begin
      clear_channel <= clear_channel + 1'b1;
      if (clear_channel == CHANNEL_W'(CHANNELS - 1)) begin
        clear_active <= 1'b0;
      end
    end
  end

  assign clear_done = !clear_active;

  // ===========================================================================
  // CHAN access
  // ===========================================================================

  access_state_e                 access_state;
  logic [31:0]                   access_index;
  logic [CHANNEL_W-1:0]          access_channel;
  logic [WORD_SELECT_W-1:0]      access_word;
  logic                          access_in_range;
  logic                          access_start;
  logic                          access_write;
  logic                          access_read;
  logic [RAM_READ_LATENCY-1:0]   read_wait;
  logic [WORD_SELECT_W-1:0]      read_word;

  assign access_index    = 32'(chan_access.index);
  assign access_channel  = access_index[WORD_SELECT_W +: CHANNEL_W];
  assign access_word     = access_index[WORD_SELECT_W-1:0];
  assign access_in_range = ((access_index >> (WORD_SELECT_W + CHANNEL_W)) == '0)
                        && (access_word < WORD_SELECT_W'(CHAN_WORDS));

  assign access_start = (access_state == ACCESS_IDLE) && chan_access.req && !chan_access.done
                     && !clear_active;
  assign access_write = access_start && access_in_range && chan_access.write && !commit_pending;
  assign access_read  = access_start && access_in_range && !chan_access.write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_state      <= ACCESS_IDLE;
      read_wait         <= '0;
      read_word         <= '0;
      chan_access.done  <= 1'b0;
      chan_access.error <= 1'b0;
      chan_access.rdata <= '0;
    end else begin
      chan_access.done <= 1'b0;
      read_wait        <= {read_wait[RAM_READ_LATENCY-2:0], access_read};

      case (access_state)
        ACCESS_IDLE: begin
          if (access_read) begin
            access_state <= ACCESS_READ;
            read_word    <= access_word;
          end else if (access_start) begin
            access_state      <= ACCESS_DONE;
            chan_access.done  <= 1'b1;
            chan_access.error <= !access_write;
            chan_access.rdata <= '0;
          end
        end

        ACCESS_READ: begin
          if (read_wait[RAM_READ_LATENCY-1]) begin
            access_state      <= ACCESS_DONE;
            chan_access.done  <= 1'b1;
            chan_access.error <= 1'b0;
            chan_access.rdata <= loaded_word[read_word];
          end
        end

        default: begin
          access_state <= ACCESS_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Word memories
  // ===========================================================================

  logic                 ram_enable;
  logic [CHANNEL_W-1:0] ram_address;
  logic [2:0]           ram_write;
  logic [WORD0_W-1:0]   word0_write;
  logic [WORD1_W-1:0]   word1_write;
  logic [WORD2_W-1:0]   word2_write;
  logic [WORD0_W-1:0]   word0_read;
  logic [WORD1_W-1:0]   word1_read;
  logic [WORD2_W-1:0]   word2_read;

  // Register words to and from the stored slices
  if (TX_LAYOUT) begin : g_tx_layout
    localparam int ENTRY_GAIN_W = WORD1_W - FINE_FREQ_W;

    assign word0_packed = {chan_access.wdata[ENABLE_LSB],
                           chan_access.wdata[MOD_LSB +: $bits(mod_e)],
                           chan_access.wdata[SUBBAND_LSB +: SUBBAND_FIELD_W],
                           chan_access.wdata[BIN_OFFSET_LSB +: BIN_OFFSET_W],
                           chan_access.wdata[TX_PROFILE_LSB +: PROFILE_W]};
    assign word1_packed = {chan_access.wdata[FINE_FREQ_LSB +: FINE_FREQ_W],
                           chan_access.wdata[TX_GAIN_LSB +: ENTRY_GAIN_W]};

    always_comb begin
      for (int word = 0; word < CHAN_WORD_STRIDE; word++) begin
        loaded_word[word] = '0;
      end
      {loaded_word[0][ENABLE_LSB],
       loaded_word[0][MOD_LSB +: $bits(mod_e)],
       loaded_word[0][SUBBAND_LSB +: SUBBAND_FIELD_W],
       loaded_word[0][BIN_OFFSET_LSB +: BIN_OFFSET_W],
       loaded_word[0][TX_PROFILE_LSB +: PROFILE_W]} = word0_read;
      {loaded_word[1][FINE_FREQ_LSB +: FINE_FREQ_W],
       loaded_word[1][TX_GAIN_LSB +: ENTRY_GAIN_W]} = word1_read;
      loaded_word[2][RATE_STEP_LSB +: RATE_STEP_W] = word2_read;
    end
  end else begin : g_rx_layout
    assign word0_packed = {chan_access.wdata[ENABLE_LSB],
                           chan_access.wdata[MOD_LSB +: $bits(mod_e)],
                           chan_access.wdata[SUBBAND_LSB +: SUBBAND_FIELD_W],
                           chan_access.wdata[BIN_OFFSET_LSB +: BIN_OFFSET_W]};
    assign word1_packed = {chan_access.wdata[FINE_FREQ_LSB +: FINE_FREQ_W],
                           chan_access.wdata[PROFILE_LSB +: PROFILE_W],
                           chan_access.wdata[HALFBANDS_LSB +: HALFBANDS_W]};

    always_comb begin
      for (int word = 0; word < CHAN_WORD_STRIDE; word++) begin
        loaded_word[word] = '0;
      end
      {loaded_word[0][ENABLE_LSB],
       loaded_word[0][MOD_LSB +: $bits(mod_e)],
       loaded_word[0][SUBBAND_LSB +: SUBBAND_FIELD_W],
       loaded_word[0][BIN_OFFSET_LSB +: BIN_OFFSET_W]} = word0_read;
      {loaded_word[1][FINE_FREQ_LSB +: FINE_FREQ_W],
       loaded_word[1][PROFILE_LSB +: PROFILE_W],
       loaded_word[1][HALFBANDS_LSB +: HALFBANDS_W]} = word1_read;
      loaded_word[2][RATE_STEP_LSB +: RATE_STEP_W] = word2_read;
    end
  end

  // A register access takes the memories ahead of the plan builder
  assign build_grant = build_read && !clear_active && !access_start;

  always_comb begin
    ram_write   = '0;
    word0_write = '0;
    word1_write = '0;
    word2_write = '0;
    if (clear_active) begin
      ram_enable  = 1'b1;
      ram_address = clear_channel;
      ram_write   = 3'b111;
    end else if (access_start) begin
      ram_enable  = access_write || access_read;
      ram_address = access_channel;
      if (access_write) begin
        ram_write[access_word] = 1'b1;
      end
      word0_write = word0_packed;
      word1_write = word1_packed;
      word2_write = chan_access.wdata[RATE_STEP_LSB +: RATE_STEP_W];
    end else begin
      ram_enable  = build_grant;
      ram_address = build_channel;
    end
  end

  gdc_ram_sp #(
    .DEPTH (CHANNELS),
    .WIDTH (WORD0_W),
    .MACRO ("2048x39")
  ) u_word0 (
    .clk        (clk),
    .enable     (ram_enable && (ram_write[0] || ram_write == '0)),
    .write      (ram_write[0]),
    .address    (ram_address),
    .write_data (word0_write),
    .read_data  (word0_read)
  );

  gdc_ram_sp #(
    .DEPTH (CHANNELS),
    .WIDTH (WORD1_W),
    .MACRO ("2048x39")
  ) u_word1 (
    .clk        (clk),
    .enable     (ram_enable && (ram_write[1] || ram_write == '0)),
    .write      (ram_write[1]),
    .address    (ram_address),
    .write_data (word1_write),
    .read_data  (word1_read)
  );

  gdc_ram_sp #(
    .DEPTH (CHANNELS),
    .WIDTH (WORD2_W),
    .MACRO ("2048x39")
  ) u_word2 (
    .clk        (clk),
    .enable     (ram_enable && (ram_write[2] || ram_write == '0)),
    .write      (ram_write[2]),
    .address    (ram_address),
    .write_data (word2_write),
    .read_data  (word2_read)
  );

  assign build_entry = ENTRY_T'({word0_read, word1_read, word2_read});

endmodule
