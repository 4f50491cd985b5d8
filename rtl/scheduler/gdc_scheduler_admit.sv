// =============================================================================
// gdc_scheduler_admit.sv : admission load check of a new plan
// =============================================================================

module gdc_scheduler_admit
  import gdc_pkg::*;
#(
  parameter int POOL   = SPEC_POOL,
  parameter int MARGIN = RETRY_MARGIN_H
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  run,
  input  logic                  start,
  input  logic                  moved,
  output logic                  done,
  output logic                  rejected,
  output logic [SUBBAND_W-1:0]  offending,

  output logic [SUBBAND_W-1:0]  count_subband,
  input  logic [JOB_LIST_W-1:0] count
);

  localparam int LAP_CLOCKS = SLOTS * ADMIT_SLOT_CLOCKS;
  localparam int TIME_W     = $clog2(4 * LAP_CLOCKS) + 1;
  localparam int STEP_W     = SUBBAND_W + 1;
  localparam int WORK_W     = $clog2(CHANNELS * ADMIT_JOB_CLOCKS + ADMIT_WALK_CLOCKS + 1);

  localparam logic [TIME_W-1:0] SLOT_TIME   = TIME_W'(ADMIT_SLOT_CLOCKS);
  localparam logic [TIME_W-1:0] MARGIN_TIME = TIME_W'(MARGIN * ADMIT_JOB_CLOCKS);
  localparam logic [TIME_W:0]   ONE_LAP     = (TIME_W + 1)'(LAP_CLOCKS);
  localparam logic [TIME_W:0]   TWO_LAPS    = (TIME_W + 1)'(2 * LAP_CLOCKS);

  typedef enum logic [2:0] {
    ADMIT_IDLE,
    ADMIT_PRIME,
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

  admit_state_e        state;
  logic                phase;
  logic [STEP_W-1:0]   fetch_step;
  logic [STEP_W-1:0]   step;
  logic                last_step;
  logic                lap_end;

  // Queue state, newest release last
  logic [TIME_W-1:0]   release_time [POOL];
  logic [TIME_W-1:0]   next_release [POOL];
  logic [TIME_W-1:0]   engine_free;
  logic [TIME_W-1:0]   carried      [POOL];
  logic [TIME_W-1:0]   lap_release  [POOL];
  logic signed [TIME_W:0] lap_excess [POOL];
  logic signed [TIME_W:0] end_excess [POOL];

  // Step inputs and results
  logic [TIME_W-1:0]   claim_time;
  logic [TIME_W-1:0]   ready_time;
  logic                step_active;
  logic [WORK_W-1:0]   step_work;
  logic [TIME_W-1:0]   walk_begin;
  logic [TIME_W-1:0]   walk_end;
  logic                overrun;

  assign last_step     = (step == STEP_W'(2 * SLOTS - 1));
  assign lap_end       = (step == STEP_W'(SLOTS - 1));
  assign count_subband = reverse(fetch_step[SUBBAND_W-1:0]);

  // ===========================================================================
  // Count fetch
  // ===========================================================================

  // The address of step k is held through step k - 1. Its count returns a
  // clock later, and the work formed from it is steady through both clocks
  // of step k.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_active <= 1'b0;
      step_work   <= '0;
    end else begin
      step_active <= (count != '0);
      step_work   <= WORK_W'(count) * WORK_W'(ADMIT_JOB_CLOCKS) + WORK_W'(ADMIT_WALK_CLOCKS);
    end
  end

  // ===========================================================================
  // Steps
  // ===========================================================================

  assign walk_end = walk_begin + TIME_W'(step_work);

  always_comb begin
    for (int index = 0; index < POOL - 1; index++) begin
      next_release[index] = step_active ? release_time[index+1] : release_time[index];
    end
    next_release[POOL-1] = step_active ? walk_end : release_time[POOL-1];
  end

  // Phase 0 tests the claim and picks the walk start, phase 1 adds the work
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= ADMIT_IDLE;
      phase       <= 1'b0;
      fetch_step  <= '0;
      step        <= '0;
      done        <= 1'b0;
      rejected    <= 1'b0;
      offending   <= '0;
      claim_time  <= '0;
      ready_time  <= '0;
      engine_free <= '0;
      walk_begin  <= '0;
      overrun     <= 1'b0;
      for (int index = 0; index < POOL; index++) begin
        release_time[index] <= '0;
        lap_release[index]  <= '0;
        lap_excess[index]   <= '0;
        end_excess[index]   <= '0;
        carried[index]      <= '0;
      end
    end else begin
      done <= 1'b0;

      case (state)
        ADMIT_IDLE: begin
          if (start) begin
            state      <= ADMIT_PRIME;
            phase      <= 1'b0;
            fetch_step <= '0;
            step       <= '0;
            rejected   <= 1'b0;
            offending  <= '0;
            overrun    <= 1'b0;
            claim_time <= TIME_W'(ADMIT_CLAIM_CLOCKS);
            ready_time <= TIME_W'(ADMIT_READY_CLOCKS);
            for (int index = 0; index < POOL; index++) begin
              release_time[index] <= run ? carried[index] : '0;
            end
            if (!run) begin
              engine_free <= '0;
            end else if (moved && (carried[POOL-1] != '0)) begin
              engine_free <= carried[POOL-1] + MARGIN_TIME;
            end else begin
              engine_free <= carried[POOL-1];
            end
          end
        end

        // Two clocks bring the work of step 0
        ADMIT_PRIME: begin
          phase <= !phase;
          if (phase) begin
            state      <= ADMIT_STEP;
            fetch_step <= fetch_step + 1'b1;
          end
        end

        ADMIT_STEP: begin
          phase <= !phase;
          if (!phase) begin
            overrun    <= step_active && (release_time[0] > claim_time);
            walk_begin <= (ready_time > engine_free) ? ready_time : engine_free;
          end else if (overrun) begin
            state     <= ADMIT_DONE;
            rejected  <= 1'b1;
            offending <= reverse(step[SUBBAND_W-1:0]);
          end else begin
            for (int index = 0; index < POOL; index++) begin
              release_time[index] <= next_release[index];
              if (lap_end) begin
                lap_release[index] <= next_release[index];
              end
            end
            if (step_active) begin
              engine_free <= walk_end;
            end
            claim_time <= claim_time + SLOT_TIME;
            ready_time <= ready_time + SLOT_TIME;
            step       <= step + 1'b1;
            fetch_step <= fetch_step + 1'b1;
            if (last_step) begin
              state <= ADMIT_EXCESS;
            end
          end
        end

        // Carried state, relative to the frame boundary after each lap
        ADMIT_EXCESS: begin
          state <= ADMIT_CLAMP;
          for (int index = 0; index < POOL; index++) begin
            lap_excess[index] <= $signed({1'b0, lap_release[index]}) - $signed(ONE_LAP);
            end_excess[index] <= $signed({1'b0, release_time[index]}) - $signed(TWO_LAPS);
          end
        end

        ADMIT_CLAMP: begin
          state <= ADMIT_DONE;
          for (int index = 0; index < POOL; index++) begin
            if ((lap_excess[index] > end_excess[index]) && !lap_excess[index][TIME_W]) begin
              carried[index] <= lap_excess[index][TIME_W-1:0];
            end else if (!end_excess[index][TIME_W]) begin
              carried[index] <= end_excess[index][TIME_W-1:0];
            end else begin
              carried[index] <= '0;
            end
          end
        end

        default: begin
          state <= ADMIT_IDLE;
          done  <= 1'b1;
        end
      endcase
    end
  end

endmodule
