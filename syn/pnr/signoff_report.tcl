# =============================================================================
# signoff_report.tcl : worst and total slack at each corner
# =============================================================================

# The flow sources this file inside a procedure, so the names stay local
set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set channel [open $signoff_file w]
foreach corner $::env(CORNERS) {
  puts $channel "=== corner $corner"
  puts $channel [format "worst slack max %.2f" [worst_slack -max -corner $corner]]
  puts $channel [format "worst slack min %.2f" [worst_slack -min -corner $corner]]
  puts $channel [format "total slack max %.2f" [total_negative_slack -max -corner $corner]]
  puts $channel [format "total slack min %.2f" [total_negative_slack -min -corner $corner]]
}
puts $channel "=== end"
close $channel
