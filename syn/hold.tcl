# Hold repair of a synthesized block before layout

# Inputs come from the environment: DESIGN_NAME, FZ_NETLIST, FZ_HOLD_NETLIST,
# SDC_FILE, WC_LIB_FILES, FZ_LEF_FILES, FZ_DONT_USE and FZ_HOLD_SUMMARY.
# FZ_KEEP_MODULES is set for a block whose units stay modules with their ports.
foreach name {DESIGN_NAME FZ_NETLIST FZ_HOLD_NETLIST SDC_FILE WC_LIB_FILES FZ_LEF_FILES FZ_HOLD_SUMMARY} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "hold: $name is not set"
    exit 1
  }
}

# Read the block at the slow corner, where the ideal clock of the constraints
# has the latency of the slow corner's tree
foreach lef $::env(FZ_LEF_FILES) {
  read_lef $lef
}
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(FZ_NETLIST)
set keep_modules [expr {[info exists ::env(FZ_KEEP_MODULES)] && $::env(FZ_KEEP_MODULES) ne ""}]
if {$keep_modules} {
  link_design -hier $::env(DESIGN_NAME)
} else {
  link_design $::env(DESIGN_NAME)
}
read_sdc $::env(SDC_FILE)
if {[info exists ::env(FZ_DONT_USE)] && $::env(FZ_DONT_USE) ne ""} {
  set_dont_use $::env(FZ_DONT_USE)
}

# Repair data pins only, as the timing before layout checks them. The reset
# nets have no tree before placement, so the recovery and removal paths into
# the clears and the paths from the retiming flop are left to the layout,
# which repairs them once its trees are built. These exceptions stay in this
# script and never reach the constraints.
set_false_path -to [get_pins -quiet -hierarchical */RESETN]
set_false_path -to [get_pins -quiet -hierarchical */SETN]
set retime_flops [get_cells -quiet -hierarchical {*reset_retime*}]
if {[llength $retime_flops] > 0} {
  set_false_path -from $retime_flops
}

# Keep the units' ports, which the proofs compare with their RTL
if {$keep_modules} {
  set_opt_config -keep_module_ports 1 -share_modules 1
}

# Insert the hold buffers
set before [llength [get_cells -hierarchical *]]
report_worst_slack -min
repair_timing -hold
set after [llength [get_cells -hierarchical *]]
puts "hold: [expr {$after - $before}] cells added"
report_worst_slack -min

write_verilog $::env(FZ_HOLD_NETLIST)
set summary [open $::env(FZ_HOLD_SUMMARY) w]
puts $summary "hold_cells [expr {$after - $before}]"
close $summary
exit 0
