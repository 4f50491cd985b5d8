# =============================================================================
# synth.tcl : gatesyn synthesis of one top on ASAP7 slow corner
# =============================================================================

proc fail {message} {
  puts stderr "synth: $message"
  exit 2
}

# =============================================================================
# Arguments
# =============================================================================

lassign $argv top out_dir sdc
set lists   {}
set files   {}
set defines {}
set params  {}
set paths   20
set stages  ""
set threads 8

foreach {flag value} [lrange $argv 3 end] {
  switch -- $flag {
    -f       { lappend lists $value }
    -v       { lappend files $value }
    -D       { lappend defines $value }
    -G       { lappend params $value }
    -paths   { set paths $value }
    -stages  { set stages $value }
    -threads { set threads $value }
    default  { fail "unknown option $flag" }
  }
}
if {$top eq "" || $out_dir eq "" || $sdc eq ""} {
  fail "usage: TOP OUT_DIR SDC options"
}

# File lists hold paths from the repository root and +define+ lines
foreach list $lists {
  set channel [open $list r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[regexp {^\+define\+(.+)$} $line -> names]} {
      foreach name [split $names +] {
        if {$name ne ""} { lappend defines $name }
      }
    } else {
      lappend files $line
    }
  }
  close $channel
}

# =============================================================================
# Libraries
# =============================================================================

# Slow corner cells first, since the first library sets the time unit
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_libs [glob -nocomplain $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib]

read_liberty {*}$cell_libs {*}[lsort $macro_libs]
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# =============================================================================
# Design
# =============================================================================

set_design_rules -same_polarity
set_thread_count $threads

set read_options [list -top $top]
foreach name $defines {
  lappend read_options -define $name
}
foreach assignment $params {
  lappend read_options -parameter $assignment
}
read_rtl {*}$read_options {*}$files
link_design $top
read_sdc $sdc

# Inner stages guide the equivalence checker
if {$stages eq ""} {
  synthesize
} else {
  synthesize -stages $stages
}

file mkdir $out_dir
write_netlist $out_dir/$top.v

# =============================================================================
# Reports
# =============================================================================

puts "=== results"
report_results
puts "=== memories"
report_memories
puts "=== estimate"
report_estimate -path_count 4
puts "=== slack"
report_worst_slack -max
report_tns -max
puts "=== endpoints"
report_checks -path_count $paths -format end
puts "=== units"
report_checks -path_count 1000000 -slack_max 200 -format end
puts "=== worst path"
report_checks -path_count 1
puts "=== cells"
report_cell_usage
puts "=== end"
