# Timing model of a synthesized block

# Inputs come from the environment: DESIGN_NAME, FZ_NETLIST, SDC_FILE,
# FZ_MODEL_CORNER, the corner's LIB_FILES (WC_LIB_FILES or BC_LIB_FILES) and
# FZ_MODEL_FILE.
foreach name {DESIGN_NAME FZ_NETLIST SDC_FILE FZ_MODEL_CORNER FZ_MODEL_FILE} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "model: $name is not set"
    exit 1
  }
}
set top $::env(DESIGN_NAME)
set corner $::env(FZ_MODEL_CORNER)
if {![info exists ::env(${corner}_LIB_FILES)]} {
  puts "model: ${corner}_LIB_FILES is not set"
  exit 1
}

# Read the block at one corner
define_corners $corner
foreach lib $::env(${corner}_LIB_FILES) {
  read_liberty -corner $corner $lib
}
read_verilog $::env(FZ_NETLIST)
link_design $top
read_sdc $::env(SDC_FILE)

# Put the block's own core clock tree into the model, at the latency of this
# corner, as a routed block's model holds it. The top's constraints count the
# core ports of a whole build from a block's clock pin plus that tree. Source
# latencies and the test clock's tree stay out.
set_clock_latency -source 0 [all_clocks]
set_clock_latency 0 [all_clocks]
set_clock_latency [expr {$corner eq "WC" ? $::link_latency : $::link_latency_fast}] [get_clocks clk]

# Keep the recovery and removal check of the reset ports at the block's
# retiming flop, so that the top times its reset nets into the block
sta::set_recovery_removal_checks_enabled 1

# Cut the paths from the retiming flops, which drive the block's whole reset
# tree from one cell until the layout builds the tree. Left in, the unbuffered
# tree put 164 ns into the controller model's clock to s_axis_tready arc.
set retime_flops [get_cells -quiet {*reset_retime*}]
if {[llength $retime_flops] > 0} {
  set_false_path -from $retime_flops
}

write_timing_model -scene $corner -library_name ${top}_$corner -cell_name $top $::env(FZ_MODEL_FILE)
puts "model: wrote $::env(FZ_MODEL_FILE)"
exit 0
