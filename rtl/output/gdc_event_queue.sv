// =============================================================================
// gdc_event_queue.sv : event queue with one write port per source
// =============================================================================

module gdc_event_queue #(
  parameter int SOURCES = 4,
  parameter int DEPTH   = 64
) (
  input  logic                         clk,
  input  logic                         rst_n,

  input  logic [SOURCES-1:0]           post_valid,
  input  gdc_pkg::event_t              post_entry [SOURCES],

  gdc_access_if.completer              access,

  output logic                         pending,
  output logic                         lost_pulse
);

  import gdc_pkg::*;

  localparam int PTR_W   = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int RANK_W  = $clog2(SOURCES + 1);

  event_t             entries [DEPTH];
  logic [PTR_W-1:0]   head;
  logic [PTR_W-1:0]   tail;
  logic [COUNT_W-1:0] count;
  logic               lost;

  // ===========================================================================
  // Admission in source order
  // ===========================================================================

  logic [RANK_W-1:0]  rank [SOURCES];
  logic [SOURCES-1:0] accept;
  logic [RANK_W-1:0]  accepted;

  always_comb begin
    accepted = '0;
    for (int s = 0; s < SOURCES; s++) begin
      rank[s]   = accepted;
      accept[s] = post_valid[s]
               && ((COUNT_W + 1)'(count) + (COUNT_W + 1)'(accepted) < (COUNT_W + 1)'(DEPTH));
      accepted  = accepted + RANK_W'(accept[s]);
    end
  end

  assign lost_pulse = |(post_valid & ~accept);

  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (accept[s]) begin
        entries[tail + PTR_W'(rank[s])] <= post_entry[s];
      end
    end
  end

  // ===========================================================================
  // Register access
  // ===========================================================================

  // Index 0 pops the oldest event, index 1 is the status word
  logic request;
  logic pop;

  assign request = access.req && !access.done;
  assign pop     = request && !access.write && (access.index == '0) && (count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access.done  <= 1'b0;
      access.error <= 1'b0;
      access.rdata <= '0;
    end else begin
      access.done  <= request;
      access.error <= request && access.write && (access.index == '0);
      access.rdata <= '0;
      if (request && !access.write) begin
        if (access.index == '0) begin
          access.rdata <= (count != '0) ? entries[head] : '0;
        end else begin
          access.rdata <= {lost, 31'(count)};
        end
      end
    end
  end

  // ===========================================================================
  // Pointers and flags
  // ===========================================================================

  logic clear_lost;

  assign clear_lost = request && access.write && (access.index != '0) && access.wdata[31];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
      lost  <= 1'b0;
    end else begin
      tail  <= tail + PTR_W'(accepted);
      head  <= head + PTR_W'(pop);
      count <= count + COUNT_W'(accepted) - COUNT_W'(pop);
      if (lost_pulse) begin
        lost <= 1'b1;
      end else if (clear_lost) begin
        lost <= 1'b0;
      end
    end
  end

  assign pending = (count != '0);

endmodule
