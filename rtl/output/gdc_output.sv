// =============================================================================
// gdc_output.sv : output formatter and event queue
// =============================================================================

module gdc_output
  import gdc_pkg::*;
#(
  parameter int RECORD_DEPTH  = RECORD_FIFO_DEPTH,

  // Enough flop stages to cover the RAM read latency at one pair every other
  // clock, so the stream runs without gaps from the RAM
  parameter int STAGING_DEPTH = 16
) (
  input  logic                     clk,
  input  logic                     rst_n,

  gdc_record_if.sink               record_in,

  output logic                     m_axis_tvalid,
  input  logic                     m_axis_tready,
  output logic [63:0]              m_axis_tdata,

  gdc_event_if.sink                front_event,
  gdc_event_if.sink                scheduler_event,
  gdc_event_if.sink                engine_event,
  gdc_event_if.source              drop_event,

  gdc_access_if.completer          event_access,
  output logic                     event_pending,
  output logic                     event_lost
);

  localparam int EVENT_SOURCES = 4;
  localparam int TRACK_W       = $clog2(ENGINE_SLOTS);

  // ===========================================================================
  // Record FIFO
  // ===========================================================================

  logic record_valid;
  logic record_drop;

  // Records offered in reset belong to a job that reset has cancelled
  assign record_valid      = record_in.valid && rst_n;
  assign record_in.dropped = record_drop;

  gdc_record_fifo #(
    .DEPTH     (RECORD_DEPTH),
    .WIDTH     (RECORD_W),
    .OUT_DEPTH (STAGING_DEPTH)
  ) u_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (record_valid),
    .in_data   (record_in.record),
    .in_drop   (record_drop),
    .out_valid (m_axis_tvalid),
    .out_ready (m_axis_tready),
    .out_data  (m_axis_tdata)
  );

  // ===========================================================================
  // Drop tracking per job
  // ===========================================================================

  // At most one job per channel is in flight and the engine holds
  // ENGINE_SLOTS jobs, so a table of that many channels covers every job
  // that has lost a record and not yet ended.

  logic [ENGINE_SLOTS-1:0]    track_valid;
  logic [CHANNEL_FIELD_W-1:0] track_channel [ENGINE_SLOTS];
  logic [ENGINE_SLOTS-1:0]    track_hit;
  logic [ENGINE_SLOTS-1:0]    track_free;
  logic [TRACK_W-1:0]         free_slot;
  logic                       any_hit;
  logic                       any_free;
  logic [CHANNEL_FIELD_W-1:0] record_channel;
  logic                       job_end;
  logic                       post_drop;

  assign record_channel = record_in.record.channel;
  assign job_end        = record_valid && record_in.job_end;

  always_comb begin
    free_slot = '0;
    for (int slot = ENGINE_SLOTS - 1; slot >= 0; slot--) begin
      track_hit[slot]  = track_valid[slot] && (track_channel[slot] == record_channel);
      track_free[slot] = !track_valid[slot];
      if (track_free[slot]) begin
        free_slot = TRACK_W'(slot);
      end
    end
  end

  assign any_hit  = |track_hit;
  assign any_free = |track_free;

  // A drop with no free entry is reported at once, so no job goes unreported
  assign post_drop = (job_end && (any_hit || record_drop))
                  || (record_drop && !job_end && !any_hit && !any_free);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_valid <= '0;
    end else if (job_end) begin
      track_valid <= track_valid & ~track_hit;
    end else if (record_drop && !any_hit && any_free) begin
      track_valid[free_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (record_drop && !job_end && !any_hit && any_free) begin
      track_channel[free_slot] <= record_channel;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_event.valid <= 1'b0;
      drop_event.entry <= '0;
    end else begin
      drop_event.valid <= post_drop;
      if (post_drop) begin
        drop_event.entry <= '{kind: EVENT_RECORD_DROP, info: 28'(record_channel)};
      end
    end
  end

  // ===========================================================================
  // Event queue
  // ===========================================================================

  logic [EVENT_SOURCES-1:0] post_valid;
  event_t                   post_entry [EVENT_SOURCES];

  assign post_valid = {drop_event.valid, engine_event.valid, scheduler_event.valid,
                       front_event.valid};

  assign post_entry[0] = front_event.entry;
  assign post_entry[1] = scheduler_event.entry;
  assign post_entry[2] = engine_event.entry;
  assign post_entry[3] = drop_event.entry;

  gdc_event_queue #(
    .SOURCES (EVENT_SOURCES),
    .DEPTH   (EVENT_QUEUE_DEPTH)
  ) u_events (
    .clk        (clk),
    .rst_n      (rst_n),
    .post_valid (post_valid),
    .post_entry (post_entry),
    .access     (event_access),
    .pending    (event_pending),
    .lost_pulse (event_lost)
  );

endmodule
