// =============================================================================
// tb_tx_regs_unit.sv : access completer stub with random latency
// =============================================================================

module tb_tx_regs_unit (
  input logic             clk,
  input logic             rst_n,
  gdc_access_if.completer access
);

  int          max_latency = 0;
  int          last_latency = 0;
  bit          refuse = 1'b0;
  int          accesses = 0;
  int          last_index = -1;
  bit          last_write = 1'b0;
  logic [31:0] memory [int];

  int countdown = 0;
  bit busy = 1'b0;

  task automatic respond(input int index);
    access.done  <= 1'b1;
    access.error <= refuse;
    access.rdata <= '0;
    accesses++;
    last_index = index;
    last_write = access.write;
    if (!refuse) begin
      if (access.write) begin
        memory[index] = 32'(access.wdata);
      end else begin
        access.rdata <= memory.exists(index) ? memory[index] : 32'h0;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      access.done  <= 1'b0;
      access.error <= 1'b0;
      access.rdata <= '0;
      busy = 1'b0;
    end else begin
      access.done <= 1'b0;
      if (busy) begin
        if (countdown == 0) begin
          respond(int'(access.index));
          busy = 1'b0;
        end else begin
          countdown--;
        end
      end else if (access.req && !access.done) begin
        last_latency = $urandom_range(max_latency);
        if (last_latency == 0) begin
          respond(int'(access.index));
        end else begin
          busy      = 1'b1;
          countdown = last_latency - 1;
        end
      end
    end
  end

endmodule
