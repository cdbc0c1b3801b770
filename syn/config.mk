# Fitzroy-PSN layout configuration for ASAP7

export PLATFORM = asap7

# Select the block: small or large (a whole build, whose cluster tiles and
# controller stand in it as blocks of their own), small_cluster or small_ctrl
# (blocks of the small build), cluster or ctrl (blocks of the large build), or
# pair (two cluster tiles joined)
FZ_BLOCK ?= small

FZ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Units of the controller, kept as modules of their own through synthesis and
# layout, so that each routed unit is proved against its own RTL. The
# governor's admission arithmetic (fz_governor_fit) and its four-row sums
# (fz_governor_tally) are units of their own.
FZ_CTRL_UNITS = fz_tap fz_compressor fz_fuse_prog fz_fuse_reader fz_port_bridge fz_regs \
                fz_stream_ctrl fz_governor fz_governor_fit fz_governor_tally fz_resp_sink \
                fz_repair_dist

# Add up a sum of lengths in um, once when the file is read
fz_sum = $(if $(1),$(shell python3 -c 'print(round($(1), 3))'))

# Die sizes of the small build's blocks and top in um. The blocks have fixed
# dies, so the top's die can be sized to its macro array before the blocks are
# laid out: the controller and a row of four tiles across, four tiles up, with
# a routing channel between neighbours and around the array. The blocks were
# sized for about 40% cell utilization after synthesis.
FZ_BLOCK_MARGIN = 2
FZ_SMALL_TILE_WIDTH = 162
FZ_SMALL_TILE_HEIGHT = 162
FZ_SMALL_CTRL_WIDTH = 329.4
FZ_SMALL_CTRL_HEIGHT = 329.4
FZ_SMALL_CHANNEL = 20
FZ_SMALL_MARGIN = 2
FZ_SMALL_WIDTH := $(call fz_sum,2 * $(FZ_SMALL_MARGIN) + 6 * $(FZ_SMALL_CHANNEL) + $(FZ_SMALL_CTRL_WIDTH) + 4 * $(FZ_SMALL_TILE_WIDTH))
FZ_SMALL_HEIGHT := $(call fz_sum,2 * $(FZ_SMALL_MARGIN) + 2 * $(FZ_SMALL_CHANNEL) + \
  max(4 * $(FZ_SMALL_TILE_HEIGHT) + 3 * $(FZ_SMALL_CHANNEL), $(FZ_SMALL_CTRL_HEIGHT)))

ifeq ($(FZ_BLOCK),small)
  export DESIGN_NAME = fz_top
  export DESIGN_NICKNAME = fz_small
  export VERILOG_DEFINES = -D FZ_SMALL
  FZ_FILE_LIST = rtl/fz_small.f
  FZ_MODEL_BLOCKS = small_cluster small_ctrl
  # Lay out the tile and the controller as blocks (syn/fz_cluster_tile and
  # syn/fz_ctrl) and place them as macros in their mesh positions
  export BLOCKS = fz_cluster_tile fz_ctrl
  export MACRO_PLACEMENT_TCL = $(FZ_ROOT)/syn/small_macros.tcl
  export FZ_MACRO_CHANNEL = $(FZ_SMALL_CHANNEL)
  export DIE_AREA := 0 0 $(FZ_SMALL_WIDTH) $(FZ_SMALL_HEIGHT)
  export CORE_AREA := $(FZ_SMALL_MARGIN) $(FZ_SMALL_MARGIN) \
    $(call fz_sum,$(FZ_SMALL_WIDTH) - $(FZ_SMALL_MARGIN)) $(call fz_sum,$(FZ_SMALL_HEIGHT) - $(FZ_SMALL_MARGIN))
else ifeq ($(FZ_BLOCK),large)
  export DESIGN_NAME = fz_top
  export DESIGN_NICKNAME = fz_large
  FZ_FILE_LIST = rtl/fz_large.f
  FZ_MODEL_BLOCKS = cluster ctrl
else ifeq ($(FZ_BLOCK),small_cluster)
  export DESIGN_NAME = fz_cluster_tile
  export DESIGN_NICKNAME = fz_small_cluster
  export VERILOG_DEFINES = -D FZ_SMALL
  FZ_FILE_LIST = rtl/fz_small_cluster.f
  export DIE_AREA := 0 0 $(FZ_SMALL_TILE_WIDTH) $(FZ_SMALL_TILE_HEIGHT)
  export CORE_AREA := $(FZ_BLOCK_MARGIN) $(FZ_BLOCK_MARGIN) \
    $(call fz_sum,$(FZ_SMALL_TILE_WIDTH) - $(FZ_BLOCK_MARGIN)) $(call fz_sum,$(FZ_SMALL_TILE_HEIGHT) - $(FZ_BLOCK_MARGIN))
else ifeq ($(FZ_BLOCK),small_ctrl)
  export DESIGN_NAME = fz_ctrl
  export DESIGN_NICKNAME = fz_small_ctrl
  export VERILOG_DEFINES = -D FZ_SMALL
  FZ_FILE_LIST = rtl/fz_small_ctrl.f
  FZ_PROOF_UNITS = $(FZ_CTRL_UNITS)
  export DIE_AREA := 0 0 $(FZ_SMALL_CTRL_WIDTH) $(FZ_SMALL_CTRL_HEIGHT)
  export CORE_AREA := $(FZ_BLOCK_MARGIN) $(FZ_BLOCK_MARGIN) \
    $(call fz_sum,$(FZ_SMALL_CTRL_WIDTH) - $(FZ_BLOCK_MARGIN)) $(call fz_sum,$(FZ_SMALL_CTRL_HEIGHT) - $(FZ_BLOCK_MARGIN))
else ifeq ($(FZ_BLOCK),cluster)
  export DESIGN_NAME = fz_cluster_tile
  export DESIGN_NICKNAME = fz_cluster
  FZ_FILE_LIST = rtl/fz_large_cluster.f
else ifeq ($(FZ_BLOCK),ctrl)
  export DESIGN_NAME = fz_ctrl
  export DESIGN_NICKNAME = fz_ctrl
  FZ_FILE_LIST = rtl/fz_large_ctrl.f
  FZ_PROOF_UNITS = $(FZ_CTRL_UNITS)
  # Keep setup slack in hand at each repair. The detailed router took about 50 ps
  # from the global route estimate of the fuse read data into the walk CRC,
  # whose hold buffer chains run long.
  export SETUP_SLACK_MARGIN = 60
else ifeq ($(FZ_BLOCK),pair)
  export DESIGN_NAME = fz_mesh_pair
  export DESIGN_NICKNAME = fz_pair
  FZ_FILE_LIST = syn/fz_mesh_pair.f
else
  $(error FZ_BLOCK must be small, large, small_cluster, small_ctrl, cluster, ctrl or pair, not '$(FZ_BLOCK)')
endif

# Place the link pins of a cluster tile and the mesh pins of the controller
# on the edges that face their neighbours
ifneq ($(filter fz_cluster_tile fz_ctrl,$(DESIGN_NAME)),)
  export PRE_IO_PLACEMENT_TCL = $(FZ_ROOT)/syn/block_pins.tcl
endif

# Keep the controller's units as modules through the layout, each with the
# ports of its RTL, so that the routed netlist is proved unit by unit
ifneq ($(FZ_PROOF_UNITS),)
  export OPENROAD_HIERARCHICAL = 1
  export PNR_KEEP_MODULES = 1
endif

# Take the gate netlist of the synthesis step
FZ_SYNTH_DIR ?= $(FZ_ROOT)/build/synth/$(DESIGN_NICKNAME)
export SYNTH_NETLIST_FILES = $(FZ_SYNTH_DIR)/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(FZ_ROOT)/syn/fz.sdc

# Add the RAM macros of fz_ram_sp
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
FZ_RAM_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
              $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export ADDITIONAL_LIBS = $(FZ_RAM_LIBS)

# Time at the slow corner and check hold at the fast one. Synthesis, the
# models and the proofs read the cell and RAM libraries alone, and the layout
# of a top adds its blocks' models of each corner.
export CORNER = WC
export CORNERS = WC BC
export FZ_WC_CELL_LIBS = $(WC_NLDM_LIB_FILES) $(FZ_RAM_LIBS)
export FZ_BC_CELL_LIBS = $(BC_NLDM_LIB_FILES) $(FZ_RAM_LIBS)
FZ_BLOCK_MODELS = $(foreach block,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(block)/$(FLOW_VARIANT)/$(block)_$(1).lib)
export WC_LIB_FILES = $(FZ_WC_CELL_LIBS) $(call FZ_BLOCK_MODELS,WC)
export BC_LIB_FILES = $(FZ_BC_CELL_LIBS) $(call FZ_BLOCK_MODELS,BC)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Size the core of a block without a fixed die
ifeq ($(DIE_AREA),)
  export CORE_UTILIZATION ?= 40
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Write the slack of each corner and the unrouted net count
export POST_FINAL_REPORT_TCL = $(FZ_ROOT)/syn/final_corners.tcl
