// =============================================================================
// tb_tx_top_fetch.sv : symbol input fetches seen by the RTL bench
// =============================================================================

module tb_tx_top_fetch_monitor
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input logic               clk,
  input logic               rst_n,
  input logic               fetch_valid,
  input logic               fetch_ready,
  input tx_job_desc_t       fetch_desc
);

  always @(posedge clk) begin
    if (rst_n && fetch_valid && fetch_ready) begin
      tb_tx_top_pkg::fetched_jobs.push_back({int'(fetch_desc.channel), int'(fetch_desc.frame)});
    end
  end

endmodule

bind gdc_tx_input tb_tx_top_fetch_monitor u_fetch_monitor (
  .clk         (clk),
  .rst_n       (rst_n),
  .fetch_valid (fetch.valid),
  .fetch_ready (fetch.ready),
  .fetch_desc  (fetch.desc)
);
