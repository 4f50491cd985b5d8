// =============================================================================
// gdc_tx_scheduler_admit.sv : admission load check of a transmit plan
// =============================================================================

module gdc_tx_scheduler_admit
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
#(
  parameter int POOL   = TX_POOL,
  parameter int MARGIN = 6
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  run,
  input  logic                  start,
  input  logic                  apply,
  input  logic                  moved,
  input  logic [SUBBANDS-1:0]   active_subbands,
  output logic                  done,
  output logic                  rejected,
  output logic [SUBBAND_W-1:0]  offending,

  output logic [SUBBAND_W-1:0]  count_subband,
  input  logic [JOB_LIST_W-1:0] count
);

  // ===========================================================================
  // Model constants
  // ===========================================================================

  // Slots at the consumer's fastest rate, with the crowding of earlier ticks
  // taken from the deadline. The formal bank stub has no consumer and runs at
  // its fastest.
  localparam int LEAD_FRAMES     = TX_LEAD * TX_SLOT_PFB_FRAMES;
`ifdef GDC_FORMAL
  localparam int STEP_CLOCKS     = TX_SLOT_PFB_FRAMES * TX_PFB_FRAME_CLOCKS;
  localparam int DEADLINE_CLOCKS = LEAD_FRAMES * TX_PFB_FRAME_CLOCKS - 32;
`else
  localparam int STEP_CLOCKS     = TX_SLOT_PFB_FRAMES * TX_CONSUMER_PFB_CLOCKS;
  localparam int DEADLINE_CLOCKS = LEAD_FRAMES * TX_CONSUMER_PFB_CLOCKS - TX_BANK_AHEAD_CLOCKS - 32;
`endif
  localparam int READY_CLOCKS    = 32;
`ifdef GDC_FORMAL
  localparam int JOB_CLOCKS      = 12;
  localparam int WALK_CLOCKS     = 16;
  localparam int PLACE_CLOCKS    = 16;
  localparam int OUTPUT_CLOCKS   = 2 * TX_INVERSE_JOB_CLOCKS;
`else
  localparam int JOB_CLOCKS      = TX_CHANNEL_JOB_CLOCKS + 2;
  localparam int WALK_CLOCKS     = 0;
  localparam int PLACE_CLOCKS    = 576;
  localparam int OUTPUT_CLOCKS   = TX_INVERSE_JOB_CLOCKS + 64;
`endif
  localparam int INVERSE_CLOCKS  = TX_INVERSE_JOB_CLOCKS;

  localparam int LAP_CLOCKS = SLOTS * STEP_CLOCKS;
  localparam int TIME_W     = $clog2(4 * LAP_CLOCKS) + 1;
  localparam int STEP_W     = SUBBAND_W + 1;
  localparam int WORK_W     = $clog2(CHANNELS * JOB_CLOCKS + WALK_CLOCKS + 1);

  localparam logic [TIME_W-1:0] SLOT_TIME     = TIME_W'(STEP_CLOCKS);
  localparam logic [TIME_W-1:0] MARGIN_TIME   = TIME_W'(MARGIN * JOB_CLOCKS);
  localparam logic [TIME_W-1:0] PLACE_TIME    = TIME_W'(PLACE_CLOCKS);
  localparam logic [TIME_W-1:0] INVERSE_TIME  = TIME_W'(INVERSE_CLOCKS);
  localparam logic [TIME_W-1:0] COMPLETE_TIME = TIME_W'(INVERSE_CLOCKS + OUTPUT_CLOCKS);
  localparam logic [TIME_W:0]   ONE_LAP       = (TIME_W + 1)'(LAP_CLOCKS);
  localparam logic [TIME_W:0]   TWO_LAPS      = (TIME_W + 1)'(2 * LAP_CLOCKS);

  // Carried registers: the channel engine, the inverse engine and the pool
  localparam int CARRIED = POOL + 2;
  localparam int ENGINE  = POOL;
  localparam int INVERSE = POOL + 1;

  typedef enum logic [2:0] {
    ADMIT_IDLE,
    ADMIT_STEP,
    ADMIT_EXCESS,
    ADMIT_CLAMP,
    ADMIT_DONE
  } admit_state_e;

  function automatic logic [SUBBAND_W-1:0] reverse(input logic [SUBBAND_W-1:0] value);
    for (int bit_index = 0; bit_index < SUBBAND_W; bit_index++) begin
      reverse[bit_index] = value[SUBBAND_W-1-bit_index];
    end
  endfunction

  function automatic logic [TIME_W-1:0] later(input logic [TIME_W-1:0] first,
                                              input logic [TIME_W-1:0] second);
    return (first > second) ? first : second;
  endfunction

  admit_state_e        state;
  logic [2:0]          phase;
  logic [STEP_W-1:0]   step;
  logic                last_step;
  logic                lap_end;
  logic                from_carried;
  logic [SUBBANDS-1:0] flush_subbands;

  // Queue state. Entries 0 to POOL-1 are the pool releases, newest last, then
  // the channel engine and the inverse engine free times.
  logic [TIME_W-1:0]      queue      [CARRIED];
  logic [TIME_W-1:0]      next_queue [CARRIED];
  logic [TIME_W-1:0]      carried    [CARRIED];
  logic [TIME_W-1:0]      admitted   [CARRIED];
  logic [TIME_W-1:0]      lap_queue  [CARRIED];
  logic signed [TIME_W:0] lap_excess [CARRIED];
  logic signed [TIME_W:0] end_excess [CARRIED];

  // Step values
  logic                step_active;
  logic                step_flush;
  logic [WORK_W-1:0]   step_work;
  logic [TIME_W-1:0]   ready_time;
  logic [TIME_W-1:0]   deadline_time;
  logic [TIME_W-1:0]   engine_begin;
  logic [TIME_W-1:0]   walk_begin;
  logic [TIME_W-1:0]   jobs_end;
  logic [TIME_W-1:0]   inverse_ready;
  logic [TIME_W-1:0]   inverse_begin;
  logic [TIME_W-1:0]   inverse_end;
  logic [TIME_W-1:0]   complete_time;
  logic                late;

  assign last_step     = (step == STEP_W'(2 * SLOTS - 1));
  assign lap_end       = (step == STEP_W'(SLOTS - 1));
  assign count_subband = reverse(step[SUBBAND_W-1:0]);
  assign inverse_end   = inverse_begin + INVERSE_TIME;
  assign complete_time = inverse_begin + COMPLETE_TIME;
  assign late          = step_active && (complete_time > deadline_time);

  // ===========================================================================
  // Count fetch
  // ===========================================================================

  // The count of a step's sub-band returns in phase 1 and its work is steady
  // from phase 2 on. An empty step charges an empty inverse job only in the
  // first lap of a switch, for a sub-band that the active plan leaves.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_active <= 1'b0;
      step_flush  <= 1'b0;
      step_work   <= '0;
    end else begin
      step_active <= (count != '0);
      step_flush  <= (count == '0) && from_carried && !step[SUBBAND_W] && flush_subbands[count_subband];
      step_work   <= WORK_W'(count) * WORK_W'(JOB_CLOCKS) + WORK_W'(WALK_CLOCKS);
    end
  end

  // ===========================================================================
  // Steps
  // ===========================================================================

  always_comb begin
    for (int index = 0; index < POOL - 1; index++) begin
      next_queue[index] = step_active ? queue[index+1] : queue[index];
    end
    next_queue[POOL-1]  = step_active ? inverse_end : queue[POOL-1];
    next_queue[ENGINE]  = step_active ? jobs_end : queue[ENGINE];
    next_queue[INVERSE] = (step_active || step_flush) ? inverse_end : queue[INVERSE];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= ADMIT_IDLE;
      phase          <= '0;
      step           <= '0;
      from_carried   <= 1'b0;
      flush_subbands <= '0;
      done           <= 1'b0;
      rejected       <= 1'b0;
      offending      <= '0;
      ready_time     <= '0;
      deadline_time  <= '0;
      engine_begin   <= '0;
      walk_begin     <= '0;
      jobs_end       <= '0;
      inverse_ready  <= '0;
      inverse_begin  <= '0;
      for (int index = 0; index < CARRIED; index++) begin
        queue[index]      <= '0;
        carried[index]    <= '0;
        admitted[index]   <= '0;
        lap_queue[index]  <= '0;
        lap_excess[index] <= '0;
        end_excess[index] <= '0;
      end
    end else begin
      done <= 1'b0;

      case (state)
        ADMIT_IDLE: begin
          if (start) begin
            state          <= ADMIT_STEP;
            phase          <= '0;
            step           <= '0;
            rejected       <= 1'b0;
            offending      <= '0;
            from_carried   <= run;
            flush_subbands <= active_subbands;
            ready_time     <= TIME_W'(READY_CLOCKS);
            deadline_time  <= TIME_W'(DEADLINE_CLOCKS);
            for (int index = 0; index < CARRIED; index++) begin
              queue[index] <= run ? carried[index] : '0;
            end
            if (run && moved) begin
              queue[ENGINE] <= carried[ENGINE] + MARGIN_TIME;
            end
          end
        end

        // Phases 0 and 1 bring the count. The walk waits for the engine and
        // for the pool release of POOL blocks before, and the inverse job
        // for its spectrum and the inverse engine.
        ADMIT_STEP: begin
          phase <= phase + 1'b1;
          case (phase)
            3'd2: engine_begin  <= later(ready_time, queue[ENGINE]);
            3'd3: walk_begin    <= step_active ? later(engine_begin, queue[0]) : engine_begin;
            3'd4: jobs_end      <= walk_begin + TIME_W'(step_work);
            3'd5: inverse_ready <= step_active ? (jobs_end + PLACE_TIME) : ready_time;
            3'd6: inverse_begin <= later(inverse_ready, queue[INVERSE]);
            3'd7: begin
              if (late) begin
                state     <= ADMIT_DONE;
                rejected  <= 1'b1;
                offending <= count_subband;
              end else begin
                for (int index = 0; index < CARRIED; index++) begin
                  queue[index] <= next_queue[index];
                  if (lap_end) begin
                    lap_queue[index] <= next_queue[index];
                  end
                end
                ready_time    <= ready_time + SLOT_TIME;
                deadline_time <= deadline_time + SLOT_TIME;
                step          <= step + 1'b1;
                if (last_step) begin
                  state <= ADMIT_EXCESS;
                end
              end
            end
            default: begin
            end
          endcase
        end

        // Carried state, relative to the frame boundary after each lap
        ADMIT_EXCESS: begin
          state <= ADMIT_CLAMP;
          for (int index = 0; index < CARRIED; index++) begin
            lap_excess[index] <= $signed({1'b0, lap_queue[index]}) - $signed(ONE_LAP);
            end_excess[index] <= $signed({1'b0, queue[index]}) - $signed(TWO_LAPS);
          end
        end

        ADMIT_CLAMP: begin
          state <= ADMIT_DONE;
          for (int index = 0; index < CARRIED; index++) begin
            if ((lap_excess[index] > end_excess[index]) && !lap_excess[index][TIME_W]) begin
              admitted[index] <= lap_excess[index][TIME_W-1:0];
            end else if (!end_excess[index][TIME_W]) begin
              admitted[index] <= end_excess[index][TIME_W-1:0];
            end else begin
              admitted[index] <= '0;
            end
          end
        end

        default: begin
          state <= ADMIT_IDLE;
          done  <= 1'b1;
        end
      endcase

      // The carried state is the active plan's, so an admitted plan's state
      // takes its place only when the plan is applied. A plan that a rise of
      // run makes the scheduler build again is never applied.
      if (apply) begin
        for (int index = 0; index < CARRIED; index++) begin
          carried[index] <= admitted[index];
        end
      end
    end
  end

endmodule
