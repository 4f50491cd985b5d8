// =============================================================================
// gdc_formal_pool.sv : spectrum pool stand-in without datapath
// =============================================================================

module gdc_formal_pool
  import gdc_pkg::*;
#(
  parameter int READY_WAIT_LIMIT = 4,
  parameter int POOL             = SPEC_POOL
) (
  input  logic                      clk,
  input  logic                      rst_n,

  // Forward job start and the spectrum it writes
  input  logic                      forward_issue,
  input  logic [SUBBAND_W-1:0]      forward_subband,
  input  logic [FRAME_NUMBER_W-1:0] forward_frame,
  gdc_spectrum_if.pool              pool,

  // Channel jobs, with ready chosen by the solver
  input  logic                      job_valid,
  input  logic                      job_ready_free,
  output logic                      job_ready,
  input  job_desc_t                 job_desc,

  output logic                      forward_busy,
  output logic                      claim,
  output logic                      claim_full
);

  // Claim at the first output write, complete at the last
  localparam int CLAIM_CLOCKS    = FWD_SPECTRUM_CLOCKS - FWD_JOB_CLOCKS;
  localparam int FORWARD_MAX     = (FWD_SPECTRUM_CLOCKS + SLOT_CLOCKS - 1) / SLOT_CLOCKS;
  localparam int AGE_W           = $clog2(FWD_SPECTRUM_CLOCKS + 1);
  localparam int WAIT_W          = $clog2(READY_WAIT_LIMIT + 1);
  localparam int FORWARD_INDEX_W = (FORWARD_MAX > 1) ? $clog2(FORWARD_MAX) : 1;

  // ===========================================================================
  // Forward jobs in progress
  // ===========================================================================

  logic [POOL-1:0]             held;
  logic [FORWARD_MAX-1:0]      busy;
  logic [AGE_W-1:0]            age      [FORWARD_MAX];
  logic [SUBBAND_W-1:0]        subband  [FORWARD_MAX];
  logic [FRAME_NUMBER_W-1:0]   frame    [FORWARD_MAX];
  logic [FORWARD_MAX-1:0]      claimed;
  logic [SPEC_BUF_W-1:0]       buffer   [FORWARD_MAX];
  logic [POOL-1:0]             filling;
  logic                        any_free;
  logic [SPEC_BUF_W-1:0]       free_buffer;
  logic                        release_now;
  logic [SPEC_BUF_W-1:0]       release_buffer;

  always_comb begin
    any_free    = 1'b0;
    free_buffer = '0;
    for (int index = POOL - 1; index >= 0; index--) begin
      if (!held[index] && !filling[index]) begin
        any_free    = 1'b1;
        free_buffer = SPEC_BUF_W'(index);
      end
    end
  end

  // A claim that takes the last free buffer leaves the whole pool busy
  logic claim_due;
  logic last_free;

  always_comb begin
    claim_due = 1'b0;
    for (int index = 0; index < FORWARD_MAX; index++) begin
      if (busy[index] && (age[index] == AGE_W'(CLAIM_CLOCKS - 1))) begin
        claim_due = 1'b1;
      end
    end
    last_free = 1'b1;
    for (int index = 0; index < POOL; index++) begin
      if (!held[index] && !filling[index] && (SPEC_BUF_W'(index) != free_buffer)) begin
        last_free = 1'b0;
      end
    end
  end

  assign claim      = claim_due && any_free;
  assign claim_full = claim && last_free;

  logic [FORWARD_INDEX_W-1:0] start_index;

  always_comb begin
    start_index = '0;
    for (int index = FORWARD_MAX - 1; index >= 0; index--) begin
      if (!busy[index]) begin
        start_index = FORWARD_INDEX_W'(index);
      end
    end
  end

  // Slots are longer than a forward job, so at most one job claims per clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy               <= '0;
      claimed            <= '0;
      filling            <= '0;
      held               <= '0;
      pool.complete      <= 1'b0;
      pool.overrun       <= 1'b0;
      pool.buffer        <= '0;
      pool.subband       <= '0;
      pool.frame         <= '0;
      pool.overrun_subband <= '0;
      for (int index = 0; index < FORWARD_MAX; index++) begin
        age[index]     <= '0;
        subband[index] <= '0;
        frame[index]   <= '0;
        buffer[index]  <= '0;
      end
    end else begin
      pool.complete <= 1'b0;
      pool.overrun  <= 1'b0;

      for (int index = 0; index < FORWARD_MAX; index++) begin
        if (busy[index]) begin
          age[index] <= age[index] + 1'b1;

          if (age[index] == AGE_W'(CLAIM_CLOCKS - 1)) begin
            if (any_free) begin
              claimed[index]        <= 1'b1;
              buffer[index]         <= free_buffer;
              filling[free_buffer]  <= 1'b1;
            end else begin
              busy[index]          <= 1'b0;
              pool.overrun         <= 1'b1;
              pool.overrun_subband <= subband[index];
            end
          end

          if (age[index] == AGE_W'(FWD_SPECTRUM_CLOCKS - 1)) begin
            busy[index]             <= 1'b0;
            claimed[index]          <= 1'b0;
            filling[buffer[index]]  <= 1'b0;
            held[buffer[index]]     <= 1'b1;
            pool.complete           <= 1'b1;
            pool.buffer             <= buffer[index];
            pool.subband            <= subband[index];
            pool.frame              <= frame[index];
          end
        end
      end

      if (forward_issue) begin
        busy[start_index]    <= 1'b1;
        age[start_index]     <= '0;
        subband[start_index] <= forward_subband;
        frame[start_index]   <= forward_frame;
      end

      if (release_now) begin
        held[release_buffer] <= 1'b0;
      end
    end
  end

  assign pool.overload = 1'b0;
  assign forward_busy  = (busy != '0);

  // ===========================================================================
  // Channel jobs and release
  // ===========================================================================

  // Each job reads its window for CHANNEL_JOB_CLOCKS, and the last job of a
  // spectrum frees the buffer when its read ends.
  logic [CHANNEL_JOB_CLOCKS-1:0] read_last;
  logic [SPEC_BUF_W-1:0]         read_buffer [CHANNEL_JOB_CLOCKS];
  logic [WAIT_W-1:0]             ready_wait;

  assign job_ready = rst_n && job_ready_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_last  <= '0;
      ready_wait <= '0;
      for (int stage = 0; stage < CHANNEL_JOB_CLOCKS; stage++) begin
        read_buffer[stage] <= '0;
      end
    end else begin
      read_last[0]   <= job_valid && job_ready && job_desc.last_of_spectrum;
      read_buffer[0] <= job_desc.spectrum;
      for (int stage = 1; stage < CHANNEL_JOB_CLOCKS; stage++) begin
        read_last[stage]   <= read_last[stage-1];
        read_buffer[stage] <= read_buffer[stage-1];
      end
      ready_wait <= (job_valid && !job_ready) ? ready_wait + 1'b1 : '0;
    end
  end

  assign release_now    = read_last[CHANNEL_JOB_CLOCKS-1];
  assign release_buffer = read_buffer[CHANNEL_JOB_CLOCKS-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool.release_valid  <= 1'b0;
      pool.release_buffer <= '0;
    end else begin
      pool.release_valid  <= release_now;
      pool.release_buffer <= release_buffer;
    end
  end

  // The bin selector takes a descriptor within a bounded wait
  always_comb begin
    if (rst_n && (ready_wait >= WAIT_W'(READY_WAIT_LIMIT))) begin
      assume (job_ready_free);
    end
  end

endmodule
