// =============================================================================
// tb_top_load_pkg.sv : shared state of the load testbench
// =============================================================================

package tb_top_load_pkg;

  // ===========================================================================
  // Vector files
  // ===========================================================================

  function automatic string vector_path(string file);
    string directory;
    string test;
    if (!$value$plusargs("vectors=%s", directory)) directory = "build/top_load/vectors";
    if (!$value$plusargs("case=%s", test) && !$value$plusargs("test=%s", test)) test = "selectivity";
    return {directory, "/", test, "/", file};
  endfunction

  function automatic int open_vector(string file);
    int fd;
    fd = $fopen(vector_path(file), "r");
    if (fd == 0) $fatal(1, "cannot open %s", vector_path(file));
    return fd;
  endfunction

  // ===========================================================================
  // Probe results
  // ===========================================================================

  localparam int PHASES = 2;

  int  jobs_checked[PHASES];
  int  sample_errors;

  // Per channel sums over the matched-filter output, in squared LSBs
  real signal_power[PHASES][int];
  real signal_count[PHASES][int];
  real twin_power[PHASES][int];
  real twin_error[PHASES][int];

endpackage
