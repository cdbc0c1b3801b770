# Fitzroy-PSN block constraints

# Units are picoseconds, as in the ASAP7 libraries.
set clk_period 1876
set tck_period 20000

# Port budgets as shares of the period
set core_input_max [expr {round(0.25 * $clk_period)}]
set core_input_min 40
set core_output_max [expr {round(0.25 * $clk_period)}]
set core_output_min -20
set tap_input_max [expr {round(0.20 * $tck_period)}]
set tap_input_min 500
set tap_output_max [expr {round(0.20 * $tck_period)}]
set tap_output_min -200

# A block's core ports get less time than the chip ports they serve. The
# difference leaves room in the top for the buffer and wire between a chip
# port and its block's pin, and for the spread of the top's clock at that
# block's clock pin, which the top's analysis takes late at the launch and
# early at the capture without crediting the common part (66.5 ps of the small
# build's layout of commit 34a74b6).
set core_route_max 100

# Budgets of the mesh links between two blocks. Each link signal leaves its
# block from a flop (the controller's response credit through one decode
# gate), so the sender keeps a short launch budget, the wire between the blocks
# and their clock skew take a fixed allowance, and the receiver gets the rest
# of the period. The three add up to one period, so the two halves of a path
# between cluster tiles, or between the controller and the mesh, are closed
# together without being timed as one. The launch budget holds the flop's
# clock to output delay, its decode gate and one output buffer.
set link_launch_max 400
set link_wire_max 250
set link_input_max [expr {$link_launch_max + $link_wire_max}]
set link_output_max [expr {$clk_period - $link_launch_max}]

# Both ends of a link are blocks whose clock trees the chip's clock tree
# balances, so the link budgets count from the clock at the flops, not at the
# clock port. The link ports are timed on a virtual clock whose source latency
# stands for the insertion delay of the neighbour's tree at the slow corner,
# where setup binds (315.6 ps in the routed cluster tile of commit a957055).
# The logic that drives or takes a core port of a block sits on a balanced
# tree as well, so the core budgets count from the clock at the flops in the
# same way and use the same virtual clock.
set link_latency 300

# Hold binds at the fast corner, where the same tree takes half as long, so
# the minimum delays of the link and core ports are moved by the difference.
# The sender holds its link data 20 ps past its own clock, and the receiver
# counts on none of it, which leaves that much for skew.
set link_latency_fast 150
set link_launch_min 20
set link_latency_shift [expr {$link_latency - $link_latency_fast}]
set link_input_min [expr {-$link_latency_shift}]
set link_output_min [expr {$link_latency_shift - $link_launch_min}]
set core_port_input_min [expr {$core_input_min - $link_latency_shift}]
set core_port_output_min [expr {$core_output_min + $link_latency_shift}]

# Bits of one fz_tile_sts_t element and the place of capture_ack in it
set tile_sts_width 86
set capture_ack_bit 77

set design $::env(DESIGN_NAME)

# Create the clocks
create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name link_clk -period $clk_period
set have_tck [expr {[llength [get_ports -quiet tck]] > 0}]
if {$have_tck} {
  create_clock -name tck -period $tck_period [get_ports tck]
}

# Give the core clock the tree's latency until the tree is built, so that
# synthesis and placement see the port budgets as the routed block does. The
# layout drops this network latency when it propagates the clock, and the
# virtual clock keeps its source latency.
set_clock_latency $link_latency [get_clocks clk]
set_clock_latency -source $link_latency [get_clocks link_clk]

# Bound every path between the core and test clocks to one core period of
# data path, without the clock trees. Each crossing goes through a dual-clock
# FIFO, the TAP's pop count or a synchronizer, which is correct only if every
# bit of a Gray pointer or count reaches its first synchronizer stage within
# one period of the clock that wrote it, and if the FIFO storage settles before
# the reader takes the word that the pointer announces. The core period is the
# shorter of the two, so it bounds both directions. Hold is cut between the
# clocks, because a synchronizer samples at an arbitrary phase of the other
# clock and the reader takes a storage word only after its pointer has passed
# the synchronizer. syn/crossings.tcl checks that every crossing has the bound.
if {$have_tck} {
  set core_clocks [get_clocks {clk link_clk}]
  set_max_delay -ignore_clock_latency $clk_period -from $core_clocks -to [get_clocks tck]
  set_max_delay -ignore_clock_latency $clk_period -from [get_clocks tck] -to $core_clocks
  set_false_path -hold -from $core_clocks -to [get_clocks tck]
  set_false_path -hold -from [get_clocks tck] -to $core_clocks
}

# Sort the ports by domain
set tap_input_names {tms tdi}
set tap_output_names {tdo tdo_en}
set reset_names {rst_n trst_n}
set link_names {link_tile_flit link_tile_credit tile_link_flit tile_link_credit
                ctrl_mesh_flit mesh_ctrl_credit mesh_ctrl_flit ctrl_mesh_credit}
set tap_inputs {}
set link_inputs {}
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  set base [regsub {\[.*} [get_full_name $port] {}]
  if {$base in $tap_input_names} {
    lappend tap_inputs $port
  } elseif {$base in $link_names} {
    lappend link_inputs $port
  } elseif {$base ni $reset_names} {
    lappend core_inputs $port
  }
}
set tap_outputs {}
set link_outputs {}
set core_outputs {}
foreach port [all_outputs] {
  set base [regsub {\[.*} [get_full_name $port] {}]
  if {$base in $tap_output_names} {
    lappend tap_outputs $port
  } elseif {$base in $link_names} {
    lappend link_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# Find the block that serves each chip port of a whole build. The top's clock
# tree is balanced against the blocks' own trees, so it reaches the block clock
# pins 540 ps to 880 ps late at the slow corner in the small build's layouts
# (commits 4c87a43 and 34a74b6). The logic beyond a chip port hangs on the
# tree of the block that serves it, so the core budgets of fz_top count from
# the clock at the flops of that block, at each corner: from the clock at its
# clock pin, plus the block's own tree, which the top sees only inside the
# block's model. Ports of the tiles go to their cluster tile and the others to
# the controller.
proc fz_clock_pin {cell} {
  foreach pin [get_pins -of_objects $cell] {
    if {[regexp {/clk$} [get_full_name $pin]]} {
      return $pin
    }
  }
  error "fz.sdc: no clock pin on [get_full_name $cell]"
}

set input_references {}
set output_references {}
if {$design eq "fz_top"} {
  set controllers [get_cells -quiet -filter "ref_name == fz_ctrl" *]
  set clusters [get_cells -quiet -filter "ref_name == fz_cluster_tile" *]
  if {[llength $controllers] == 1 && [llength $clusters] > 0} {
    set controller_clock [fz_clock_pin $controllers]
    set mesh_dim [expr {round(sqrt([llength $clusters]))}]
    set cluster_clocks {}
    foreach cluster $clusters {
      set name [get_full_name $cluster]
      if {![regexp {g_x\\?\[(\d+)\\?\]\.g_y\\?\[(\d+)\\?\]} $name -> x y]} {
        error "fz.sdc: no mesh position in $name"
      }
      dict set cluster_clocks "$x $y" [fz_clock_pin $cluster]
    }
    set tiles [expr {[llength [get_ports -quiet tile_sts*]] / $tile_sts_width}]
    set tile_ctl_width [expr {[llength [get_ports -quiet tile_ctl*]] / $tiles}]
    set tile_grid [expr {round(sqrt($tiles))}]
    set span [expr {$tile_grid / $mesh_dim}]
    foreach direction {input output} {
      foreach port [set core_${direction}s] {
        set reference $controller_clock
        if {[regexp {^tile_(ctl|sts)\[(\d+)\]$} [get_full_name $port] -> kind bit]} {
          set tile [expr {$bit / ($kind eq "ctl" ? $tile_ctl_width : $tile_sts_width)}]
          set x [expr {($tile % $tile_grid) / $span}]
          set y [expr {($tile / $tile_grid) / $span}]
          set reference [dict get $cluster_clocks "$x $y"]
        }
        dict lappend ${direction}_references $reference $port
      }
    }
  } else {
    puts "fz.sdc: fz_top without its blocks, core ports timed from the clock port"
  }
}

# Apply core port delays. From a block's clock pin, the block's tree adds its
# slow corner latency to the launch of an input and to the capture of an
# output, and its fast corner latency to the hold checks, which gives the chip
# ports the budgets that the block ports get on the virtual clock.
if {[dict size $input_references] + [dict size $output_references] > 0} {
  dict for {reference ports} $input_references {
    set_input_delay -clock clk -reference_pin $reference -max [expr {$core_input_max + $link_latency}] $ports
    set_input_delay -clock clk -reference_pin $reference -min [expr {$core_input_min + $link_latency_fast}] $ports
  }
  dict for {reference ports} $output_references {
    set_output_delay -clock clk -reference_pin $reference -max [expr {$core_output_max - $link_latency}] $ports
    set_output_delay -clock clk -reference_pin $reference -min [expr {$core_output_min - $link_latency_fast}] $ports
  }
} else {
  set route [expr {$design eq "fz_top" ? 0 : $core_route_max}]
  if {[llength $core_inputs] > 0} {
    set_input_delay -clock link_clk -max [expr {$core_input_max + $route}] $core_inputs
    set_input_delay -clock link_clk -min $core_port_input_min $core_inputs
  }
  if {[llength $core_outputs] > 0} {
    set_output_delay -clock link_clk -max [expr {$core_output_max + $route}] $core_outputs
    set_output_delay -clock link_clk -min $core_port_output_min $core_outputs
  }
}

# Apply link port delays
if {[llength $link_inputs] > 0} {
  set_input_delay -clock link_clk -max $link_input_max $link_inputs
  set_input_delay -clock link_clk -min $link_input_min $link_inputs
}
if {[llength $link_outputs] > 0} {
  set_output_delay -clock link_clk -max $link_output_max $link_outputs
  set_output_delay -clock link_clk -min $link_output_min $link_outputs
}

# Apply TAP port delays. The tester drives tms and tdi from the falling edge
# of tck and samples tdo at the rising edge, as the TAP drives tdo from its
# falling edge, so each direction has half a tck period.
if {$have_tck} {
  if {[llength $tap_inputs] > 0} {
    set_input_delay -clock tck -clock_fall -max $tap_input_max $tap_inputs
    set_input_delay -clock tck -clock_fall -min $tap_input_min $tap_inputs
  }
  if {[llength $tap_outputs] > 0} {
    set_output_delay -clock tck -max $tap_output_max $tap_outputs
    set_output_delay -clock tck -min $tap_output_min $tap_outputs
  }
}

# Time the core reset into a block like a link input. The root synchronizer
# in fz_top releases it from a flop, and inside the block it ends at the
# asynchronous clear of one retiming flop, so the net between them is a
# one-cycle recovery and removal path that the top closes with the blocks'
# models. The TAP reset crosses into the controller the same way on tck.
if {$design eq "fz_top"} {
  set_input_delay -clock clk -max $core_input_max [get_ports -quiet rst_n]
  set_input_delay -clock clk -min $core_input_min [get_ports -quiet rst_n]
} else {
  set_input_delay -clock link_clk -max $link_input_max [get_ports -quiet rst_n]
  set_input_delay -clock link_clk -min $link_input_min [get_ports -quiet rst_n]
}
if {$have_tck && [llength [get_ports -quiet trst_n]] > 0} {
  set_input_delay -clock tck -max $tap_input_max [get_ports trst_n]
  set_input_delay -clock tck -min $tap_input_min [get_ports trst_n]
}

# The chip top takes raw resets into fz_reset_sync, which asserts at once and
# releases on its own clock, so the reset ports of fz_top have no timing
# relation to any clock and are cut. The ports keep their delays only so that
# every port has one.
if {$design eq "fz_top"} {
  set_false_path -from [get_ports -quiet {rst_n trst_n}]
}

# The capture acknowledge comes from the tile clock controller with no
# timing relation to clk and enters the two-flop fz_sync of its node, so its
# port bits are not timed. Each node holds its request until the acknowledge
# is seen, so an extra cycle of synchronizer latency loses nothing.
set tile_index 0
while {[llength [get_ports -quiet "tile_sts\[[expr {$tile_index * $tile_sts_width + $capture_ack_bit}]\]"]] > 0} {
  set_false_path -from [get_ports "tile_sts\[[expr {$tile_index * $tile_sts_width + $capture_ack_bit}]\]"]
  incr tile_index
}

# The router position of a cluster tile is tied to constants in the mesh, so
# no path starts at its ports. A tile is laid out once for every position, and
# timing them as inputs would only constrain the route compute.
set position_ports [get_ports -quiet {mesh_tile_router_x* mesh_tile_router_y*}]
if {[llength $position_ports] > 0} {
  set_false_path -from $position_ports
}

# Load the outputs
set_load 2.0 [all_outputs]
