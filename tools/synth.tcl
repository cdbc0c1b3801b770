# Block synthesis for ASAP7
#
# gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR DONT_USE LIB..

if {[llength $argv] < 6} {
  error "usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR DONT_USE LIB.."
}
lassign $argv top file_list sdc_file out_dir dont_use
set libs [lrange $argv 5 end]

# Read one file list, following nested lists
proc read_file_list {path sources_name defines_name} {
  upvar $sources_name sources
  upvar $defines_name defines
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    set line [string trim [regsub {//.*$} $line {}]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+define\+(.+)$} $line -> names]} {
      foreach name [split $names +] {
        if {$name ne ""} {
          lappend defines $name
        }
      }
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_file_list $nested sources defines
    } elseif {[string index $line 0] in {- +}} {
      error "unparsed line in $path: $line"
    } else {
      lappend sources $line
    }
  }
}

set sources {}
set defines {}
read_file_list $file_list sources defines
puts "synth: $top from [llength $sources] files, defines: $defines"

# Keep the RAM macros as library cells, and the blocks that stand in the
# netlist as macros of their own
set blackboxes {}
foreach source $sources {
  if {[regexp {/macros/(fakeram\w+)\.sv$} $source -> macro]} {
    lappend blackboxes $macro
  }
}
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  lappend blackboxes {*}$::env(SYNTH_BLACKBOXES)
}

# Read the libraries, macros last
set threads 8
if {[info exists ::env(SYNTH_THREADS)] && $::env(SYNTH_THREADS) ne ""} {
  set threads $::env(SYNTH_THREADS)
}
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
set_dont_use $dont_use

# Read the design
set rtl_options [list -top $top]
foreach name $defines {
  lappend rtl_options -define $name
}
foreach macro $blackboxes {
  lappend rtl_options -blackbox $macro
}
read_rtl {*}$rtl_options {*}$sources

# Keep register polarity so that equivalence checks pair the flops
set_design_rules -same_polarity

# Keep the named modules whole, with the ports of the text, for a proof unit by unit
if {[info exists ::env(SYNTH_KEEP_MODULES)] && $::env(SYNTH_KEEP_MODULES) ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_KEEP_MODULES)
}

read_sdc $sdc_file

# Buffer every net of more than 16 readers here, so that the timing before
# layout sees the trees that the layout builds in any case
set_max_fanout 16 [current_design]

# Synthesize and write
file mkdir $out_dir
synthesize -effort high -stages $out_dir/stages
write_netlist $out_dir/$top.v

# Write reports
report_results > $out_dir/synth_results.txt
report_cell_usage > $out_dir/synth_stat.txt
report_design_area > $out_dir/synth_area.txt
report_checks -path_count 10 > $out_dir/synth_paths.txt
report_estimate -path_count 2 > $out_dir/synth_estimate.txt

# Summarize for the report script
set channel [open $out_dir/synth_results.txt r]
set results [read $channel]
close $channel
set summary [open $out_dir/synth_summary.txt w]
foreach {key pattern} {
  cells {^cells (\d+)$}
  registers {^registers (\d+)$}
  area {^area ([0-9.]+)$}
  setup_slack_synth {^worst slack (-?[0-9.]+)$}
} {
  if {![regexp -line $pattern $results -> value]} {
    error "synth: no '$key' in synth_results.txt"
  }
  puts $summary "$key $value"
}

# Take the worst slack of the layout estimate
set channel [open $out_dir/synth_estimate.txt r]
set estimate [read $channel]
close $channel
set layout_slacks [regexp -all -line -inline {^Path from .*, slack (-?[0-9.]+)$} $estimate]
if {[llength $layout_slacks] == 0} {
  error "synth: no path slack in synth_estimate.txt"
}
set layout_worst {}
foreach {line value} $layout_slacks {
  if {$layout_worst eq {} || $value < $layout_worst} {
    set layout_worst $value
  }
}
puts $summary "setup_slack_layout $layout_worst"
close $summary
puts "synth: wrote $out_dir/$top.v and its reports"
