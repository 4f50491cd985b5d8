// =============================================================================
// gdc_tx_scheduler_issue.sv : block walks, channel and inverse job issue
// =============================================================================

module gdc_tx_scheduler_issue
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  parameter int SLOT_QUEUE_DEPTH    = TX_SLOT_QUEUE_DEPTH,
  parameter int INVERSE_QUEUE_DEPTH = TX_INVERSE_QUEUE_DEPTH
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      run,
  input  logic                      run_rise,

  // Issue slots of the active plan
  input  logic                      slot_push,
  input  logic                      slot_plan,
  input  logic [SUBBAND_W-1:0]      slot_subband,
  input  logic [FRAME_NUMBER_W-1:0] slot_frame,

  // Plan reads
  output logic                      index_read,
  output logic                      index_buffer,
  output logic [SUBBAND_W-1:0]      index_subband,
  input  logic [CHANNEL_W-1:0]      range_start,
  input  logic [JOB_LIST_W-1:0]     range_count,
  output logic                      list_read,
  output logic                      list_buffer,
  output logic [CHANNEL_W-1:0]      list_position,
  input  logic [CHANNEL_W-1:0]      list_channel,
  output logic                      entry_read,
  output logic                      entry_buffer,
  output logic [CHANNEL_W-1:0]      entry_channel,
  input  tx_chan_entry_t            entry,

  gdc_tx_job_if.source              job,
  gdc_tx_inverse_if.scheduler       inverse,
  gdc_tx_done_if.sink               done,

  // Job loads, for the restart and status marks
  output logic                      issue_load,
  output logic [CHANNEL_W-1:0]      issue_channel,
  output logic                      issue_plan,
  input  logic                      issue_restart,

  output logic [1:0]                plan_busy,
  output logic                      idle
);

  localparam int PLAN_READ_LATENCY = RAM_READ_LATENCY + 1;
  localparam int SLOT_PTR_W        = $clog2(SLOT_QUEUE_DEPTH);
  localparam int INVERSE_PTR_W     = $clog2(INVERSE_QUEUE_DEPTH);
  localparam int PACE_W            = $clog2(TX_CHANNEL_JOB_CLOCKS + 1);
  localparam int FLIGHT_W          = CHANNEL_W + 1;

  typedef struct packed {
    logic                      plan;
    logic [SUBBAND_W-1:0]      subband;
    logic [FRAME_NUMBER_W-1:0] frame;
  } slot_entry_t;

  typedef struct packed {
    tx_inverse_desc_t      desc;
    logic [JOB_LIST_W-1:0] jobs;
  } inverse_entry_t;

  typedef enum logic [3:0] {
    WALK_IDLE,
    WALK_INDEX,
    WALK_CLAIM,
    WALK_LIST,
    WALK_DECIDE,
    WALK_ENTRY,
    WALK_LOAD,
    WALK_CLOSE,
    WALK_INVERSE
  } walk_state_e;

  // ===========================================================================
  // Slot queue
  // ===========================================================================

  slot_entry_t             slot_queue [SLOT_QUEUE_DEPTH];
  logic [SLOT_PTR_W-1:0]   slot_head;
  logic [SLOT_PTR_W-1:0]   slot_tail;
  logic [SLOT_PTR_W:0]     slot_count;
  logic                    slot_pop;
  logic                    slot_accept;
  logic [SLOT_PTR_W:0]     queued_plan [2];
  logic [1:0]              slot_plan_queued;

  assign slot_accept = slot_push && (slot_count != (SLOT_PTR_W + 1)'(SLOT_QUEUE_DEPTH));

  // RUN at 0 discards the slots not yet walked
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_head  <= '0;
      slot_tail  <= '0;
      slot_count <= '0;
      for (int index = 0; index < SLOT_QUEUE_DEPTH; index++) begin
        slot_queue[index] <= '0;
      end
    end else if (!run) begin
      slot_head  <= '0;
      slot_tail  <= '0;
      slot_count <= '0;
    end else begin
      if (slot_accept) begin
        slot_queue[slot_tail] <= '{plan: slot_plan, subband: slot_subband, frame: slot_frame};
        slot_tail             <= slot_tail + 1'b1;
      end
      if (slot_pop) begin
        slot_head <= slot_head + 1'b1;
      end
      slot_count <= slot_count + (SLOT_PTR_W + 1)'(slot_accept) - (SLOT_PTR_W + 1)'(slot_pop);
    end
  end

  // Queued slots of each plan buffer, for the plan release
  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < 2; buffer++) begin
      if (!rst_n || !run) begin
        queued_plan[buffer] <= '0;
      end else begin
        queued_plan[buffer] <= queued_plan[buffer]
                             + (SLOT_PTR_W + 1)'(slot_accept && (slot_plan == 1'(buffer)))
                             - (SLOT_PTR_W + 1)'(slot_pop && (index_buffer == 1'(buffer)));
      end
    end
  end

  assign slot_plan_queued[0] = (queued_plan[0] != '0);
  assign slot_plan_queued[1] = (queued_plan[1] != '0);

  // ===========================================================================
  // Spectrum pool
  // ===========================================================================

  logic [TX_POOL-1:0]       pool_held;
  logic                     pool_claim;
  logic                     pool_unclaim;
  logic                     pool_free;
  logic [TX_POOL_BUF_W-1:0] pool_pick;

  always_comb begin
    pool_free = 1'b0;
    pool_pick = '0;
    for (int buffer = TX_POOL - 1; buffer >= 0; buffer--) begin
      if (!pool_held[buffer]) begin
        pool_free = 1'b1;
        pool_pick = TX_POOL_BUF_W'(buffer);
      end
    end
  end

  // ===========================================================================
  // Walk
  // ===========================================================================

  walk_state_e                  walk_state;
  slot_entry_t                  walk;
  logic [PLAN_READ_LATENCY-1:0] read_wait;
  logic [CHANNEL_W-1:0]         walk_start;
  logic [JOB_LIST_W-1:0]        walk_length;
  logic [CHANNEL_W-1:0]         position;
  logic [JOB_LIST_W-1:0]        remaining;
  logic                         retry_pass;
  logic [JOB_LIST_W-1:0]        deferred_count;
  logic [CHANNELS-1:0]          deferred;
  logic [JOB_LIST_W-1:0]        issued;
  logic [TX_POOL_BUF_W-1:0]     spectrum;
  logic [CHANNEL_W-1:0]         channel;
  logic [SUBBANDS-1:0]          had_jobs;
  logic [CHANNELS-1:0]          in_flight;
  logic [CHANNELS-1:0]          flight_plan;
  logic [FLIGHT_W-1:0]          flight_count [2];
  logic [FLIGHT_W-1:0]          flight_kept  [2];
  logic [FLIGHT_W-1:0]          flight_less  [2];
  logic                         done_plan;
  logic                         done_held;
  logic [CHANNEL_W-1:0]         done_held_channel;
  logic [PACE_W-1:0]            pace;
  logic                         pace_done;
  logic                         read_back;
  logic                         channel_busy;
  logic                         channel_deferred;
  logic                         inverse_push;
  logic                         inverse_full;
  inverse_entry_t               inverse_entry;
  tx_chan_entry_t               entry_hold;
  logic                         unused_entry;

  assign read_back        = read_wait[PLAN_READ_LATENCY-1];
  assign channel_busy     = in_flight[list_channel];
  assign channel_deferred = deferred[list_channel];
  assign pace_done        = (pace == PACE_W'(TX_CHANNEL_JOB_CLOCKS));

  assign slot_pop      = (walk_state == WALK_IDLE) && run && (slot_count != '0);
  assign index_read    = slot_pop;
  assign index_buffer  = slot_queue[slot_head].plan;
  assign index_subband = slot_queue[slot_head].subband;

  assign list_read     = (walk_state == WALK_LIST) && run && (remaining != '0);
  assign list_buffer   = walk.plan;
  assign list_position = position;

  assign entry_read    = (walk_state == WALK_DECIDE) && read_back
                      && (retry_pass ? (channel_deferred && !channel_busy) : !channel_busy);
  assign entry_buffer  = walk.plan;
  assign entry_channel = list_channel;

  assign pool_claim    = (walk_state == WALK_CLAIM) && run && pool_free;
  assign pool_unclaim  = (walk_state == WALK_CLOSE) && (issued == '0);
  assign issue_load    = (walk_state == WALK_LOAD) && run && pace_done && !job.valid;
  assign issue_channel = channel;
  assign issue_plan    = walk.plan;
  assign inverse_push  = (walk_state == WALK_INVERSE) && !inverse_full && !job.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_state     <= WALK_IDLE;
      walk           <= '0;
      read_wait      <= '0;
      walk_start     <= '0;
      walk_length    <= '0;
      position       <= '0;
      remaining      <= '0;
      retry_pass     <= 1'b0;
      deferred_count <= '0;
      deferred       <= '0;
      issued         <= '0;
      spectrum       <= '0;
      channel        <= '0;
      had_jobs       <= '0;
      inverse_entry  <= '0;
      entry_hold     <= '0;
    end else begin
      read_wait <= {read_wait[PLAN_READ_LATENCY-2:0], index_read || list_read || entry_read};

      case (walk_state)
        WALK_IDLE: begin
          if (slot_pop) begin
            walk_state <= WALK_INDEX;
            walk       <= slot_queue[slot_head];
          end
        end

        // A sub-band with no list gets an empty job only after a block
        WALK_INDEX: begin
          if (!run) begin
            walk_state <= WALK_IDLE;
          end else if (read_back) begin
            walk_start     <= range_start;
            walk_length    <= range_count;
            position       <= range_start;
            remaining      <= range_count;
            retry_pass     <= 1'b0;
            deferred_count <= '0;
            issued         <= '0;
            if (range_count != '0) begin
              walk_state <= WALK_CLAIM;
            end else if (had_jobs[walk.subband]) begin
              walk_state    <= WALK_INVERSE;
              inverse_entry <= '{desc: '{subband: walk.subband, frame: walk.frame,
                                         spectrum: '0, empty: 1'b1},
                                 jobs: '0};
            end else begin
              walk_state <= WALK_IDLE;
            end
          end
        end

        WALK_CLAIM: begin
          if (!run) begin
            walk_state <= WALK_IDLE;
          end else if (pool_free) begin
            walk_state <= WALK_LIST;
            spectrum   <= pool_pick;
          end
        end

        WALK_LIST: begin
          if (!run) begin
            walk_state <= WALK_CLOSE;
          end else if (list_read) begin
            walk_state <= WALK_DECIDE;
            position   <= position + 1'b1;
            remaining  <= remaining - 1'b1;
          end else if (deferred_count != '0) begin
            position   <= walk_start;
            remaining  <= walk_length;
            retry_pass <= 1'b1;
          end else begin
            walk_state    <= WALK_INVERSE;
            inverse_entry <= '{desc: '{subband: walk.subband, frame: walk.frame,
                                       spectrum: spectrum, empty: 1'b0},
                               jobs: issued};
          end
        end

        // A busy channel is passed over and taken on a retry pass
        WALK_DECIDE: begin
          if (read_back) begin
            channel <= list_channel;
            if (entry_read) begin
              walk_state <= WALK_ENTRY;
              if (retry_pass) begin
                deferred[list_channel] <= 1'b0;
                deferred_count         <= deferred_count - 1'b1;
              end
            end else begin
              walk_state <= WALK_LIST;
              if (!retry_pass) begin
                deferred[list_channel] <= 1'b1;
                deferred_count         <= deferred_count + 1'b1;
              end
            end
          end
        end

        WALK_ENTRY: begin
          if (read_back) begin
            walk_state <= WALK_LOAD;
            entry_hold <= entry;
          end
        end

        WALK_LOAD: begin
          if (!run) begin
            walk_state <= WALK_CLOSE;
          end else if (issue_load) begin
            walk_state <= WALK_LIST;
            issued     <= issued + 1'b1;
          end
        end

        // RUN fell during the walk. Jobs already issued keep their spectrum
        // and its inverse job, and an unused spectrum goes back to the pool.
        WALK_CLOSE: begin
          deferred       <= '0;
          deferred_count <= '0;
          if (issued == '0) begin
            walk_state <= WALK_IDLE;
          end else begin
            walk_state    <= WALK_INVERSE;
            inverse_entry <= '{desc: '{subband: walk.subband, frame: walk.frame,
                                       spectrum: spectrum, empty: 1'b0},
                               jobs: issued};
          end
        end

        default: begin
          if (inverse_push) begin
            walk_state                <= WALK_IDLE;
            had_jobs[walk.subband]    <= !inverse_entry.desc.empty;
          end
        end
      endcase

      // The sub-band buffer forgets its tails at a RUN rise
      if (run_rise) begin
        had_jobs <= '0;
      end
    end
  end

  // The entry is steady from its read-back until the load
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.valid <= 1'b0;
      job.desc  <= '0;
    end else begin
      if (job.valid && job.ready) begin
        job.valid <= 1'b0;
      end
      if (issue_load) begin
        job.valid <= 1'b1;
        job.desc  <= '{channel:    channel,
                       frame:      walk.frame,
                       subband:    walk.subband,
                       spectrum:   spectrum,
                       bin_offset: entry_hold.bin_offset,
                       profile:    entry_hold.profile,
                       fine_freq:  entry_hold.fine_freq,
                       gain:       entry_hold.gain,
                       rate_step:  entry_hold.rate_step,
                       mod:        entry_hold.mod,
                       restart:    issue_restart};
      end
    end
  end

  // The walk has chosen the channel by its sub-band and enable
  assign unused_entry = ^{entry_hold.enable, entry_hold.subband};

  // Loads at least TX_CHANNEL_JOB_CLOCKS apart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pace <= PACE_W'(TX_CHANNEL_JOB_CLOCKS);
    end else if (issue_load) begin
      pace <= PACE_W'(1);
    end else if (!pace_done) begin
      pace <= pace + 1'b1;
    end
  end

  // ===========================================================================
  // In-flight marks and pool
  // ===========================================================================

  // The counts take a done report a clock after the in-flight mark, from a
  // register at the port, to keep the port's hold buffers off the count at WC.
  // No job of the channel loads in between, so the lookup still finds its plan.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_held         <= 1'b0;
      done_held_channel <= '0;
    end else begin
      done_held         <= done.valid;
      done_held_channel <= done.channel;
    end
  end

  // Both counts are formed before the done lookup settles, so the lookup
  // reaches the count through a select alone and not through the adder
  assign done_plan = flight_plan[done_held_channel];

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_flight
    assign flight_kept[buffer] = flight_count[buffer] + FLIGHT_W'(issue_load && (walk.plan == 1'(buffer)));
    assign flight_less[buffer] = flight_kept[buffer] - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight       <= '0;
      flight_plan     <= '0;
      flight_count[0] <= '0;
      flight_count[1] <= '0;
      pool_held       <= '0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        flight_count[buffer] <= (done_held && (done_plan == 1'(buffer))) ? flight_less[buffer]
                                                                         : flight_kept[buffer];
      end
      if (done.valid) begin
        in_flight[done.channel] <= 1'b0;
      end
      if (issue_load) begin
        in_flight[channel]   <= 1'b1;
        flight_plan[channel] <= walk.plan;
      end

      if (inverse.release_valid) begin
        pool_held[inverse.release_spectrum] <= 1'b0;
      end
      if (pool_claim) begin
        pool_held[pool_pick] <= 1'b1;
      end
      if (pool_unclaim) begin
        pool_held[spectrum] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Inverse queue
  // ===========================================================================

  inverse_entry_t           inverse_queue [INVERSE_QUEUE_DEPTH];
  logic [INVERSE_PTR_W-1:0] inverse_head;
  logic [INVERSE_PTR_W-1:0] inverse_tail;
  logic [INVERSE_PTR_W:0]   inverse_count;
  logic                     inverse_pop;

  assign inverse_full = (inverse_count == (INVERSE_PTR_W + 1)'(INVERSE_QUEUE_DEPTH));
  assign inverse_pop  = (inverse_count != '0) && (!inverse.valid || inverse.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inverse_head  <= '0;
      inverse_tail  <= '0;
      inverse_count <= '0;
      inverse.valid <= 1'b0;
      inverse.desc  <= '0;
      inverse.jobs  <= '0;
      for (int index = 0; index < INVERSE_QUEUE_DEPTH; index++) begin
        inverse_queue[index] <= '0;
      end
    end else begin
      if (inverse_push) begin
        inverse_queue[inverse_tail] <= inverse_entry;
        inverse_tail                <= inverse_tail + 1'b1;
      end
      if (inverse.valid && inverse.ready) begin
        inverse.valid <= 1'b0;
      end
      if (inverse_pop) begin
        inverse.valid <= 1'b1;
        inverse.desc  <= inverse_queue[inverse_head].desc;
        inverse.jobs  <= inverse_queue[inverse_head].jobs;
        inverse_head  <= inverse_head + 1'b1;
      end
      inverse_count <= inverse_count + (INVERSE_PTR_W + 1)'(inverse_push)
                                     - (INVERSE_PTR_W + 1)'(inverse_pop);
    end
  end

  // ===========================================================================
  // Plan use and idle
  // ===========================================================================

  logic walking;

  assign walking = (walk_state != WALK_IDLE);

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_plan_busy
    assign plan_busy[buffer] = slot_plan_queued[buffer]
                            || (walking && (walk.plan == 1'(buffer)))
                            || (flight_count[buffer] != '0);
  end

  assign idle = (slot_count == '0) && !walking && (flight_count[0] == '0)
             && (flight_count[1] == '0) && !job.valid && (inverse_count == '0) && !inverse.valid
             && (pool_held == '0);

endmodule
