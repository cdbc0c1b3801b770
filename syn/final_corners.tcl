# Corner slacks and route check of the final layout

# Convert a slack in seconds to picoseconds. A design with nothing timed gives
# a huge value, which is written as none so that the report fails.
proc fz_slack_ps {seconds} {
  if {abs($seconds) > 1.0} {
    return none
  }
  return [format %.1f [expr {$seconds * 1e12}]]
}

source [file join [file dirname [file normalize [info script]]] crossings.tcl]

set fz_report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Write worst slacks and crossing faults by corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  puts $fz_report "setup_slack $corner [fz_slack_ps [sta::worst_slack_scene $scene max]]"
  puts $fz_report "hold_slack $corner [fz_slack_ps [sta::worst_slack_scene $scene min]]"
  set faults [fz_check_crossings $corner $::env(REPORTS_DIR)/6_crossings_$corner.rpt \
    [expr {$::env(DESIGN_NAME) ne "fz_top"}]]
  puts $fz_report "crossing_faults $corner $faults"
}

# Count signal nets with two or more pins and no wire
set fz_unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr fz_unrouted
    if {$fz_unrouted <= 20} {
      puts "unrouted net: [$net getName]"
    }
  }
}
puts $fz_report "unrouted_nets $fz_unrouted"
close $fz_report
