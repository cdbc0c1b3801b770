# Macro placement of the small build's top

# Take the channel between neighbouring blocks, in um, from the die sizing
set channel $::env(FZ_MACRO_CHANNEL)

set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set row [lindex [$block getRows] 0]
set site_width [[$row getSite] getWidth]
set site_height [[$row getSite] getHeight]

# Round a length in um up to whole sites
proc snap {length size} {
  global units
  return [expr {int(ceil($length * $units / double($size))) * $size}]
}

# Sort the macros: the controller and the tiles by mesh position
set controller {}
set tiles [dict create]
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {$master eq "fz_ctrl"} {
    set controller $inst
  } elseif {$master eq "fz_cluster_tile"} {
    if {![regexp {g_x\\?\[(\d+)\\?\]\.g_y\\?\[(\d+)\\?\]} [$inst getName] -> x y]} {
      error "macros: no mesh position in [$inst getName]"
    }
    dict set tiles "$x $y" $inst
  }
}
if {$controller eq {} || [dict size $tiles] != 16} {
  error "macros: expected the controller and 16 tiles, found [llength $controller] and [dict size $tiles]"
}

# Take the pitch of the tile grid from the tile's abstract
set tile_master [[lindex [dict values $tiles] 0] getMaster]
set tile_width [$tile_master getWidth]
set tile_height [$tile_master getHeight]
set pitch_x [expr {$tile_width + [snap $channel $site_width]}]
set pitch_y [expr {$tile_height + [snap $channel $site_height]}]

# Put the controller at the West edge, level with tile (0,0), whose West
# link port it feeds
set controller_master [$controller getMaster]
set origin_x [expr {[$core xMin] + [snap $channel $site_width]}]
set origin_y [expr {[$core yMin] + [snap $channel $site_height]}]
set grid_x [expr {$origin_x + [$controller_master getWidth] + [snap $channel $site_width]}]
set grid_x [expr {(($grid_x - [$core xMin] + $site_width - 1) / $site_width) * $site_width + [$core xMin]}]

# Check that the grid fits the core
set right [expr {$grid_x + 3 * $pitch_x + $tile_width}]
set top [expr {max($origin_y + 3 * $pitch_y + $tile_height, $origin_y + [$controller_master getHeight])}]
if {$right > [$core xMax] || $top > [$core yMax]} {
  error [format "macros: the grid needs %.1f x %.1f um, the core is %.1f x %.1f um" \
    [expr {double($right - [$core xMin]) / $units}] [expr {double($top - [$core yMin]) / $units}] \
    [expr {double([$core dx]) / $units}] [expr {double([$core dy]) / $units}]]
}

# Place the macros
proc place {inst x y} {
  global units
  place_macro -macro_name [$inst getName] -location [list [expr {double($x) / $units}] [expr {double($y) / $units}]] \
    -orientation R0
}
place $controller $origin_x $origin_y
dict for {position inst} $tiles {
  lassign $position x y
  place $inst [expr {$grid_x + $x * $pitch_x}] [expr {$origin_y + $y * $pitch_y}]
}
puts "macros: placed the controller and 16 tiles, tile pitch [expr {double($pitch_x) / $units}] x [expr {double($pitch_y) / $units}] um"
