// =============================================================================
// gdc_tx_mod_pulse.sv : pulse table with indirect access
// =============================================================================

module gdc_tx_mod_pulse
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,

  gdc_access_if.completer                    access,

  input  logic                               read,
  input  logic [$clog2(TX_PULSE_PHASES)-1:0] phase,
  output logic signed [TX_PULSE_W-1:0]       low  [TX_PULSE_SPAN],
  output logic signed [TX_PULSE_W-1:0]       high [TX_PULSE_SPAN]
);

  localparam int PHASE_W  = $clog2(TX_PULSE_PHASES);
  localparam int SPAN_W   = $clog2(TX_PULSE_SPAN);
  localparam int PAIRS    = TX_PULSE_PHASES / 2;
  localparam int PAIR_W   = $clog2(PAIRS);
  localparam int WORD_W   = TX_PULSE_SPAN * TX_PULSE_W;
  localparam int LATENCY  = ram_read_latency(1'b0);
  localparam int WAIT_W   = $clog2(LATENCY + 1);
  localparam int ACCESS_W = 32;

  typedef enum logic [2:0] {
    ACCESS_IDLE,
    ACCESS_READ,
    ACCESS_WAIT,
    ACCESS_WRITE,
    ACCESS_GAP
  } access_state_e;

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Phase h of every span position sits in one word, even phases in one bank
  // and odd phases in the other, so a sample reads phases h and h + 1 in one
  // clock from both banks and leaves every other clock to the access port.
  access_state_e         state;
  logic                  access_bank;
  logic [PAIR_W-1:0]     access_pair;
  logic [SPAN_W-1:0]     access_span;
  logic                  access_write;
  logic [TX_PULSE_W-1:0] access_value;
  logic [WAIT_W-1:0]     wait_count;
  logic                  access_issue;
  logic [WORD_W-1:0]     merged_word;
  logic [PAIR_W-1:0]     job_pair [2];
  logic [WORD_W-1:0]     bank_word [2];

  assign job_pair[0] = phase[PHASE_W-1:1] + PAIR_W'(phase[0]);
  assign job_pair[1] = phase[PHASE_W-1:1];

  assign access_issue = !read && ((state == ACCESS_READ) || (state == ACCESS_WRITE));

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic              own_access;
    logic [PAIR_W-1:0] address;

    assign own_access = access_issue && (access_bank == 1'(bank));
    assign address    = own_access ? access_pair : job_pair[bank];

    gdc_ram_sp #(
      .DEPTH (PAIRS),
      .WIDTH (WORD_W),
      .MACRO ("128x64")
    ) u_ram (
      .clk        (clk),
      .enable     (read || own_access),
      .write      (own_access && (state == ACCESS_WRITE)),
      .address    (address),
      .write_data (merged_word),
      .read_data  (bank_word[bank])
    );
  end

  // ===========================================================================
  // Job read
  // ===========================================================================

  logic [LATENCY-1:0] odd_stage;
  logic [LATENCY-1:0] wrap_stage;

  always_ff @(posedge clk) begin
    odd_stage  <= {odd_stage[LATENCY-2:0], phase[0]};
    wrap_stage <= {wrap_stage[LATENCY-2:0], phase == PHASE_W'(TX_PULSE_PHASES - 1)};
  end

  // Phase 63 continues into phase 0 of the next span position, and
  // PULSE[512] reads as zero
  always_comb begin
    for (int span = 0; span < TX_PULSE_SPAN; span++) begin
      if (odd_stage[LATENCY-1]) begin
        low[span] = bank_word[1][span*TX_PULSE_W +: TX_PULSE_W];
        if (!wrap_stage[LATENCY-1]) begin
          high[span] = bank_word[0][span*TX_PULSE_W +: TX_PULSE_W];
        end else if (span < TX_PULSE_SPAN - 1) begin
          high[span] = bank_word[0][(span+1)*TX_PULSE_W +: TX_PULSE_W];
        end else begin
          high[span] = '0;
        end
      end else begin
        low[span]  = bank_word[0][span*TX_PULSE_W +: TX_PULSE_W];
        high[span] = bank_word[1][span*TX_PULSE_W +: TX_PULSE_W];
      end
    end
  end

  // ===========================================================================
  // Access sequence
  // ===========================================================================

  // A write reads the word, replaces one entry and writes it back, each in
  // a clock that the job leaves free
  logic [WORD_W-1:0] access_word;
  logic [WORD_W-1:0] held_word;

  assign access_word = bank_word[access_bank];

  always_comb begin
    merged_word = held_word;
    merged_word[access_span*TX_PULSE_W +: TX_PULSE_W] = access_value;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= ACCESS_IDLE;
      wait_count   <= '0;
      access.done  <= 1'b0;
      access.error <= 1'b0;
      access.rdata <= '0;
    end else begin
      access.done <= 1'b0;
      case (state)
        ACCESS_IDLE: begin
          if (access.req) begin
            state <= ACCESS_READ;
          end
        end
        ACCESS_READ: begin
          if (!read) begin
            state      <= ACCESS_WAIT;
            wait_count <= WAIT_W'(LATENCY - 1);
          end
        end
        ACCESS_WAIT: begin
          wait_count <= wait_count - 1'b1;
          if (wait_count == '0) begin
            if (access_write) begin
              state <= ACCESS_WRITE;
            end else begin
              state        <= ACCESS_GAP;
              access.done  <= 1'b1;
              access.error <= 1'b0;
              access.rdata <= ACCESS_W'($signed(access_word[access_span*TX_PULSE_W +: TX_PULSE_W]));
            end
          end
        end
        ACCESS_WRITE: begin
          if (!read) begin
            state        <= ACCESS_GAP;
            access.done  <= 1'b1;
            access.error <= 1'b0;
            access.rdata <= '0;
          end
        end
        default: begin
          state <= ACCESS_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == ACCESS_IDLE && access.req) begin
      access_bank  <= access.index[0];
      access_pair  <= access.index[PHASE_W-1:1];
      access_span  <= access.index[PHASE_W +: SPAN_W];
      access_write <= access.write;
      access_value <= access.wdata[TX_PULSE_W-1:0];
    end
    if (state == ACCESS_WAIT && wait_count == '0) begin
      held_word <= access_word;
    end
  end

endmodule
