// =============================================================================
// gdc_profile_port_bind.sv : binds the profile access port checker
// =============================================================================

bind gdc_profile_port gdc_profile_port_checker #(
  .READ_LATENCY (gdc_pkg::RAM_READ_LATENCY)
) u_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .read_valid (read_valid),
  .waiting    (waiting),
  .start      (access_start),
  .in_range   (access_in_range),
  .write      (access.write),
  .done       (access.done),
  .error      (access.error)
);
