# Generic gate netlist of the tile scan core
# Arguments: output folder, core file list, slow-corner libraries

set out [lindex $argv 0]
set file_list [lindex $argv 1]
set libraries [lrange $argv 2 end]

# Read the mapping libraries, which the synthesis run needs even before mapping
foreach library $libraries {
  if {![string match *fakeram* $library]} {
    read_liberty $library
  }
}

# Read the package and the core sources in list order
set sources [list rtl/fz_pkg.sv]
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $handle
read_rtl -top fz_tile_core {*}$sources
link_design fz_tile_core

# Keep the last bit stage before mapping as one-bit gates and registers
synthesize -dump expand=$out/fz_tile_core.gates.v
report_results
