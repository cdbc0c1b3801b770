# Synthesis, layout and equivalence commands

# Blocks and whole builds of make synth and blocks of make pnr, as named in
# syn/config.mk. The small build is laid out whole, with its cluster tile and
# controller as blocks of its own flow.
SYNTH_BLOCKS ?= small_cluster small_ctrl cluster ctrl
SYNTH_BUILDS ?= small large
PNR_BLOCKS ?= cluster ctrl small

SYNTH := gatesyn
SYNTH_VERSION := gatesyn --version
LAYOUT := laypnr
LAYOUT_VERSION := laypnr --version
EQUIV := eqcheck

SYNTH_THREADS ?= $(shell nproc)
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
	@$(LAYOUT_VERSION) > /dev/null || { echo "synth: layout tool missing, needed for the hold repair"; exit 1; }
	@command -v sta > /dev/null || { echo "synth: sta missing"; exit 1; }

# Synthesize each block, time it at both corners and write its timing models,
# then time each whole build with its blocks' models and print the table
synth: synth-tools
	@for block in $(SYNTH_BLOCKS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-block model-block FZ_BLOCK=$$block || exit 1; \
	done
	@for build in $(SYNTH_BUILDS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-build FZ_BLOCK=$$build || exit 1; \
	done
	python3 syn/report.py $(foreach block,$(SYNTH_BLOCKS),$(SYNTH_ROOT)/$(call orfs_var,$(block),DESIGN_NICKNAME)) \
	  $(foreach build,$(SYNTH_BUILDS),--build $(SYNTH_ROOT)/$(call orfs_var,$(build),DESIGN_NICKNAME))

# Reuse a step whose inputs have not changed since it last ran, so that a
# second layout does not synthesize again. Each step keeps a fingerprint of its
# inputs beside its results: the file list and every source it names, the SDC,
# the scripts, the tool's version and the settings it was given. The
# fingerprint is written only once the step has passed. SYNTH_REUSE=0 runs
# every step again.
SYNTH_REUSE ?= 1

# List a file list and the files it names, following nested lists, in sources
synth_sources = todo="$(1)"; sources=""; \
	while [ -n "$$todo" ]; do \
	  set -- $$todo; list=$$1; shift; todo="$$*"; sources="$$sources $$list"; nested=""; \
	  for word in $$(sed 's|//.*||' $$list 2> /dev/null); do \
	    if [ -n "$$nested" ]; then todo="$$todo $$word"; nested=""; \
	    elif [ "$$word" = -f ]; then nested=1; \
	    else case $$word in [-+]*) ;; *) sources="$$sources $$word";; esac; fi; \
	  done; \
	done

# Fingerprint files $(1) and settings $(2) with the version query $(3). A file
# that is missing leaves the fingerprint empty, so that the step runs.
synth_fingerprint = fingerprint=$$(sha256sum $(1) 2> /dev/null) \
	&& fingerprint=$$(printf '%s\n%s\n%s\n' "$$fingerprint" "$(2)" "$$($(3) 2>&1)" | sha256sum | cut -d' ' -f1) \
	|| fingerprint=""

# Run step $(2) unless the fingerprint matches stamp $(1) and results $(3)
# exist. $(4) names the step in the message. The step removes its stamp when it
# starts and writes the new one as its last line, so that neither a failed run
# nor make -n leaves a stamp that does not match the results.
synth_reuse = if [ "$(SYNTH_REUSE)" = 1 ] && [ -n "$$fingerprint" ] \
	  && [ "$$(cat $(1) 2> /dev/null)" = "$$fingerprint" ] $(foreach file,$(3),&& [ -e $(file) ]); then \
	  echo "synth: $(FZ_BLOCK) $(4) kept from $$(cut -c1-7 $(dir $(1))commit.txt 2> /dev/null), inputs unchanged"; \
	else \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(2) FZ_BLOCK=$(FZ_BLOCK) \
	    SYNTH_FINGERPRINT=$$fingerprint; \
	fi
synth_stamp = $(if $(SYNTH_FINGERPRINT),echo $(SYNTH_FINGERPRINT) > $(1),true)

.PHONY: synth-block model-block synth-build synth-block-run model-block-run synth-build-run
synth-block:
	$(eval top := $(call orfs_var,$(FZ_BLOCK),DESIGN_NAME))
	$(eval out := $(SYNTH_ROOT)/$(call orfs_var,$(FZ_BLOCK),DESIGN_NICKNAME))
	@$(call synth_sources,$(call orfs_var,$(FZ_BLOCK),FZ_FILE_LIST)); \
	  $(call synth_fingerprint,$$sources syn/fz.sdc tools/synth.tcl syn/hold.tcl syn/time.tcl syn/crossings.tcl,$(top) \
	    $(call orfs_var,$(FZ_BLOCK),FZ_PROOF_UNITS) / $(call orfs_var,$(FZ_BLOCK),DONT_USE_CELLS) \
	    / $(call orfs_var,$(FZ_BLOCK),FZ_WC_CELL_LIBS) / $(call orfs_var,$(FZ_BLOCK),FZ_BC_CELL_LIBS),$(SYNTH_VERSION); $(LAYOUT_VERSION)); \
	  $(call synth_reuse,$(out)/synth.sha256,synth-block-run,$(out)/$(top).v $(out)/time.log $(out)/stages,netlist)

synth-block-run:
	$(eval top := $(call orfs_var,$(FZ_BLOCK),DESIGN_NAME))
	$(eval nick := $(call orfs_var,$(FZ_BLOCK),DESIGN_NICKNAME))
	$(eval out := $(SYNTH_ROOT)/$(nick))
	@echo "synth: $(FZ_BLOCK) ($(top)) at $$(git rev-parse --short HEAD)"
	@mkdir -p $(out)
	@rm -f $(out)/synth.sha256
	@git rev-parse HEAD > $(out)/commit.txt
	DESIGN_NAME=$(top) SYNTH_THREADS=$(SYNTH_THREADS) \
	  SYNTH_KEEP_MODULES="$(call orfs_var,$(FZ_BLOCK),FZ_PROOF_UNITS)" $(SYNTH) tools/synth.tcl $(top) \
	  $(call orfs_var,$(FZ_BLOCK),FZ_FILE_LIST) syn/fz.sdc $(out) \
	  "$(call orfs_var,$(FZ_BLOCK),DONT_USE_CELLS)" \
	  $(call orfs_var,$(FZ_BLOCK),FZ_WC_CELL_LIBS) > $(out)/synth.log 2>&1 \
	  || { tail -20 $(out)/synth.log; exit 1; }
	@grep -h "FLOW-04[0-6]\|FLOW-06[0-9]\|FLOW-08[5-6]" $(out)/synth.log || true
	mv $(out)/$(top).v $(out)/$(top).gates.v
	DESIGN_NAME=$(top) FZ_NETLIST=$(out)/$(top).gates.v FZ_HOLD_NETLIST=$(out)/$(top).v SDC_FILE=syn/fz.sdc \
	  WC_LIB_FILES="$(call orfs_var,$(FZ_BLOCK),FZ_WC_CELL_LIBS)" FZ_DONT_USE="$(call orfs_var,$(FZ_BLOCK),DONT_USE_CELLS)" \
	  FZ_LEF_FILES="$(call orfs_var,$(FZ_BLOCK),TECH_LEF) $(call orfs_var,$(FZ_BLOCK),SC_LEF) $(call orfs_var,$(FZ_BLOCK),ADDITIONAL_LEFS)" \
	  FZ_KEEP_MODULES="$(call orfs_var,$(FZ_BLOCK),FZ_PROOF_UNITS)" FZ_HOLD_SUMMARY=$(out)/hold_summary.txt \
	  $(LAYOUT) -exit syn/hold.tcl > $(out)/hold.log 2>&1 \
	  || { tail -20 $(out)/hold.log; exit 1; }
	@grep "^hold:" $(out)/hold.log
	DESIGN_NAME=$(top) FZ_NETLIST=$(out)/$(top).v SDC_FILE=syn/fz.sdc FZ_TIMING_DIR=$(out) \
	  WC_LIB_FILES="$(call orfs_var,$(FZ_BLOCK),FZ_WC_CELL_LIBS)" \
	  BC_LIB_FILES="$(call orfs_var,$(FZ_BLOCK),FZ_BC_CELL_LIBS)" \
	  sta -no_splash -exit syn/time.tcl > $(out)/time.log 2>&1 \
	  || { tail -20 $(out)/time.log; exit 1; }
	@grep "^time:" $(out)/time.log
	@$(call synth_stamp,$(out)/synth.sha256)

# Write the timing models of a synthesized block, one corner a run
model-block:
	$(eval top := $(call orfs_var,$(FZ_BLOCK),DESIGN_NAME))
	$(eval out := $(SYNTH_ROOT)/$(call orfs_var,$(FZ_BLOCK),DESIGN_NICKNAME))
	@$(call synth_fingerprint,$(out)/$(top).v syn/fz.sdc syn/model.tcl,$(top) \
	    / $(call orfs_var,$(FZ_BLOCK),FZ_WC_CELL_LIBS) / $(call orfs_var,$(FZ_BLOCK),FZ_BC_CELL_LIBS),sta -version); \
	  $(call synth_reuse,$(out)/model.sha256,model-block-run,$(out)/$(top)_WC.lib $(out)/$(top)_BC.lib,models)

model-block-run:
	$(eval top := $(call orfs_var,$(FZ_BLOCK),DESIGN_NAME))
	$(eval out := $(SYNTH_ROOT)/$(call orfs_var,$(FZ_BLOCK),DESIGN_NICKNAME))
	@test -f $(out)/$(top).v || { echo "model: no netlist $(out)/$(top).v, run make synth-block first"; exit 1; }
	@rm -f $(out)/model.sha256
	@for corner in WC BC; do \
	  echo "model: $(FZ_BLOCK) ($(top)) at $$corner"; \
	  rm -f $(out)/$(top)_$$corner.lib; \
	  DESIGN_NAME=$(top) FZ_NETLIST=$(out)/$(top).v SDC_FILE=syn/fz.sdc FZ_MODEL_CORNER=$$corner \
	    FZ_MODEL_FILE=$(out)/$(top)_$$corner.lib \
	    WC_LIB_FILES="$(call orfs_var,$(FZ_BLOCK),FZ_WC_CELL_LIBS)" \
	    BC_LIB_FILES="$(call orfs_var,$(FZ_BLOCK),FZ_BC_CELL_LIBS)" \
	    sta -no_splash -exit syn/model.tcl > $(out)/model_$$corner.log 2>&1 \
	    && test -s $(out)/$(top)_$$corner.lib || { tail -20 $(out)/model_$$corner.log; exit 1; }; \
	done
	@$(call synth_stamp,$(out)/model.sha256)

# Synthesize the top of a whole build with its blocks as macros, and time it at
# both corners with the blocks' models
block_models = $(addsuffix _$(1).lib,$(join $(addsuffix /,$(block_dirs)),$(block_tops)))

# The blocks' models are among the inputs, so a block synthesized again also
# times its whole build again.
synth-build:
	$(eval top := $(call orfs_var,$(FZ_BLOCK),DESIGN_NAME))
	$(eval out := $(SYNTH_ROOT)/$(call orfs_var,$(FZ_BLOCK),DESIGN_NICKNAME))
	$(eval blocks := $(call orfs_var,$(FZ_BLOCK),FZ_MODEL_BLOCKS))
	$(eval block_tops := $(foreach block,$(blocks),$(call orfs_var,$(block),DESIGN_NAME)))
	$(eval block_dirs := $(foreach block,$(blocks),$(SYNTH_ROOT)/$(call orfs_var,$(block),DESIGN_NICKNAME)))
	@$(call synth_sources,$(call orfs_var,$(FZ_BLOCK),FZ_FILE_LIST)); \
	  $(call synth_fingerprint,$$sources syn/fz.sdc tools/synth.tcl syn/time.tcl syn/crossings.tcl \
	    $(call block_models,WC) $(call block_models,BC),$(top) $(block_tops) \
	    / $(call orfs_var,$(FZ_BLOCK),DONT_USE_CELLS) / $(call orfs_var,$(FZ_BLOCK),FZ_WC_CELL_LIBS) \
	    / $(call orfs_var,$(FZ_BLOCK),FZ_BC_CELL_LIBS),$(SYNTH_VERSION)); \
	  $(call synth_reuse,$(out)/synth.sha256,synth-build-run,$(out)/$(top).v $(out)/time.log,netlist)

synth-build-run:
	$(eval top := $(call orfs_var,$(FZ_BLOCK),DESIGN_NAME))
	$(eval out := $(SYNTH_ROOT)/$(call orfs_var,$(FZ_BLOCK),DESIGN_NICKNAME))
	$(eval blocks := $(call orfs_var,$(FZ_BLOCK),FZ_MODEL_BLOCKS))
	$(eval block_tops := $(foreach block,$(blocks),$(call orfs_var,$(block),DESIGN_NAME)))
	$(eval block_dirs := $(foreach block,$(blocks),$(SYNTH_ROOT)/$(call orfs_var,$(block),DESIGN_NICKNAME)))
	@test -n "$(blocks)" || { echo "synth: $(FZ_BLOCK) names no blocks in FZ_MODEL_BLOCKS"; exit 1; }
	@echo "synth: $(FZ_BLOCK) ($(top)) at $$(git rev-parse --short HEAD), blocks $(blocks)"
	@mkdir -p $(out)
	@rm -f $(out)/synth.sha256
	@git rev-parse HEAD > $(out)/commit.txt
	@for model in $(call block_models,WC) $(call block_models,BC); do \
	  test -s $$model || { echo "synth: no model $$model, run make model-block first"; exit 1; }; \
	done
	@rm -f $(out)/blocks.txt
	@$(foreach index,$(shell seq $(words $(blocks))),echo "$(word $(index),$(block_tops)) $(word $(index),$(block_dirs))" >> $(out)/blocks.txt;)
	DESIGN_NAME=$(top) SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_BLACKBOXES="$(block_tops)" $(SYNTH) tools/synth.tcl $(top) \
	  $(call orfs_var,$(FZ_BLOCK),FZ_FILE_LIST) syn/fz.sdc $(out) \
	  "$(call orfs_var,$(FZ_BLOCK),DONT_USE_CELLS)" \
	  $(call orfs_var,$(FZ_BLOCK),FZ_WC_CELL_LIBS) > $(out)/synth.log 2>&1 \
	  || { tail -20 $(out)/synth.log; exit 1; }
	DESIGN_NAME=$(top) FZ_NETLIST=$(out)/$(top).v SDC_FILE=syn/fz.sdc FZ_TIMING_DIR=$(out) \
	  WC_LIB_FILES="$(call orfs_var,$(FZ_BLOCK),FZ_WC_CELL_LIBS)" \
	  BC_LIB_FILES="$(call orfs_var,$(FZ_BLOCK),FZ_BC_CELL_LIBS)" \
	  FZ_MODELS_WC="$(call block_models,WC)" FZ_MODELS_BC="$(call block_models,BC)" \
	  sta -no_splash -exit syn/time.tcl > $(out)/time.log 2>&1 \
	  || { tail -20 $(out)/time.log; exit 1; }
	@grep "^time:" $(out)/time.log
	@$(call synth_stamp,$(out)/synth.sha256)

# Layout settings of make pnr
PNR_CORES ?= 4
PNR_RESULTS = $(SYNTH_ROOT)/orfs_$(1)/results/asap7/$(2)/base

# Name each design of a block's flow for the report: the block, and the blocks
# of its BLOCKS laid out inside the same flow
pnr_designs = $(foreach nick,$(call orfs_var,$(1),DESIGN_NICKNAME),$(SYNTH_ROOT)/orfs_$(1):$(nick) \
	$(foreach module,$(call orfs_var,$(1),BLOCKS),$(SYNTH_ROOT)/orfs_$(1):$(nick)_$(module)))

# Lay out each block, prove it against its RTL and print the table. A block that
# fails does not stop the others, so that the table shows every block.
pnr: synth-tools
	@command -v $(LAYOUT) > /dev/null || { echo "pnr: layout tool missing"; exit 1; }
	@command -v $(EQUIV) > /dev/null || { echo "pnr: equivalence checker missing"; exit 1; }
	@failed=""; \
	for block in $(PNR_BLOCKS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-block FZ_BLOCK=$$block \
	    || failed="$$failed $$block"; \
	done; \
	python3 syn/pnr_report.py $(foreach block,$(PNR_BLOCKS),$(call pnr_designs,$(block))) || failed="$$failed report"; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi

# Synthesize one block and run the stock flow on its netlist. The copies of the
# netlist and the SDC are given to make as old files, because the flow would
# otherwise run its own synthesis step again. A whole build is synthesized as
# its top and its blocks, and the stock flow lays out each block of BLOCKS
# from syn/<module>/config.mk before the top. Each block is then proved apart.
.PHONY: pnr-block pnr-layout pnr-clean
pnr-block:
	$(eval blocks := $(call orfs_var,$(FZ_BLOCK),FZ_MODEL_BLOCKS))
	$(eval nick := $(call orfs_var,$(FZ_BLOCK),DESIGN_NICKNAME))
	@for block in $(blocks); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-block model-block FZ_BLOCK=$$block || exit 1; \
	done
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(if $(blocks),synth-build,synth-block) FZ_BLOCK=$(FZ_BLOCK)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-layout FZ_BLOCK=$(FZ_BLOCK)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-clean FZ_BLOCK=$(FZ_BLOCK)
	@failed=""; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) equiv-block FZ_BLOCK=$(FZ_BLOCK) || failed="$$failed $(FZ_BLOCK)"; \
	for block in $(blocks); do \
	  module=$$($(call ORFS,$$block) print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: //p'); \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) equiv-block FZ_BLOCK=$$block \
	    FZ_LAYOUT_WORK=$(SYNTH_ROOT)/orfs_$(FZ_BLOCK) FZ_LAYOUT_NICK=$(nick)_$$module || failed="$$failed $$block"; \
	done; \
	[ -z "$$failed" ] || { echo "pnr: equivalence failed:$$failed"; exit 1; }

pnr-layout:
	$(eval top := $(call orfs_var,$(FZ_BLOCK),DESIGN_NAME))
	$(eval nick := $(call orfs_var,$(FZ_BLOCK),DESIGN_NICKNAME))
	$(eval designs := $(nick) $(addprefix $(nick)_,$(call orfs_var,$(FZ_BLOCK),BLOCKS)))
	$(eval work := $(SYNTH_ROOT)/orfs_$(FZ_BLOCK))
	$(eval results := $(call PNR_RESULTS,$(FZ_BLOCK),$(nick)))
	@echo "pnr: $(FZ_BLOCK) ($(top)) at $$(git rev-parse --short HEAD) on $(PNR_CORES) cores"
	@rm -rf $(foreach design,$(designs),$(foreach dir,results logs reports objects,$(work)/$(dir)/asap7/$(design))) \
	  $(work)/equivalence_*.txt $(work)/equiv
	@mkdir -p $(results)
	@git rev-parse HEAD > $(work)/commit.txt
	cp -p $(SYNTH_ROOT)/$(nick)/$(top).v $(results)/1_2_yosys.v
	cp -p syn/fz.sdc $(results)/1_2_yosys.sdc
	$(call ORFS,$(FZ_BLOCK)) -o $(results)/1_2_yosys.v -o $(results)/1_2_yosys.sdc \
	  OPENROAD_EXE=$$(command -v $(LAYOUT)) NUM_CORES=$(PNR_CORES) finish \
	  > $(work)/flow.log 2>&1 || { tail -30 $(work)/flow.log; exit 1; }
	@echo "pnr: $(FZ_BLOCK) routed, log in $(work)/flow.log"

include tools/equiv.mk

# Remove the intermediate databases of every design of a block's flow once the
# flow has ended. The report reads the logs and reports, the proofs read the
# first and the routed netlist, and the gate-level runs the routed netlists,
# which stay with the final layout, the abstracts and the timing models. The
# flow folders of the small build took the disk past its end otherwise.
pnr-clean:
	$(eval nick := $(call orfs_var,$(FZ_BLOCK),DESIGN_NICKNAME))
	$(eval designs := $(nick) $(addprefix $(nick)_,$(call orfs_var,$(FZ_BLOCK),BLOCKS)))
	$(eval work := $(SYNTH_ROOT)/orfs_$(FZ_BLOCK))
	@for design in $(designs); do \
	  results=$(work)/results/asap7/$$design/base; \
	  test -f $$results/6_final.v || { echo "pnr: no routed netlist of $$design, nothing removed"; continue; }; \
	  before=$$(du -sm $(work) | cut -f1); \
	  rm -f $$results/[1-5]_*.odb $$results/6_1_*.odb $$results/*.tmp.*; \
	  rm -rf $(work)/objects/asap7/$$design; \
	  echo "pnr: removed the intermediate files of $$design, $$before MB to $$(du -sm $(work) | cut -f1) MB"; \
	done
	@df -h $(SYNTH_ROOT) | tail -1 | awk '{ print "pnr: " $$4 " free on the disk" }'
