// =============================================================================
// gdc_profile_port.sv : profile memory with a low-priority access port
// =============================================================================

module gdc_profile_port
  import gdc_pkg::*;
#(
  parameter  int DEPTH       = PROFILES * PROFILE_BINS,
  parameter  int WIDTH       = PROFILE_COEF_W,
  parameter  bit SIGNED_READ = 1'b0,
  localparam int ADDR_W      = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              read_valid,
  input  logic [ADDR_W-1:0] read_address,
  output logic [WIDTH-1:0]  read_data,
  output logic              waiting,
  gdc_access_if.completer   access
);

  typedef enum logic [1:0] {
    ACCESS_IDLE,
    ACCESS_READ,
    ACCESS_DONE
  } access_state_e;

  access_state_e             access_state;
  logic                      access_start;
  logic                      access_in_range;
  logic                      access_return;
  logic [RAM_READ_LATENCY:0] access_wait;

  // Datapath reads take priority, so an access waits for a clock without one
  assign access_in_range = (32'(access.index) < DEPTH);
  assign waiting         = (access_state == ACCESS_IDLE) && access.req;
  assign access_start    = rst_n && waiting && !read_valid;
  assign access_return   = (access_state == ACCESS_READ) && access_wait[RAM_READ_LATENCY-1];

  gdc_ram_sp #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .MACRO ("256x32")
  ) u_profile_ram (
    .clk        (clk),
    .enable     (read_valid || (access_start && access_in_range)),
    .write      (!read_valid && access.write),
    .address    (read_valid ? read_address : ADDR_W'(access.index)),
    .write_data (access.wdata[WIDTH-1:0]),
    .read_data  (read_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_state <= ACCESS_IDLE;
      access_wait  <= '0;
    end else begin
      case (access_state)
        ACCESS_IDLE: begin
          if (access_start) begin
            access_state <= (access.write || !access_in_range) ? ACCESS_DONE : ACCESS_READ;
            access_wait  <= (RAM_READ_LATENCY + 1)'(1);
          end
        end
        ACCESS_READ: begin
          access_wait <= access_wait << 1;
          if (access_wait[RAM_READ_LATENCY-1]) begin
            access_state <= ACCESS_DONE;
          end
        end
        default: begin
          access_state <= ACCESS_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access.done <= 1'b0;
    end else begin
      access.done <= (access_start && (access.write || !access_in_range)) || access_return;
    end
  end

  always_ff @(posedge clk) begin
    if (access_start) begin
      access.error <= !access_in_range;
      access.rdata <= '0;
    end else if (access_return) begin
      access.rdata <= SIGNED_READ ? access.DATA_W'($signed(read_data))
                                  : access.DATA_W'(read_data);
    end
  end

endmodule
