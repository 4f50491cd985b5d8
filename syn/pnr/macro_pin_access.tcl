# =============================================================================
# macro_pin_access.tcl : keep vias off the register-file pin column
# =============================================================================

# The register-file abstracts leave M4 free for 0.1 um inside the pin edge,
# and their power pins reach to within 0.024 um of the signal pins there. A
# via dropped from M5 onto a signal pin then breaks corner spacing to the
# power pin, so V4 is blocked over the pin column and every pin is reached
# along its M4 track from outside the macro, as on the RAM macros.
set block      [ord::get_db_block]
set cut_layer  [[ord::get_db_tech] findLayer V4]
set strip      [ord::microns_to_dbu 0.1]

foreach inst [$block getInsts] {
  if {![string match fakeregfile_* [[$inst getMaster] getName]]} {
    continue
  }
  set box [$inst getBBox]
  set low  [$box xMax]
  set high [$box xMin]
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set pin  [$iterm getBBox]
    set low  [expr {min($low, [$pin xMin])}]
    set high [expr {max($high, [$pin xMax])}]
  }

  # Pins on the left edge in R0, on the right edge when mirrored
  if {$low == [$box xMin]} {
    odb::dbObstruction_create $block $cut_layer $low [$box yMin] [expr {$low + $strip}] [$box yMax]
  } else {
    odb::dbObstruction_create $block $cut_layer [expr {$high - $strip}] [$box yMin] $high [$box yMax]
  }
}
