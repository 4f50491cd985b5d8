// =============================================================================
// gdc_run_control.sv : run, drain and stop sequence of a bank
// =============================================================================

module gdc_run_control (
  input  logic clk,
  input  logic rst_n,
  input  logic run,
  input  logic drained,
  output logic restart,
  output logic active,
  output logic stopped
);

  typedef enum logic [1:0] {
    RUN_IDLE,
    RUN_ACTIVE,
    RUN_DRAIN
  } run_state_e;

  run_state_e state;

  assign restart = (state == RUN_IDLE) && run;
  assign active  = (state == RUN_ACTIVE);
  assign stopped = (state == RUN_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= RUN_IDLE;
    end else begin
      case (state)
        RUN_IDLE: begin
          if (run) begin
            state <= RUN_ACTIVE;
          end
        end
        RUN_ACTIVE: begin
          if (!run) begin
            state <= RUN_DRAIN;
          end
        end
        default: begin
          if (drained) begin
            state <= RUN_IDLE;
          end
        end
      endcase
    end
  end

endmodule
