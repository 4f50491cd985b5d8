// =============================================================================
// gdc_eqy_pfb_coef.sv : both coefficient bank builds with flat ports
// =============================================================================

module gdc_eqy_pfb_coef
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input  logic                           clk,
  input  logic                           rst_n,

  // Receive front end
  input  logic                           rx_run,
  input  logic                           rx_stopped,
  input  logic                           rx_read_enable,
  input  logic [9:0]                     rx_read_row,
  output logic signed [PFB_COEF_W-1:0]   rx_coef [PFB_LANES],
  input  logic                           rx_req,
  input  logic                           rx_write,
  input  logic [PFB_COEF_INDEX_W-1:0]    rx_index,
  input  logic [REG_W-1:0]               rx_wdata,
  output logic                           rx_done,
  output logic [REG_W-1:0]               rx_rdata,
  output logic                           rx_error,

  // Synthesis bank
  input  logic                           tx_run,
  input  logic                           tx_stopped,
  input  logic                           tx_read_enable,
  input  logic [9:0]                     tx_read_row,
  output logic signed [TX_PFB_COEF_W-1:0] tx_coef [TX_BANK_LANES],
  input  logic                           tx_req,
  input  logic                           tx_write,
  input  logic [TX_PFB_COEF_INDEX_W-1:0] tx_index,
  input  logic [REG_W-1:0]               tx_wdata,
  output logic                           tx_done,
  output logic [REG_W-1:0]               tx_rdata,
  output logic                           tx_error
);

  gdc_access_if #(.INDEX_W(PFB_COEF_INDEX_W),    .DATA_W(REG_W)) rx_access (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PFB_COEF_INDEX_W), .DATA_W(REG_W)) tx_access (.clk(clk));

  // The register files read error only in a clock with done, so it is
  // presented the same way.
  assign rx_access.req   = rx_req;
  assign rx_access.write = rx_write;
  assign rx_access.index = rx_index;
  assign rx_access.wdata = rx_wdata;
  assign rx_done         = rx_access.done;
  assign rx_rdata        = rx_access.rdata;
  assign rx_error        = rx_access.done && rx_access.error;

  assign tx_access.req   = tx_req;
  assign tx_access.write = tx_write;
  assign tx_access.index = tx_index;
  assign tx_access.wdata = tx_wdata;
  assign tx_done         = tx_access.done;
  assign tx_rdata        = tx_access.rdata;
  assign tx_error        = tx_access.done && tx_access.error;

  gdc_pfb_coef u_rx_coef (
    .clk         (clk),
    .rst_n       (rst_n),
    .run         (rx_run),
    .stopped     (rx_stopped),
    .read_enable (rx_read_enable),
    .read_row    (rx_read_row),
    .coef        (rx_coef),
    .access      (rx_access)
  );

  gdc_pfb_coef #(
    .TAPS        (TX_BANK_TAPS),
    .LANES       (TX_BANK_LANES),
    .COEF_W      (TX_PFB_COEF_W),
    .SIGNED_READ (1'b1)
  ) u_tx_coef (
    .clk         (clk),
    .rst_n       (rst_n),
    .run         (tx_run),
    .stopped     (tx_stopped),
    .read_enable (tx_read_enable),
    .read_row    (tx_read_row),
    .coef        (tx_coef),
    .access      (tx_access)
  );

endmodule
