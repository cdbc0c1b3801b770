# Pre-placement timing of a gate netlist

# Inputs come from the environment: DESIGN_NAME, FZ_NETLIST, SDC_FILE,
# WC_LIB_FILES, BC_LIB_FILES and FZ_TIMING_DIR.
foreach name {DESIGN_NAME FZ_NETLIST SDC_FILE WC_LIB_FILES BC_LIB_FILES FZ_TIMING_DIR} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "time: $name is not set"
    exit 1
  }
}
set top $::env(DESIGN_NAME)
set out_dir $::env(FZ_TIMING_DIR)
set corners {WC BC}

# Read both corners
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_verilog $::env(FZ_NETLIST)
link_design $top
read_sdc $::env(SDC_FILE)

# Cut recovery and removal until placement. The reset nets have no buffers
# before then, so their delays say nothing about the layout.
set_false_path -to [all_registers -async_pins]

# Report unclocked registers and loops
check_setup -verbose -no_clock -loops > $out_dir/timing_check.txt

# Convert a slack in seconds to picoseconds. Nothing timed is an error.
proc slack_ps {seconds} {
  if {abs($seconds) > 1.0} {
    puts "time: no timed path"
    exit 1
  }
  return [format %.1f [expr {$seconds * 1e12}]]
}

# Write worst slacks and the worst paths
set summary [open $out_dir/timing_summary.txt w]
foreach corner $corners {
  set scene [sta::find_scene $corner]
  set setup [slack_ps [sta::worst_slack_scene $scene max]]
  set hold [slack_ps [sta::worst_slack_scene $scene min]]
  puts $summary "setup_slack $corner $setup"
  puts $summary "hold_slack $corner $hold"
  puts "time: $corner setup $setup ps, hold $hold ps"
}
close $summary

report_checks -scenes WC -path_delay max -group_path_count 10 -sort_by_slack -fields {net} \
  -digits 1 > $out_dir/timing_paths_wc.txt
report_checks -scenes BC -path_delay min -group_path_count 10 -sort_by_slack -fields {net} \
  -digits 1 > $out_dir/timing_hold_bc.txt
report_check_types -max_slew -max_capacitance -violators > $out_dir/timing_drv.txt
exit 0
