# Link paths between the two tiles of fz_mesh_pair

# Take the netlist, constraints and libraries from the environment, as
# syn/time.tcl does.
foreach name {FZ_NETLIST SDC_FILE WC_LIB_FILES BC_LIB_FILES} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "links: $name is not set"
    exit 1
  }
}
set ::env(DESIGN_NAME) fz_mesh_pair

# Read both corners
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_verilog $::env(FZ_NETLIST)
link_design fz_mesh_pair
read_sdc $::env(SDC_FILE)
set_false_path -to [all_registers -async_pins]

# Launch flops of each link: the East output and its credits in the West
# tile, and the West output and its credits in the East tile
set links {
  west_to_east_flit  {u_west\.u_router\.g_output\[1\]\.u_output\.output_link_flit.*}
  west_to_east_credit {u_west\.u_router\.router_link_credit\[[4-7]\].*}
  east_to_west_flit  {u_east\.u_router\.g_output\[3\]\.u_output\.output_link_flit.*}
  east_to_west_credit {u_east\.u_router\.router_link_credit\[1[2-5]\].*}
}

# Find the flops of one router by a pattern on their names without escapes
proc launch_cells {pattern} {
  regexp {^(\w+)} $pattern -> router
  set found {}
  set candidates [get_cells -quiet -regexp "${router}\\.u_router\\..*"]
  if {[llength $candidates] == 0} {
    set candidates [get_cells *]
  }
  foreach cell $candidates {
    if {[regexp "^$pattern\$" [string map {\\ {}} [get_full_name $cell]]]} {
      lappend found $cell
    }
  }
  return $found
}

# Report the worst setup and hold path of each link at both corners
set failed 0
foreach {link pattern} $links {
  set cells [launch_cells $pattern]
  if {[llength $cells] == 0} {
    puts "links: no launch flop matches $link"
    set failed 1
    continue
  }
  puts "links: $link from [llength $cells] flops, such as [get_full_name [lindex $cells 0]]"
  foreach {corner kind} {WC max BC max WC min BC min} {
    set paths [find_timing_paths -from $cells -path_delay $kind -scenes $corner]
    if {[llength $paths] == 0} {
      puts "links: $link has no timed $kind path at $corner"
      set failed 1
      continue
    }
    set slack [format %.1f [expr {[[lindex $paths 0] slack] * 1e12}]]
    puts "links: $link $corner [expr {$kind eq {max} ? {setup} : {hold}}] $slack ps"
    if {$slack < 0} {
      set failed 1
    }
  }
  report_checks -from $cells -path_delay max -scenes WC -fields {net} -digits 1
}
exit $failed
