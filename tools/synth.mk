# Synthesis, layout and equivalence commands

# Blocks of make synth and make pnr, as named in syn/config.mk
SYNTH_BLOCKS ?= small cluster ctrl
PNR_BLOCKS ?= small

SYNTH := gatesyn
SYNTH_VERSION := gatesyn --version
LAYOUT := laypnr
EQUIV := eqcheck

SYNTH_CONFIG := $(CURDIR)/syn/config.mk
SYNTH_ROOT := $(CURDIR)/build/synth

# Run the stock flow on one block, for its variables and its layout
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYNTH_CONFIG) FZ_BLOCK=$(1) \
	WORK_HOME=$(SYNTH_ROOT)/orfs_$(1)
orfs_var = $(shell $(call ORFS,$(1)) print-$(2) | sed -n 's/^$(2): //p')

.PHONY: synth pnr synth-tools

synth-tools:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@$(SYNTH_VERSION) || { echo "synth: synthesis tool missing"; exit 1; }
	@command -v sta > /dev/null || { echo "synth: sta missing"; exit 1; }

# Synthesize each block, time it at both corners and print the table
synth: synth-tools
	@for block in $(SYNTH_BLOCKS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-block FZ_BLOCK=$$block || exit 1; \
	done
	python3 syn/report.py $(foreach block,$(SYNTH_BLOCKS),$(SYNTH_ROOT)/$(call orfs_var,$(block),DESIGN_NICKNAME))

.PHONY: synth-block
synth-block:
	$(eval top := $(call orfs_var,$(FZ_BLOCK),DESIGN_NAME))
	$(eval nick := $(call orfs_var,$(FZ_BLOCK),DESIGN_NICKNAME))
	$(eval out := $(SYNTH_ROOT)/$(nick))
	@echo "synth: $(FZ_BLOCK) ($(top)) at $$(git rev-parse --short HEAD)"
	@mkdir -p $(out)
	@git rev-parse HEAD > $(out)/commit.txt
	DESIGN_NAME=$(top) $(SYNTH) tools/synth.tcl $(top) \
	  $(call orfs_var,$(FZ_BLOCK),FZ_FILE_LIST) syn/fz.sdc $(out) \
	  "$(call orfs_var,$(FZ_BLOCK),DONT_USE_CELLS)" \
	  $(call orfs_var,$(FZ_BLOCK),WC_LIB_FILES) > $(out)/synth.log 2>&1 \
	  || { tail -20 $(out)/synth.log; exit 1; }
	@grep -h "FLOW-04[0-6]" $(out)/synth.log || true
	DESIGN_NAME=$(top) FZ_NETLIST=$(out)/$(top).v SDC_FILE=syn/fz.sdc FZ_TIMING_DIR=$(out) \
	  WC_LIB_FILES="$(call orfs_var,$(FZ_BLOCK),WC_LIB_FILES)" \
	  BC_LIB_FILES="$(call orfs_var,$(FZ_BLOCK),BC_LIB_FILES)" \
	  sta -no_splash -exit syn/time.tcl > $(out)/time.log 2>&1 \
	  || { tail -20 $(out)/time.log; exit 1; }
	@grep "^time:" $(out)/time.log

# Lay out each block from its synthesized netlist with the stock flow
pnr: synth-tools
	@for block in $(PNR_BLOCKS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-block FZ_BLOCK=$$block || exit 1; \
	  $(call ORFS,$$block) OPENROAD_EXE=$$(command -v $(LAYOUT)) NUM_CORES=$$(nproc) \
	    > $(SYNTH_ROOT)/orfs_$$block.log 2>&1 \
	    || { tail -30 $(SYNTH_ROOT)/orfs_$$block.log; exit 1; }; \
	done
	python3 syn/report.py --layout $(foreach block,$(PNR_BLOCKS),$(SYNTH_ROOT)/$(call orfs_var,$(block),DESIGN_NICKNAME))
