// =============================================================================
// gdc_scheduler_context.sv : per-channel context memory
// =============================================================================

module gdc_scheduler_context
  import gdc_pkg::*;
#(
  parameter int BEATS      = 8,
  parameter bit LOAD_FIRST = 1'b0
) (
  input  logic                  clk,
  input  logic                  rst_n,
  gdc_ctx_if.manager            ctx,

  // Side read of beat 0, taken only in a cycle the engines leave free
  input  logic                  side_read,
  input  logic [CHANNEL_W-1:0]  side_channel,
  output logic                  side_grant,
  output logic                  side_valid,
  output logic [CTX_BEAT_W-1:0] side_data,

  output logic                  store_written,
  output logic [CHANNEL_W-1:0]  store_written_channel
);

  localparam int DEPTH     = CHANNELS * BEATS;
  localparam int ADDRESS_W = $clog2(DEPTH);
  localparam int BEAT_W    = (BEATS > 1) ? $clog2(BEATS) : 1;

  // Banks of two macro rows
  localparam int BANK_DEPTH     = 4096;
  localparam int BANKS          = (DEPTH + BANK_DEPTH - 1) / BANK_DEPTH;
  localparam int BANK_W         = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int BANK_ADDRESS_W = $clog2(BANK_DEPTH);
  localparam int READ_LATENCY   = RAM_READ_LATENCY + 1;

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_BASE,
    LOAD_READ
  } load_state_e;

  // ===========================================================================
  // Store pipeline
  // ===========================================================================

  // Stores take the memory ahead of loads, and a load fills the cycles that
  // stores leave. With LOAD_FIRST the store port stalls instead while a load
  // is waiting or running, because the conditioning unit needs its context
  // within a fixed time of the job start and stores only have to finish
  // before the channel's next job.
  load_state_e            load_state;
  logic                   load_waiting;
  logic                   store_accept;
  logic                   ready;
  logic                   store_base_valid;
  logic [ADDRESS_W-1:0]   store_base;
  logic [BEAT_W-1:0]      store_beat;
  logic [CHANNEL_W-1:0]   store_base_channel;
  logic [CTX_BEAT_W-1:0]  store_base_data;
  logic                   store_valid;
  logic [ADDRESS_W-1:0]   store_address;
  logic [CHANNEL_W-1:0]   store_channel;
  logic [CTX_BEAT_W-1:0]  store_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= 1'b1;
    end
  end

  assign store_accept    = ready && !(LOAD_FIRST && (load_waiting || (load_state != LOAD_IDLE)));
  assign ctx.store_ready = store_accept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_base_valid <= 1'b0;
      store_valid      <= 1'b0;
    end else begin
      store_base_valid <= ctx.store_valid && store_accept;
      store_valid      <= store_base_valid;
    end
  end

  always_ff @(posedge clk) begin
    store_base         <= ADDRESS_W'(ctx.store_channel) * ADDRESS_W'(BEATS);
    store_beat         <= BEAT_W'(ctx.store_index);
    store_base_channel <= ctx.store_channel;
    store_base_data    <= ctx.store_data;
    store_address      <= store_base + ADDRESS_W'(store_beat);
    store_channel      <= store_base_channel;
    store_data         <= store_base_data;
  end

  assign store_written         = store_valid;
  assign store_written_channel = store_channel;

  // ===========================================================================
  // Loads
  // ===========================================================================

  logic [CHANNEL_W-1:0]   load_waiting_channel;
  logic [CHANNEL_W-1:0]   load_channel;
  logic [ADDRESS_W-1:0]   load_address;
  logic [BEAT_W-1:0]      load_beat;
  logic                   load_read;

  assign load_read = (load_state == LOAD_READ) && !store_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_state           <= LOAD_IDLE;
      load_waiting         <= 1'b0;
      load_waiting_channel <= '0;
      load_channel         <= '0;
      load_address         <= '0;
      load_beat            <= '0;
    end else begin
      if (ctx.load_req && ready) begin
        load_waiting         <= 1'b1;
        load_waiting_channel <= ctx.load_channel;
      end

      case (load_state)
        LOAD_IDLE: begin
          if (load_waiting) begin
            load_state   <= LOAD_BASE;
            load_channel <= load_waiting_channel;
            load_waiting <= ctx.load_req && ready;
          end
        end

        LOAD_BASE: begin
          load_state   <= LOAD_READ;
          load_address <= ADDRESS_W'(load_channel) * ADDRESS_W'(BEATS);
          load_beat    <= '0;
        end

        default: begin
          if (load_read) begin
            load_address <= load_address + 1'b1;
            load_beat    <= load_beat + 1'b1;
            if (load_beat == BEAT_W'(BEATS - 1)) begin
              load_state <= LOAD_IDLE;
            end
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Request
  // ===========================================================================

  logic                 ram_enable;
  logic [ADDRESS_W-1:0] ram_address;

  assign side_grant  = side_read && !store_valid && !load_read;
  assign ram_enable  = store_valid || load_read || side_grant;
  assign ram_address = store_valid ? store_address :
                       load_read   ? load_address  : ADDRESS_W'(side_channel) * ADDRESS_W'(BEATS);

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Each bank takes its request from registers of its own, loaded only when
  // the bank is addressed, so that no net drives more than one bank of macros
  // and synthesis cannot merge the copies. The stage adds one clock to every
  // write and read, in the order the requests were taken.
  logic [BANK_W-1:0]     request_bank;
  logic [BANKS-1:0]      bank_enable;
  logic [CTX_BEAT_W-1:0] bank_read_data [BANKS];

  if (BANKS > 1) begin : g_bank_select
    assign request_bank = ram_address[ADDRESS_W-1:BANK_ADDRESS_W];
  end else begin : g_one_bank
    assign request_bank = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_enable <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_enable[bank] <= ram_enable && (request_bank == BANK_W'(bank));
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam int BANK_HERE_DEPTH = (bank < BANKS - 1) ? BANK_DEPTH : DEPTH - bank * BANK_DEPTH;
    localparam int BANK_HERE_W     = $clog2(BANK_HERE_DEPTH);

    logic                   write;
    logic [BANK_HERE_W-1:0] address;
    logic [CTX_BEAT_W-1:0]  write_data;

    always_ff @(posedge clk) begin
      if (ram_enable && (request_bank == BANK_W'(bank))) begin
        write      <= store_valid;
        address    <= BANK_HERE_W'(ram_address);
        write_data <= store_data;
      end
    end

    gdc_ram_sp #(
      .DEPTH (BANK_HERE_DEPTH),
      .WIDTH (CTX_BEAT_W),
      .MACRO ("2048x39")
    ) u_memory (
      .clk        (clk),
      .enable     (bank_enable[bank]),
      .write      (write),
      .address    (address),
      .write_data (write_data),
      .read_data  (bank_read_data[bank])
    );
  end

  // ===========================================================================
  // Read return
  // ===========================================================================

  logic [READ_LATENCY-1:0] load_return;
  logic [READ_LATENCY-1:0] side_return;
  logic [BEAT_W-1:0]       beat_return [READ_LATENCY];
  logic [BANK_W-1:0]       bank_return [READ_LATENCY];
  logic [CTX_BEAT_W-1:0]   read_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_return <= '0;
      side_return <= '0;
      for (int stage = 0; stage < READ_LATENCY; stage++) begin
        beat_return[stage] <= '0;
        bank_return[stage] <= '0;
      end
    end else begin
      load_return    <= {load_return[READ_LATENCY-2:0], load_read};
      side_return    <= {side_return[READ_LATENCY-2:0], side_grant};
      beat_return[0] <= load_beat;
      bank_return[0] <= request_bank;
      for (int stage = 1; stage < READ_LATENCY; stage++) begin
        beat_return[stage] <= beat_return[stage-1];
        bank_return[stage] <= bank_return[stage-1];
      end
    end
  end

  always_comb begin
    read_data = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank_return[READ_LATENCY-1] == BANK_W'(bank)) begin
        read_data = bank_read_data[bank];
      end
    end
  end

  assign ctx.load_valid = load_return[READ_LATENCY-1];
  assign ctx.load_index = CTX_BEAT_INDEX_W'(beat_return[READ_LATENCY-1]);
  assign ctx.load_data  = read_data;
  assign side_valid     = side_return[READ_LATENCY-1];
  assign side_data      = read_data;

endmodule
