# Power grid of a block placed as a macro

# Take the platform's grid for blocks, which brings the power out on M5 and
# leaves M6 free, so that the stripes of the top pass over the block and
# connect to its pins
source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# Connect the RAM macros, whose power pins are on M4, to the M5 stripes
define_pdn_grid -name ram_grid -voltage_domains {CORE} -macro -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid ram_grid -layers {M4 M5}
