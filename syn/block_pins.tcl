# Link pin placement of the laid-out blocks

set flit_width 37
set credit_width 4
set directions {north east south west}
set edges {north top east right south bottom west left}

# List the bits of one mesh port of a bus, lowest first
proc port_bits {bus port width} {
  set bits {}
  for {set bit 0} {$bit < $width} {incr bit} {
    lappend bits "$bus\[[expr {$port * $width + $bit}]\]"
  }
  return $bits
}

# List the bits of a whole bus, lowest first
proc bus_bits {bus width} {
  return [port_bits $bus 0 $width]
}

set block [ord::get_db_block]
if {[$block findBTerm "link_tile_flit\[0\]"] ne "NULL"} {
  # Put each mesh port of a cluster tile on the edge that faces its neighbour.
  # The bits go in the order of the neighbour's facing edge, outputs of one
  # side against inputs of the other, so the top's wires between two tiles run
  # straight across the channel.
  foreach direction $directions {
    set port [lsearch -exact $directions $direction]
    set outgoing [concat [port_bits tile_link_flit $port $flit_width] \
      [port_bits link_tile_flit $port $flit_width] \
      [port_bits tile_link_credit $port $credit_width] \
      [port_bits link_tile_credit $port $credit_width]]
    set incoming [concat [port_bits link_tile_flit $port $flit_width] \
      [port_bits tile_link_flit $port $flit_width] \
      [port_bits link_tile_credit $port $credit_width] \
      [port_bits tile_link_credit $port $credit_width]]
    set pins [expr {$direction in {north east} ? $outgoing : $incoming}]
    set_io_pin_constraint -pin_names $pins -region "[dict get $edges $direction]:*" -group -order
    puts "pins: [llength $pins] link pins of the $direction port on the [dict get $edges $direction] edge"
  }
} elseif {[$block findBTerm "ctrl_mesh_flit\[0\]"] ne "NULL"} {
  # Put the controller's mesh port on its East edge, which faces the West port
  # of tile (0,0), in the order of that tile's West edge
  set pins [concat [bus_bits ctrl_mesh_flit $flit_width] [bus_bits mesh_ctrl_flit $flit_width] \
    [bus_bits ctrl_mesh_credit $credit_width] [bus_bits mesh_ctrl_credit $credit_width]]
  set_io_pin_constraint -pin_names $pins -region "right:*" -group -order
  puts "pins: [llength $pins] mesh pins of the controller on the right edge"
} else {
  error "pins: no mesh ports found in [$block getName]"
}
