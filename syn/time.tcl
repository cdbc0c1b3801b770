# Pre-placement timing of a gate netlist

# Inputs come from the environment: DESIGN_NAME, FZ_NETLIST, SDC_FILE,
# WC_LIB_FILES, BC_LIB_FILES and FZ_TIMING_DIR. A netlist that holds blocks as
# macros also needs their timing models of each corner, in FZ_MODELS_WC and
# FZ_MODELS_BC.
foreach name {DESIGN_NAME FZ_NETLIST SDC_FILE WC_LIB_FILES BC_LIB_FILES FZ_TIMING_DIR} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "time: $name is not set"
    exit 1
  }
}
set top $::env(DESIGN_NAME)
set out_dir $::env(FZ_TIMING_DIR)
set corners {WC BC}
source [file join [file dirname [file normalize [info script]]] crossings.tcl]

# Time each corner in a process of its own, to keep the memory of a run
# down. One corner of the whole small build peaks at about 6.7 GB, of which
# 4.8 GB is taken by the timing itself, after the netlist is linked.
if {![info exists ::env(FZ_TIME_CORNER)]} {
  foreach corner $corners {
    file delete $out_dir/timing_summary_$corner.txt
  }
  file delete $out_dir/timing_summary.txt
  foreach corner $corners {
    puts "time: $corner in its own run"
    set ::env(FZ_TIME_CORNER) $corner
    if {[catch {exec [info nameofexecutable] -no_splash -exit [file normalize [info script]] \
                  >@ stdout 2>@ stderr} error]} {
      puts "time: the $corner run failed: $error"
      exit 1
    }
  }

  # Join the corner summaries, two slacks and the crossing faults of each
  set summary [open $out_dir/timing_summary.txt w]
  foreach corner $corners {
    set path $out_dir/timing_summary_$corner.txt
    if {![file exists $path]} {
      puts "time: no $path"
      exit 1
    }
    set channel [open $path r]
    set lines [split [string trim [read $channel]] "\n"]
    close $channel
    if {[llength $lines] != 3} {
      puts "time: $path holds [llength $lines] lines, not 3"
      exit 1
    }
    foreach line $lines {
      puts $summary $line
    }
  }
  close $summary
  puts "time: wrote $out_dir/timing_summary.txt"
  exit 0
}

set corner $::env(FZ_TIME_CORNER)
if {$corner ni $corners} {
  puts "time: unknown corner $corner"
  exit 1
}
set suffix [string tolower $corner]

# Report the memory taken so far
proc report_memory {step} {
  puts [format "time: %s, %.2f GB" $step [expr {[sta::memory_usage] / 1e9}]]
}

# Read the corner
define_corners $corner
foreach lib $::env(${corner}_LIB_FILES) {
  read_liberty -corner $corner $lib
}
set models {}
if {[info exists ::env(FZ_MODELS_$corner)]} {
  set models $::env(FZ_MODELS_$corner)
}
foreach model $models {
  read_liberty -corner $corner $model
}
report_memory "$corner libraries read"
read_verilog $::env(FZ_NETLIST)
link_design $top
report_memory "$corner netlist linked"
read_sdc $::env(SDC_FILE)

# Give the core clock the latency of its tree at this corner. The constraints
# give the slow corner's tree, which the layout replaces by the real tree, and
# the fast corner's tree takes half as long (link_latency_fast), so a netlist
# before layout is timed at each corner as its layout will be. In a top with
# blocks as models, each model holds its block's tree at the model's corner, so
# the blocks' clock pins take no latency, and the top's own flops take the
# tree's latency, as the top's tree is balanced against the blocks' trees.
set tree_latency [expr {$corner eq "WC" ? $::link_latency : $::link_latency_fast}]
set_clock_latency $tree_latency [get_clocks clk]
set block_clock_pins {}
foreach model $models {
  set block [regsub {_(WC|BC)\.lib$} [file tail $model] {}]
  foreach cell [get_cells -quiet -filter "ref_name == $block" *] {
    lappend block_clock_pins [fz_clock_pin $cell]
  }
}
if {[llength $block_clock_pins] > 0} {
  set_clock_latency 0 $block_clock_pins
}
puts "time: $corner core clock tree latency $tree_latency ps, [llength $block_clock_pins] block clock pins at 0 ps"

# Time data pins only until placement inside a block. Its reset nets have no
# buffers before then (a small cluster tile alone puts 5,176 pins on its
# retimed reset), so their delays say nothing about the layout. A top with
# blocks as models times recovery and removal, because its reset nets end at
# one retiming flop per block, whose check each model holds at its reset pin.
# Inside a block the retiming flops drive the whole tree from one cell, so
# the paths that start there are cut as well until the tree is built.
if {[llength $models] == 0} {
  sta::set_recovery_removal_checks_enabled 0
  set retime_flops [get_cells -quiet {*reset_retime*}]
  if {[llength $retime_flops] > 0} {
    set_false_path -from $retime_flops
    puts "time: $corner paths from [llength $retime_flops] reset retiming flops cut"
  }
} else {
  sta::set_recovery_removal_checks_enabled 1
}

# Report unclocked registers and loops once
if {$corner eq "WC"} {
  check_setup -verbose -no_clock -loops > $out_dir/timing_check.txt
}

# Convert a slack in seconds to picoseconds. Nothing timed is an error.
proc slack_ps {seconds} {
  if {abs($seconds) > 1.0} {
    puts "time: no timed path"
    exit 1
  }
  return [format %.1f [expr {$seconds * 1e12}]]
}

# Write the worst slacks
set scene [sta::find_scene $corner]
set setup [slack_ps [sta::worst_slack_scene $scene max]]
report_memory "$corner timed"
set hold [slack_ps [sta::worst_slack_scene $scene min]]
puts "time: $corner setup $setup ps, hold $hold ps"

# Write the worst paths and the slew and load violations
report_checks -scenes $corner -path_delay max -group_path_count 10 -sort_by_slack -fields {net} \
  -digits 1 > $out_dir/timing_paths_$suffix.txt
report_checks -scenes $corner -path_delay min -group_path_count 10 -sort_by_slack -fields {net} \
  -digits 1 > $out_dir/timing_hold_$suffix.txt
report_check_types -scenes $corner -max_slew -max_capacitance -violators > $out_dir/timing_drv_$suffix.txt
report_memory "$corner reported"

# Write the worst setup and hold path of each group of ports, as the
# constraints sorted them
set port_report $out_dir/timing_ports_$suffix.txt
file delete $port_report
foreach group {core_inputs core_outputs link_inputs link_outputs} {
  if {![info exists ::$group]} {
    puts "time: the constraints define no $group"
    exit 1
  }
  set ports [set ::$group]
  if {[llength $ports] == 0} {
    continue
  }
  set side [expr {[string match *inputs $group] ? "-from" : "-to"}]
  set line "time: $corner [string map {_ { }} $group] ([llength $ports])"
  foreach kind {max min} {
    set ends [find_timing_paths $side $ports -path_delay $kind -scenes $corner \
                -group_path_count 1 -endpoint_path_count 1]
    set worst {}
    foreach end $ends {
      if {![$end is_unconstrained] && ($worst eq {} || [$end slack] < [$worst slack])} {
        set worst $end
      }
    }
    set name [expr {$kind eq "max" ? "setup" : "hold"}]
    if {$worst eq {}} {
      append line ", $name none"
      continue
    }
    set start [get_full_name [[[$worst path] start_path] pin]]
    append line [format ", %s %.1f ps (%s -> %s)" $name [expr {[$worst slack] * 1e12}] $start \
                   [get_full_name [$worst pin]]]
    sta::redirect_file_append_begin $port_report
    puts "$group $name"
    sta::report_path_end $worst
    sta::redirect_file_end
  }
  puts $line
}

# Check the crossings between the core and test clocks
set crossing_faults [fz_check_crossings $corner $out_dir/timing_crossings_$suffix.txt [expr {[llength $models] == 0}]]

# Write the summary last, so that a run that stops early leaves none
set summary [open $out_dir/timing_summary_$corner.txt w]
puts $summary "setup_slack $corner $setup"
puts $summary "hold_slack $corner $hold"
puts $summary "crossing_faults $corner $crossing_faults"
close $summary
exit 0
