// =============================================================================
// coverage.vlt : no line coverage in testbenches, checkers and binds
// =============================================================================

`verilator_config

// The coverage goal counts only the shipped RTL, and these lines were
// counted in every clock of every test.
coverage_off -file "dv/*"
coverage_off -file "*_checker.sv"
coverage_off -file "*_bind.sv"
