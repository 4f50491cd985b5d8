// =============================================================================
// tb_top_pkg.sv : shared state of the top-level testbenches
// =============================================================================

package tb_top_pkg;

  // ===========================================================================
  // Vector files
  // ===========================================================================

  function automatic string vector_path(string file);
    string directory;
    string test;
    if (!$value$plusargs("vectors=%s", directory)) directory = "build/top/vectors";
    if (!$value$plusargs("test=%s", test)) test = "firmware_example";
    return {directory, "/", test, "/", file};
  endfunction

  function automatic int open_vector(string file);
    int fd;
    fd = $fopen(vector_path(file), "r");
    if (fd == 0) $fatal(1, "cannot open %s", vector_path(file));
    return fd;
  endfunction

  // ===========================================================================
  // Run state
  // ===========================================================================

  // Phase of the run, advanced by the test at each reset
  int phase;

  // Checks start with the first reset, because a random power-up state may break them before
  bit checks_on;

  // ===========================================================================
  // Stream monitor results, per observation point
  // ===========================================================================

  localparam int POINT_MF   = 0;
  localparam int POINT_COND = 1;

  int jobs_checked[2][2];
  int stream_errors[2];

  // ===========================================================================
  // Spectrum pool
  // ===========================================================================

  // The no-overrun check holds only while the source keeps to the rate that
  // the load check allows for
  bit pool_check_on;
  int pool_overruns;

  // ===========================================================================
  // Scheduler slots and events
  // ===========================================================================

  // Clocks counted by the event monitor, the last slot start, and the clock
  // of every overrun and rejected-commit event as the scheduler posts it
  longint unsigned scheduler_clock;
  int              slot_started = -1;
  int              frame_started = -1;
  longint unsigned slot_start_clock;
  longint unsigned overrun_posts[$];
  longint unsigned rejected_posts[$];

endpackage
