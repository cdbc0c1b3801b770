# Core and test clock crossings

# Sort one crossing path by what it carries: a reset into a clear pin, a FIFO
# pointer into its first synchronizer stage, FIFO storage into the reader, the
# TAP's pop count, another signal into a synchronizer, or other
proc fz_crossing_kind {start end async} {
  if {$async} {
    return [list reset {}]
  }
  if {[regexp {^(.*)[./]u_(wr|rd)_ptr_sync[./]} $end -> fifo side]} {
    return [list pointer "$fifo $side"]
  }
  if {[regexp {^(.*)[./]storage_q} $start -> fifo]} {
    return [list storage $fifo]
  }
  if {[regexp {[./]u_popped_sync[./]} $end]} {
    return [list pop_count {}]
  }
  if {[regexp {_sync[./]stage_q\[0\]} $end]} {
    return [list synchronizer {}]
  }
  return [list other {}]
}

# Take the name of a pin or port without escapes
proc fz_crossing_name {pin} {
  return [string map {\\ {}} [get_full_name $pin]]
}

# Check every path between the core and test clocks at one scene and write
# them to a report. Return the number of faults: a crossing that is not timed
# as a maximum delay, a FIFO or the pop count with no timed path, or a path
# that misses its bound. A top whose controller stands in it as a model holds
# no FIFO of its own, so expect_fifos is 0 there.
proc fz_check_crossings {scene report_file expect_fifos} {
  set report [open $report_file w]
  if {[llength [get_clocks -quiet tck]] == 0} {
    puts $report "no tck clock, no crossings"
    close $report
    puts "crossings: $scene no tck clock, no crossings"
    return 0
  }
  set core_clocks [get_clocks -quiet {clk link_clk}]
  set faults 0

  # Find the FIFOs by their pointer synchronizers
  set fifos {}
  foreach cell [get_cells -hierarchical -quiet *_ptr_sync*] {
    if {[regexp {^(.*)[./]u_(wr|rd)_ptr_sync[./]} [fz_crossing_name $cell] -> fifo]} {
      if {$fifo ni $fifos} {
        lappend fifos $fifo
      }
    }
  }
  set pop_cells [llength [get_cells -hierarchical -quiet *u_popped_sync*]]
  puts $report "fifos: [llength $fifos] ([join $fifos {, }])"

  # Collect the worst path into each crossing endpoint, both ways
  set counts [dict create]
  set worst [dict create]
  set seen [dict create]
  foreach {direction from to} [list "core to tck" $core_clocks [get_clocks tck] \
                                   "tck to core" [get_clocks tck] $core_clocks] {
    set ends [find_timing_paths -from $from -to $to -path_delay max -scenes $scene -unconstrained \
                -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
    puts $report "\n$direction: [llength $ends] endpoints"
    foreach end $ends {
      set path [$end path]
      set start_name [fz_crossing_name [[$path start_path] pin]]
      set end_name [fz_crossing_name [$end pin]]
      set async [regexp -nocase {recovery|removal} [$end check_role]]
      lassign [fz_crossing_kind $start_name $end_name $async] kind detail
      if {[$end is_unconstrained] || ![$end is_path_delay]} {
        set slack unconstrained
        puts $report "  FAULT not bounded: $start_name -> $end_name ($kind)"
        incr faults
      } else {
        set slack [format %.1f [expr {[$end slack] * 1e12}]]
        if {$slack < 0} {
          puts $report "  FAULT misses by [expr {-$slack}] ps: $start_name -> $end_name ($kind)"
          incr faults
        }
        if {![dict exists $worst $kind] || $slack < [lindex [dict get $worst $kind] 0]} {
          dict set worst $kind [list $slack $start_name $end_name]
        }
      }
      dict incr counts $kind
      if {$detail ne ""} {
        dict set seen "$kind $detail" 1
      }
      puts $report [format "  %10s  %-8s  %s -> %s" $slack $kind $start_name $end_name]
    }
  }

  # Require both pointers and the storage of every FIFO, and the pop count
  puts $report ""
  foreach fifo $fifos {
    foreach key [list "pointer $fifo wr" "pointer $fifo rd" "storage $fifo"] {
      if {![dict exists $seen $key]} {
        puts $report "FAULT no bounded path for $key"
        incr faults
      }
    }
  }
  if {$expect_fifos && [llength $fifos] == 0} {
    puts $report "FAULT no FIFO pointer synchronizer found"
    incr faults
  }
  if {$pop_cells > 0 && ![dict exists $counts pop_count]} {
    puts $report "FAULT no bounded path into the pop count synchronizer"
    incr faults
  }

  # Summarize by kind
  foreach kind {pointer storage pop_count synchronizer reset other} {
    set count [expr {[dict exists $counts $kind] ? [dict get $counts $kind] : 0}]
    if {[dict exists $worst $kind]} {
      lassign [dict get $worst $kind] slack start_name end_name
      set line "$kind $count endpoints, worst $slack ps: $start_name -> $end_name"
    } else {
      set line "$kind $count endpoints"
    }
    puts $report $line
    puts "crossings: $scene $line"
  }
  puts $report "faults $faults"
  close $report
  puts "crossings: $scene [llength $fifos] FIFOs, $faults faults, report in $report_file"
  return $faults
}
