// =============================================================================
// gdc_formal_output.sv : record path proof harness, engine port to stream
// =============================================================================

module gdc_formal_output
  import gdc_pkg::*;
#(
  parameter int DEPTH      = 8,
  parameter int OUT_DEPTH  = 4,
  parameter int WAIT_LIMIT = 8
) (
  input logic          clk,
  input logic          rst_n,
  input logic          record_valid,
  input record_t       record_free,
  input logic          record_job_end,
  input logic          record_mark,
  input logic          tready
);

  localparam int COUNT_W = $clog2(DEPTH + 1) + 1;

  typedef enum logic [1:0] {
    MARK_IDLE,
    MARK_TRACKED,
    MARK_GONE
  } mark_state_e;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  gdc_record_if   records (.clk(clk));
  gdc_event_if    front_event (.clk(clk));
  gdc_event_if    scheduler_event (.clk(clk));
  gdc_event_if    engine_event (.clk(clk));
  gdc_event_if    drop_event (.clk(clk));
  gdc_access_if #(.INDEX_W(1)) event_access (.clk(clk));

  logic        tvalid;
  logic [63:0] tdata;
  logic        event_pending;
  logic        event_lost;
  logic        mark_now;

  // The record chosen by the solver carries the reserved bit, no other does
  always_comb begin
    records.record          = record_free;
    records.record.reserved = mark_now;
  end

  assign records.valid   = record_valid;
  assign records.job_end = record_job_end;

  gdc_output #(
    .RECORD_DEPTH  (DEPTH),
    .STAGING_DEPTH (OUT_DEPTH)
  ) u_output (
    .clk             (clk),
    .rst_n           (rst_n),
    .record_in       (records),
    .m_axis_tvalid   (tvalid),
    .m_axis_tready   (tready),
    .m_axis_tdata    (tdata),
    .front_event     (front_event),
    .scheduler_event (scheduler_event),
    .engine_event    (engine_event),
    .drop_event      (drop_event),
    .event_access    (event_access),
    .event_pending   (event_pending),
    .event_lost      (event_lost)
  );

  // Events belong to other proofs
  assign front_event.valid     = 1'b0;
  assign front_event.entry     = '0;
  assign scheduler_event.valid = 1'b0;
  assign scheduler_event.entry = '0;
  assign engine_event.valid    = 1'b0;
  assign engine_event.entry    = '0;
  assign event_access.req      = 1'b0;
  assign event_access.write    = 1'b0;
  assign event_access.index    = '0;
  assign event_access.wdata    = '0;

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Reference count and tracked record
  // ===========================================================================

  record_t            out_record;
  logic               accept;
  logic               out_fire;
  logic [COUNT_W-1:0] stored;
  logic [COUNT_W-1:0] ahead;
  mark_state_e        mark_state;
  logic [3:0]         wait_count;
  logic               stalled;
  logic [63:0]        stalled_data;

  // A record offered in reset is not part of any job
  assign out_record = record_t'(tdata);
  assign accept     = rst_n && record_valid && !records.dropped;
  assign out_fire   = tvalid && tready;
  assign mark_now   = rst_n && record_valid && record_mark && (mark_state == MARK_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored       <= '0;
      ahead        <= '0;
      mark_state   <= MARK_IDLE;
      wait_count   <= '0;
      stalled      <= 1'b0;
      stalled_data <= '0;
    end else begin
      stored <= stored + COUNT_W'(accept) - COUNT_W'(out_fire);

      case (mark_state)
        MARK_IDLE: begin
          if (mark_now) begin
            mark_state <= records.dropped ? MARK_GONE : MARK_TRACKED;
            ahead      <= stored - COUNT_W'(out_fire);
          end
        end
        MARK_TRACKED: begin
          if (out_fire) begin
            if (ahead == '0) begin
              mark_state <= MARK_GONE;
            end else begin
              ahead <= ahead - 1'b1;
            end
          end
        end
        default: begin
        end
      endcase

      wait_count   <= ((stored != '0) && !tvalid) ? wait_count + 1'b1 : '0;
      stalled      <= tvalid && !tready;
      stalled_data <= tdata;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Capacity and drops
      a_inside_bound : assert (stored <= COUNT_W'(DEPTH));
      a_drop_only_full : assert (records.dropped == (record_valid && (stored == COUNT_W'(DEPTH))));
      a_no_output_empty : assert (!tvalid || (stored != '0));

      // Order, loss and duplication
      a_mark_in_turn : assert (!(out_fire && out_record.reserved)
                               || ((mark_state == MARK_TRACKED) && (ahead == '0)));
      a_mark_delivered : assert (!(out_fire && (mark_state == MARK_TRACKED) && (ahead == '0))
                                 || out_record.reserved);
      a_mark_ahead : assert ((mark_state != MARK_TRACKED) || (ahead < stored));

      // Progress and stream rules
      a_output_wait : assert (wait_count < 4'(WAIT_LIMIT));
      a_valid_held : assert (!stalled || tvalid);
      a_data_held : assert (!stalled || (tdata == stalled_data));
    end else begin
      a_reset_quiet : assert (!tvalid);
    end
  end

endmodule
