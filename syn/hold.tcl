# Net and hold repair of a synthesized block before layout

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

# Buffer the nets that synthesis leaves to the layout. Synthesis builds no
# tree on a reset net or on the logic that also reads it, so a gate that takes
# the retimed reset next to data drives its data path with the slew of a net
# of thousands of pins, which no layout keeps.
set_max_fanout 16 [current_design]
set before [llength [get_cells -hierarchical *]]
repair_design
set after [llength [get_cells -hierarchical *]]
set net_cells [expr {$after - $before}]
puts "hold: $net_cells cells added on wide nets"

# Insert the hold buffers
set before $after
report_worst_slack -min
repair_timing -hold
set after [llength [get_cells -hierarchical *]]
set hold_cells [expr {$after - $before}]
puts "hold: $hold_cells cells added"
report_worst_slack -min

write_verilog $::env(FZ_HOLD_NETLIST)
set summary [open $::env(FZ_HOLD_SUMMARY) w]
puts $summary "net_cells $net_cells"
puts $summary "hold_cells $hold_cells"
close $summary
exit 0
