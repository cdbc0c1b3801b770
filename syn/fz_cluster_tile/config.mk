# Small build's cluster tile as a block of the small build's layout

# The top's flow names this folder after the module and passes its own
# FZ_BLOCK down, so the block is selected with override. The results take
# the folder name that the top's flow expects, and the netlist stays that of
# the small_cluster synthesis.
override FZ_BLOCK = small_cluster
FZ_SYNTH_DIR = $(FZ_ROOT)/build/synth/fz_small_cluster
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
export DESIGN_NICKNAME = fz_small_fz_cluster_tile

# Bring the power out on M5, where the top's grid connects to it
export PDN_TCL = $(FZ_ROOT)/syn/block_pdn.tcl

# Route the block on M2 to M5 only, so the top's grid and wires pass over it
# on M6 and M7
export MAX_ROUTING_LAYER = M5
