// =============================================================================
// gdc_tx_input_arbiter.sv : record, job and retire slots of the pipeline
// =============================================================================

module gdc_tx_input_arbiter #(
  parameter int JOB_SLOTS    = 4,
  parameter int RUN_LIMIT    = 8,
  parameter int WINDOW       = 128,
  parameter int WINDOW_LIMIT = 16
) (
  input  logic                         clk,
  input  logic                         rst_n,

  input  logic                         retire_starving,
  input  logic                         retire_room,
  input  logic                         job_pending,
  input  logic                         job_room,

  output logic                         record_enable,
  output logic                         retire_slot,
  output logic                         job_slot,
  output logic [$clog2(JOB_SLOTS)-1:0] job_index,
  output logic                         job_start
);

  localparam int INDEX_W  = $clog2(JOB_SLOTS);
  localparam int RUN_W    = $clog2(RUN_LIMIT + 1);
  localparam int WINDOW_W = $clog2(WINDOW + 1);

  // ===========================================================================
  // Stolen clocks in the last WINDOW clocks and in the current run
  // ===========================================================================

  logic [WINDOW-1:0]   history;
  logic [WINDOW_W-1:0] window_count;
  logic [RUN_W-1:0]    run_count;
  logic                stolen;
  logic [WINDOW_W-1:0] window_now;
  logic [RUN_W-1:0]    run_now;
  logic                fits_job;
  logic                fits_retire;

  assign stolen     = !record_enable;
  assign window_now = window_count - WINDOW_W'(history[WINDOW-1]) + WINDOW_W'(stolen);
  assign run_now    = stolen ? run_count + RUN_W'(1) : '0;

  // The checks look back over the whole window, which is stricter than the
  // window ending at the last slot granted, so a grant never breaks a limit
  assign fits_job    = (32'(window_now) + JOB_SLOTS <= WINDOW_LIMIT)
                    && (32'(run_now) + JOB_SLOTS <= RUN_LIMIT);
  assign fits_retire = (32'(window_now) + 1 <= WINDOW_LIMIT)
                    && (32'(run_now) + 1 <= RUN_LIMIT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history      <= '0;
      window_count <= '0;
      run_count    <= '0;
    end else begin
      history      <= {history[WINDOW-2:0], stolen};
      window_count <= window_now;
      run_count    <= run_now;
    end
  end

  // ===========================================================================
  // Slot of the next clock
  // ===========================================================================

  logic                job_continues;
  logic                grant_retire;
  logic [INDEX_W-1:0]  next_index;

  assign job_continues = job_slot && (job_index != INDEX_W'(JOB_SLOTS - 1));
  assign grant_retire  = !job_continues && retire_starving && retire_room && fits_retire;
  assign job_start     = !job_continues && !grant_retire && job_pending && job_room && fits_job;
  assign next_index    = job_continues ? job_index + INDEX_W'(1) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_enable <= 1'b1;
      retire_slot   <= 1'b0;
      job_slot      <= 1'b0;
      job_index     <= '0;
    end else begin
      record_enable <= !(job_continues || grant_retire || job_start);
      retire_slot   <= grant_retire;
      job_slot      <= job_continues || job_start;
      job_index     <= next_index;
    end
  end

endmodule
