// =============================================================================
// gdc_scheduler_issue.sv : spectrum walks and channel-job issue
// =============================================================================

module gdc_scheduler_issue
  import gdc_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,

  // Forward jobs started by the slot decision
  input  logic                      forward_push,
  input  logic                      forward_plan,
  input  logic [SUBBAND_W-1:0]      forward_subband,
  input  logic [FRAME_NUMBER_W-1:0] forward_frame,
  gdc_spectrum_if.scheduler         spectrum,
  output logic                      overrun_valid,
  output logic [SUBBAND_W-1:0]      overrun_subband,
  output logic [FRAME_NUMBER_W-1:0] overrun_frame,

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
  input  chan_entry_t               entry,

  // Job issue and restart marks
  gdc_credit_if.scheduler           credit,
  gdc_job_if.source                 job,
  output logic                      issue_load,
  output logic [CHANNEL_W-1:0]      issue_channel,
  output logic                      issue_plan,
  input  logic                      issue_restart,

  output logic [1:0]                plan_busy,
  output logic                      idle
);

  localparam int PLAN_READ_LATENCY = RAM_READ_LATENCY + 1;
  localparam int FORWARD_PTR_W     = $clog2(FWD_QUEUE_DEPTH);
  localparam int WALK_PTR_W        = $clog2(SPEC_POOL);
  localparam int ISSUE_PTR_W       = $clog2(ISSUE_QUEUE_DEPTH);
  localparam int OUTSTANDING_W     = $clog2(FWD_QUEUE_DEPTH + SPEC_POOL + ISSUE_QUEUE_DEPTH + 2) + 1;
  localparam int CREDIT_W          = $clog2(ENGINE_SLOTS + 1);
  localparam int SPACING_W         = $clog2(CHANNEL_JOB_CLOCKS + 1);

  typedef struct packed {
    logic                      plan;
    logic [SUBBAND_W-1:0]      subband;
    logic [FRAME_NUMBER_W-1:0] frame;
  } forward_t;

  typedef struct packed {
    logic                      plan;
    logic [SPEC_BUF_W-1:0]     spectrum;
    logic [SUBBAND_W-1:0]      subband;
    logic [FRAME_NUMBER_W-1:0] frame;
    logic                      overload;
  } walk_t;

  typedef struct packed {
    walk_t                     walk;
    logic                      retry;
    logic                      final_position;
  } list_tag_t;

  typedef struct packed {
    walk_t                     walk;
    logic [CHANNEL_W-1:0]      channel;
    logic                      last;
  } entry_tag_t;

  typedef struct packed {
    walk_t                     walk;
    logic [CHANNEL_W-1:0]      channel;
    chan_entry_t               entry;
    logic                      last;
  } issue_t;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_INDEX,
    WALK_LIST,
    WALK_DRAIN
  } walk_state_e;

  // ===========================================================================
  // Forward jobs awaiting their spectrum
  // ===========================================================================

  forward_t                 forward_queue [FWD_QUEUE_DEPTH];
  logic [FORWARD_PTR_W-1:0] forward_head;
  logic [FORWARD_PTR_W-1:0] forward_tail;
  logic [FORWARD_PTR_W:0]   forward_count;
  forward_t                 forward_oldest;
  logic                     forward_pop;

  assign forward_oldest = forward_queue[forward_head];
  assign forward_pop    = (spectrum.complete || spectrum.overrun) && (forward_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_head  <= '0;
      forward_tail  <= '0;
      forward_count <= '0;
      for (int entry_index = 0; entry_index < FWD_QUEUE_DEPTH; entry_index++) begin
        forward_queue[entry_index] <= '0;
      end
    end else begin
      if (forward_push) begin
        forward_queue[forward_tail] <= '{plan: forward_plan, subband: forward_subband,
                                         frame: forward_frame};
        forward_tail <= forward_tail + 1'b1;
      end
      if (forward_pop) begin
        forward_head <= forward_head + 1'b1;
      end
      forward_count <= forward_count + (FORWARD_PTR_W + 1)'(forward_push)
                     - (FORWARD_PTR_W + 1)'(forward_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overrun_valid   <= 1'b0;
      overrun_subband <= '0;
      overrun_frame   <= '0;
    end else begin
      overrun_valid   <= spectrum.overrun && (forward_count != '0);
      overrun_subband <= forward_oldest.subband;
      overrun_frame   <= forward_oldest.frame;
    end
  end

  // ===========================================================================
  // Complete spectra awaiting their walk
  // ===========================================================================

  walk_t                 walk_queue [SPEC_POOL];
  logic [WALK_PTR_W-1:0] walk_head;
  logic [WALK_PTR_W-1:0] walk_tail;
  logic [WALK_PTR_W:0]   walk_count;
  logic                  walk_push;
  logic                  walk_pop;

  assign walk_push = spectrum.complete && (forward_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_head  <= '0;
      walk_tail  <= '0;
      walk_count <= '0;
      for (int entry_index = 0; entry_index < SPEC_POOL; entry_index++) begin
        walk_queue[entry_index] <= '0;
      end
    end else begin
      if (walk_push) begin
        walk_queue[walk_tail] <= '{plan: forward_oldest.plan, spectrum: spectrum.buffer,
                                   subband: forward_oldest.subband,
                                   frame: forward_oldest.frame, overload: spectrum.overload};
        walk_tail <= walk_tail + 1'b1;
      end
      if (walk_pop) begin
        walk_head <= walk_head + 1'b1;
      end
      walk_count <= walk_count + (WALK_PTR_W + 1)'(walk_push) - (WALK_PTR_W + 1)'(walk_pop);
    end
  end

  // ===========================================================================
  // List walk
  // ===========================================================================

  walk_state_e                   walk_state;
  walk_t                         walk;
  logic [PLAN_READ_LATENCY-1:0]  index_wait;
  logic [CHANNEL_W-1:0]          walk_start;
  logic [JOB_LIST_W-1:0]         walk_length;
  logic [CHANNEL_W-1:0]          position;
  logic [JOB_LIST_W-1:0]         remaining;
  logic                          retry_pass;
  logic [JOB_LIST_W-1:0]         deferred_count;
  logic [CHANNELS-1:0]           deferred;
  logic [JOB_LIST_W-1:0]         list_outstanding;
  logic [ISSUE_PTR_W+1:0]        occupancy;
  logic [CHANNELS-1:0]           in_flight;
  logic                          issue_pop;

  assign walk_pop      = (walk_state == WALK_IDLE) && (walk_count != '0);
  assign index_read    = walk_pop;
  assign index_buffer  = walk_queue[walk_head].plan;
  assign index_subband = walk_queue[walk_head].subband;

  // Every list read holds a place in the issue queue until it is dropped or popped
  assign list_read     = (walk_state == WALK_LIST) && (remaining != '0)
                      && (occupancy < (ISSUE_PTR_W + 2)'(ISSUE_QUEUE_DEPTH));
  assign list_buffer   = walk.plan;
  assign list_position = position;

  // Decision on each listed channel
  logic [PLAN_READ_LATENCY-1:0] list_valid;
  list_tag_t                    list_tag [PLAN_READ_LATENCY];
  logic                         decide;
  list_tag_t                    decide_tag;
  logic                         channel_busy;
  logic                         channel_deferred;
  logic                         go;
  logic                         pass_over;
  logic                         retry_go;
  logic                         decide_last;

  assign decide           = list_valid[PLAN_READ_LATENCY-1];
  assign decide_tag       = list_tag[PLAN_READ_LATENCY-1];
  assign channel_busy     = in_flight[list_channel];
  assign channel_deferred = deferred[list_channel];
  assign pass_over        = decide && !decide_tag.retry && channel_busy;
  assign retry_go         = decide && decide_tag.retry && channel_deferred && !channel_busy;
  assign go               = (decide && !decide_tag.retry && !channel_busy) || retry_go;
  assign decide_last      = decide_tag.retry ? (deferred_count == JOB_LIST_W'(1))
                                             : (decide_tag.final_position && (deferred_count == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_state       <= WALK_IDLE;
      walk             <= '0;
      index_wait       <= '0;
      walk_start       <= '0;
      walk_length      <= '0;
      position         <= '0;
      remaining        <= '0;
      retry_pass       <= 1'b0;
      deferred_count   <= '0;
      deferred         <= '0;
      list_outstanding <= '0;
    end else begin
      index_wait <= {index_wait[PLAN_READ_LATENCY-2:0], walk_pop};

      case (walk_state)
        WALK_IDLE: begin
          if (walk_pop) begin
            walk_state <= WALK_INDEX;
            walk       <= walk_queue[walk_head];
          end
        end

        WALK_INDEX: begin
          if (index_wait[PLAN_READ_LATENCY-1]) begin
            walk_state  <= WALK_LIST;
            walk_start  <= range_start;
            walk_length <= range_count;
            position    <= range_start;
            remaining   <= range_count;
            retry_pass  <= 1'b0;
          end
        end

        WALK_LIST: begin
          if (list_read) begin
            position  <= position + 1'b1;
            remaining <= remaining - 1'b1;
          end
          if (remaining == '0) begin
            walk_state <= WALK_DRAIN;
          end
        end

        default: begin
          if (list_outstanding == '0) begin
            if (deferred_count != '0) begin
              walk_state <= WALK_LIST;
              position   <= walk_start;
              remaining  <= walk_length;
              retry_pass <= 1'b1;
            end else begin
              walk_state <= WALK_IDLE;
            end
          end
        end
      endcase

      list_outstanding <= list_outstanding + JOB_LIST_W'(list_read) - JOB_LIST_W'(decide);

      if (pass_over) begin
        deferred[list_channel] <= 1'b1;
        deferred_count         <= deferred_count + 1'b1;
      end else if (retry_go) begin
        deferred[list_channel] <= 1'b0;
        deferred_count         <= deferred_count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_valid <= '0;
      for (int stage = 0; stage < PLAN_READ_LATENCY; stage++) begin
        list_tag[stage] <= '0;
      end
    end else begin
      list_valid  <= {list_valid[PLAN_READ_LATENCY-2:0], list_read};
      list_tag[0] <= '{walk: walk, retry: retry_pass,
                       final_position: (remaining == JOB_LIST_W'(1))};
      for (int stage = 1; stage < PLAN_READ_LATENCY; stage++) begin
        list_tag[stage] <= list_tag[stage-1];
      end
    end
  end

  // ===========================================================================
  // In-flight marks
  // ===========================================================================

  // The mark is taken at the decision, ahead of issue, so that the next
  // spectrum of the channel cannot pass it while it waits in the queue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      if (credit.valid) begin
        in_flight[credit.channel] <= 1'b0;
      end
      if (go) begin
        in_flight[list_channel] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Entry read
  // ===========================================================================

  logic                         decided;
  entry_tag_t                   decided_tag;
  logic [PLAN_READ_LATENCY-1:0] entry_valid;
  entry_tag_t                   entry_tag [PLAN_READ_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided     <= 1'b0;
      decided_tag <= '0;
      entry_valid <= '0;
      for (int stage = 0; stage < PLAN_READ_LATENCY; stage++) begin
        entry_tag[stage] <= '0;
      end
    end else begin
      decided     <= go;
      decided_tag <= '{walk: decide_tag.walk, channel: list_channel, last: decide_last};
      entry_valid <= {entry_valid[PLAN_READ_LATENCY-2:0], decided};
      entry_tag[0] <= decided_tag;
      for (int stage = 1; stage < PLAN_READ_LATENCY; stage++) begin
        entry_tag[stage] <= entry_tag[stage-1];
      end
    end
  end

  assign entry_read    = decided;
  assign entry_buffer  = decided_tag.walk.plan;
  assign entry_channel = decided_tag.channel;

  // ===========================================================================
  // Issue queue
  // ===========================================================================

  issue_t                 issue_queue [ISSUE_QUEUE_DEPTH];
  logic [ISSUE_PTR_W-1:0] issue_head;
  logic [ISSUE_PTR_W-1:0] issue_tail;
  logic [ISSUE_PTR_W:0]   issue_count;
  logic                   issue_push;
  issue_t                 issue_oldest;

  assign issue_push   = entry_valid[PLAN_READ_LATENCY-1];
  assign issue_oldest = issue_queue[issue_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_head  <= '0;
      issue_tail  <= '0;
      issue_count <= '0;
      occupancy   <= '0;
      for (int entry_index = 0; entry_index < ISSUE_QUEUE_DEPTH; entry_index++) begin
        issue_queue[entry_index] <= '0;
      end
    end else begin
      if (issue_push) begin
        issue_queue[issue_tail] <= '{walk: entry_tag[PLAN_READ_LATENCY-1].walk,
                                     channel: entry_tag[PLAN_READ_LATENCY-1].channel,
                                     entry: entry,
                                     last: entry_tag[PLAN_READ_LATENCY-1].last};
        issue_tail <= issue_tail + 1'b1;
      end
      if (issue_pop) begin
        issue_head <= issue_head + 1'b1;
      end
      issue_count <= issue_count + (ISSUE_PTR_W + 1)'(issue_push) - (ISSUE_PTR_W + 1)'(issue_pop);
      occupancy   <= occupancy + (ISSUE_PTR_W + 2)'(list_read)
                   - (ISSUE_PTR_W + 2)'(decide && !go) - (ISSUE_PTR_W + 2)'(issue_pop);
    end
  end

  // ===========================================================================
  // Job output
  // ===========================================================================

  logic [CREDIT_W-1:0]      credits;
  logic [SPACING_W-1:0]     spacing;
  logic                     job_plan;
  logic                     handshake;
  logic                     last_handshake;

  assign handshake      = job.valid && job.ready;
  assign last_handshake = handshake && job.desc.last_of_spectrum;
  assign issue_pop      = (issue_count != '0) && (!job.valid || job.ready)
                       && (credits != '0) && (spacing == '0);
  assign issue_load     = issue_pop;
  assign issue_channel  = issue_oldest.channel;
  assign issue_plan     = issue_oldest.walk.plan;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.valid <= 1'b0;
      job.desc  <= '0;
      job_plan  <= 1'b0;
      credits   <= CREDIT_W'(ENGINE_SLOTS);
      spacing   <= '0;
    end else begin
      if (issue_pop) begin
        job.valid <= 1'b1;
        job.desc  <= '{channel:          issue_oldest.channel,
                       frame:            issue_oldest.walk.frame,
                       spectrum:         issue_oldest.walk.spectrum,
                       bin_offset:       issue_oldest.entry.bin_offset,
                       profile:          issue_oldest.entry.profile,
                       fine_freq:        issue_oldest.entry.fine_freq,
                       halfbands:        issue_oldest.entry.halfbands,
                       rate_step:        issue_oldest.entry.rate_step,
                       mod:              issue_oldest.entry.mod,
                       restart:          issue_restart,
                       overload:         issue_oldest.walk.overload,
                       last_of_spectrum: issue_oldest.last};
        job_plan  <= issue_oldest.walk.plan;
        spacing   <= SPACING_W'(CHANNEL_JOB_CLOCKS - 1);
      end else begin
        if (handshake) begin
          job.valid <= 1'b0;
        end
        if (spacing != '0) begin
          spacing <= spacing - 1'b1;
        end
      end
      credits <= credits - CREDIT_W'(issue_pop) + CREDIT_W'(credit.valid);
    end
  end

  // ===========================================================================
  // Plan buffer use
  // ===========================================================================

  // A forward job holds its plan buffer until its spectrum is dropped or the
  // last job of its walk has left.
  logic [OUTSTANDING_W-1:0] outstanding [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding[0] <= '0;
      outstanding[1] <= '0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        outstanding[buffer] <= outstanding[buffer]
          + OUTSTANDING_W'(forward_push && (forward_plan == 1'(buffer)))
          - OUTSTANDING_W'(spectrum.overrun && (forward_count != '0)
                           && (forward_oldest.plan == 1'(buffer)))
          - OUTSTANDING_W'(last_handshake && (job_plan == 1'(buffer)));
      end
    end
  end

  assign plan_busy[0] = (outstanding[0] != '0);
  assign plan_busy[1] = (outstanding[1] != '0);

  assign idle = (forward_count == '0) && (walk_count == '0) && (walk_state == WALK_IDLE)
             && (occupancy == '0) && !job.valid && (credits == CREDIT_W'(ENGINE_SLOTS));

endmodule
