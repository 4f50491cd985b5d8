// =============================================================================
// gdc_reg_access.sv : APB4 completer with indirect unit access
// =============================================================================

module gdc_reg_access
  import gdc_pkg::*;
#(
  parameter  int TARGETS       = 5,
  parameter  int STATUS_TARGET = 2,
  parameter  int WORD_W        = 2,
  localparam int TARGET_W      = $clog2(TARGETS + 1),
  localparam int STATUS_WORD_W = $clog2(STATUS_WORDS)
) (
  input  logic                            clk,
  input  logic                            rst_n,

  input  logic                            psel,
  input  logic                            penable,
  input  logic                            pwrite,
  input  logic [REG_W-1:0]                pwdata,
  input  logic [3:0]                      pstrb,
  output logic [REG_W-1:0]                prdata,
  output logic                            pready,
  output logic                            pslverr,

  input  logic                            decode_error,
  input  logic [REG_W-1:0]                decode_rdata,
  input  logic [TARGET_W-1:0]             decode_target,
  input  logic [WORD_W-1:0]               decode_word,
  output logic                            direct_write,

  input  logic                            commit_pending,
  input  logic                            status_store_hit,
  output logic [STATUS_WORD_W-1:0]        status_word,
  output logic [REG_W-1:0]                status_snapshot,

  output logic [TARGET_W-1:0]             target,
  output logic                            target_write,
  output logic [WORD_W-1:0]               target_word,
  output logic [REG_W-1:0]                write_word,
  output logic                            access_ok,
  output logic [TARGETS:1]                unit_req,
  input  logic [TARGETS:1]                unit_done,
  input  logic [TARGETS:1]                unit_error,
  input  logic [TARGETS:1][REG_W-1:0]     unit_rdata
);

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_WAIT,
    APB_RESPOND
  } apb_state_e;

  apb_state_e       state;
  logic [REG_W-1:0] read_word;
  logic             error_flag;
  logic [REG_W-1:0] status_first;
  logic             status_dirty;
  logic             status_gap;

  // ===========================================================================
  // Unit access
  // ===========================================================================

  logic             access_done;
  logic             access_error;
  logic [REG_W-1:0] access_rdata;

  always_comb begin
    for (int unit = 1; unit <= TARGETS; unit++) begin
      unit_req[unit] = (state == APB_WAIT) && (target == TARGET_W'(unit))
                       && !((unit == STATUS_TARGET) && status_gap);
    end
  end

  always_comb begin
    access_done  = 1'b0;
    access_error = 1'b0;
    access_rdata = '0;
    for (int unit = 1; unit <= TARGETS; unit++) begin
      if (target == TARGET_W'(unit)) begin
        access_done  = unit_done[unit];
        access_error = unit_error[unit];
        access_rdata = unit_rdata[unit];
      end
    end
  end

  assign access_ok = (state == APB_WAIT) && access_done && !access_error;

  // ===========================================================================
  // Status snapshot
  // ===========================================================================

  logic status_fetch;
  logic status_change;
  logic status_again;
  logic pending_seen;

  // A STATUS_DATA0 read fetches word 0 and then word 1. A status store of the
  // channel, or the end of a pending commit, near the two fetches may give
  // words of two jobs, so both are fetched again.
  assign status_fetch  = (state == APB_WAIT) && (target == TARGET_W'(STATUS_TARGET));
  assign status_change = status_store_hit || (pending_seen && !commit_pending);
  assign status_again  = !access_error && ((status_word == '0) || status_dirty || status_change);

  // The request drops for one clock after each fetch, as every access ends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_seen <= 1'b0;
      status_gap   <= 1'b0;
    end else begin
      pending_seen <= commit_pending;
      status_gap   <= status_fetch && access_done && status_again;
    end
  end

  // ===========================================================================
  // Transfer state
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state           <= APB_IDLE;
      target          <= '0;
      target_write    <= 1'b0;
      target_word     <= '0;
      status_word     <= '0;
      status_dirty    <= 1'b0;
      status_first    <= '0;
      status_snapshot <= '0;
      write_word      <= '0;
      read_word       <= '0;
      error_flag      <= 1'b0;
    end else begin
      unique case (state)
        APB_IDLE: begin
          if (psel) begin
            target       <= decode_error ? '0 : decode_target;
            target_write <= pwrite;
            target_word  <= decode_word;
            status_word  <= '0;
            status_dirty <= status_change;
            write_word   <= pwdata;
            read_word    <= (decode_error || pwrite) ? '0 : decode_rdata;
            error_flag   <= decode_error;
            state        <= (decode_error || decode_target == '0) ? APB_RESPOND : APB_WAIT;
          end
        end
        APB_WAIT: begin
          if (status_fetch && access_done && status_again) begin
            if (status_word == '0) begin
              status_word  <= STATUS_WORD_W'(1);
              status_first <= access_rdata;
              status_dirty <= status_dirty || status_change;
            end else begin
              status_word  <= '0;
              status_dirty <= status_change;
            end
          end else if (access_done) begin
            read_word  <= (access_error || target_write) ? '0 : access_rdata;
            error_flag <= access_error;
            state      <= APB_RESPOND;
            if (status_fetch && !access_error) begin
              read_word       <= status_first;
              status_snapshot <= access_rdata;
            end
          end else if (status_fetch && status_change) begin
            status_dirty <= 1'b1;
          end
        end
        APB_RESPOND: begin
          if (psel && penable) begin
            read_word  <= '0;
            error_flag <= 1'b0;
            state      <= APB_IDLE;
          end
        end
        default: begin
          state <= APB_IDLE;
        end
      endcase
    end
  end

  assign pready  = (state == APB_RESPOND) && rst_n;
  assign prdata  = read_word;
  assign pslverr = error_flag && (state == APB_RESPOND);

  // A transfer is taken from IDLE whether or not penable is already high, so
  // a transfer that was set up during reset is served once reset ends
  assign direct_write = (state == APB_IDLE) && psel && pwrite && (&pstrb) && !decode_error
                        && (decode_target == '0);

endmodule
