// =============================================================================
// gdc_tx_scheduler_status.sv : channel status store and STATUS access
// =============================================================================

module gdc_tx_scheduler_status
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  gdc_tx_done_if.sink         done,
  gdc_access_if.completer     status_access,

  // Channels that read as zero
  input  logic [CHANNELS-1:0] blank
);

  localparam int WORD_SELECT_W = $clog2(TX_STATUS_WORDS);

  typedef enum logic [1:0] {
    STATUS_IDLE,
    STATUS_READ,
    STATUS_WAIT,
    STATUS_DONE
  } status_state_e;

  // ===========================================================================
  // Store
  // ===========================================================================

  // A done report is written in the next clock, and a read waits for it
  logic                 store_valid;
  logic [CHANNEL_W-1:0] store_channel;
  tx_status_t           store_status;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_valid <= 1'b0;
    end else begin
      store_valid <= done.valid;
    end
  end

  always_ff @(posedge clk) begin
    store_channel <= done.channel;
    store_status  <= done.status;
  end

  // ===========================================================================
  // Access
  // ===========================================================================

  status_state_e               state;
  logic [31:0]                 access_index;
  logic                        access_in_range;
  logic [CHANNEL_W-1:0]        read_channel;
  logic                        read_grant;
  logic                        read_zero;
  logic [RAM_READ_LATENCY-1:0] read_wait;
  logic [TX_STATUS_W-1:0]      read_data;
  logic [31:0]                 snapshot_high;

  assign access_index    = 32'(status_access.index);
  assign access_in_range = ((access_index >> (WORD_SELECT_W + CHANNEL_W)) == '0);
  assign read_grant      = (state == STATUS_READ) && !store_valid;

  // Word 0 takes a snapshot of both words, and word 1 reads the snapshot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state               <= STATUS_IDLE;
      read_channel        <= '0;
      read_zero           <= 1'b0;
      read_wait           <= '0;
      snapshot_high       <= '0;
      status_access.done  <= 1'b0;
      status_access.error <= 1'b0;
      status_access.rdata <= '0;
    end else begin
      status_access.done <= 1'b0;
      read_wait          <= {read_wait[RAM_READ_LATENCY-2:0], read_grant};

      case (state)
        STATUS_IDLE: begin
          if (status_access.req && !status_access.done) begin
            if (status_access.write || !access_in_range) begin
              state               <= STATUS_DONE;
              status_access.done  <= 1'b1;
              status_access.error <= 1'b1;
              status_access.rdata <= '0;
            end else if (access_index[WORD_SELECT_W-1:0] == '0) begin
              state        <= STATUS_READ;
              read_channel <= access_index[WORD_SELECT_W +: CHANNEL_W];
            end else begin
              state               <= STATUS_DONE;
              status_access.done  <= 1'b1;
              status_access.error <= 1'b0;
              status_access.rdata <= snapshot_high;
            end
          end
        end

        STATUS_READ: begin
          if (read_grant) begin
            state     <= STATUS_WAIT;
            read_zero <= blank[read_channel];
          end
        end

        STATUS_WAIT: begin
          if (read_wait[RAM_READ_LATENCY-1]) begin
            state               <= STATUS_DONE;
            snapshot_high       <= read_zero ? '0 : read_data[32 +: 32];
            status_access.done  <= 1'b1;
            status_access.error <= 1'b0;
            status_access.rdata <= read_zero ? '0 : read_data[31:0];
          end
        end

        default: begin
          state <= STATUS_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Memory
  // ===========================================================================

  gdc_ram_sp #(
    .DEPTH (CHANNELS),
    .WIDTH (TX_STATUS_W),
    .MACRO ("2048x39")
  ) u_status (
    .clk        (clk),
    .enable     (store_valid || read_grant),
    .write      (store_valid),
    .address    (store_valid ? store_channel : read_channel),
    .write_data (store_status),
    .read_data  (read_data)
  );

endmodule
