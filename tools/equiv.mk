# Equivalence of each routed netlist to its RTL

EQUIV_WALL ?= 2400
# Budgets of single units that need more than EQUIV_WALL to decide
EQUIV_WALL_fz_governor ?= 4800
EQUIV_THREADS ?= 4
EQUIV_RSS_GB ?= 8
EQUIV_STAGES ?= read words mapped sized
EQUIV_MACROS := fakeram7_2048x39 fakeram7_256x32
EQUIV_BOXES := $(foreach macro,$(EQUIV_MACROS),--blackbox $(macro))

# Registers that the RTL proof of a module puts into boxes, by hierarchical
# name. The reset retiming flop of the cluster tile drives every clear and clock
# gate enable of the tile, and the pulse rule finds no partner of its own for it
# in the RTL, because the flop cell of the netlist stores the complement. The
# rule then drops the whole ladder of stages, and the search without it finds no
# relation between the registers.
EQUIV_CUT_fz_cluster_tile ?= u_reset_retime.stage_q

# The netlist that gatesyn wrote, which its stages describe: $(1) top, $(2)
# nickname, $(3) block. The hold repair of a block writes <top>.v from it, and
# the top of a whole build is not repaired.
equiv_synth_netlist = $(SYNTH_ROOT)/$(2)/$(1)$(if $(call orfs_var,$(3),FZ_MODEL_BLOCKS),,.gates).v

# Take the clocks and resets of one module from its netlist. Every clock is
# named, and with two clocks the pulse rule is off. The resets are named for the
# RTL proof.
equiv_controls = controls=$$(python3 $(CURDIR)/syn/netlist_module.py $(1) $(2) --controls) || exit 1; \
	clocks=$$(for name in $$controls; do case $$name in clk|tck) printf "'%s', " $$name;; esac; done | sed 's/, $$//'); \
	resets=$$(for name in $$controls; do case $$name in rst_n|trst_n) printf "%s: 0, " $$name;; esac; done | sed 's/, $$//'); \
	case "$$clocks" in *,*) rule="control_rule: off";; *) rule="";; esac

# Fill in one job file: $(1) top, $(2) golden, $(3) candidate, $(4) template, $(5) job.
# A unit of logic alone has no clock or reset, and the checker refuses a job
# that names an empty reset, so its job leaves out the clock and reset lines.
equiv_job = case "$$clocks" in "") unclocked="-e /^clock:/d -e /^reset:/d -e /^reset_cycles:/d";; \
	  *) unclocked="";; esac; \
	sed $$unclocked -e "s|@TOP@|$(1)|" -e "s|@GOLDEN@|$(2)|" -e "s|@CANDIDATE@|$(3)|" \
	-e "s|@CLOCKS@|$$clocks|" -e "s|@CONTROL_RULE@|$$rule|" -e "s|@RESETS@|$$resets|" \
	-e "s|@LIBS@|$(foreach lib,$(libs),'$(lib)',)|" -e "s|,\]|]|" \
	-e "s|@WALL@|$${wall:-$(EQUIV_WALL)}|" -e "s|@RSS@|$(EQUIV_RSS_GB)|" -e "s|@THREADS@|$(EQUIV_THREADS)|" \
	tools/$(4) > $(5)

# Run the checker in one folder and keep its verdict there. A verdict other than
# pass does not stop the recipe here, so that every step runs and is reported.
# EQCHECK_VERBOSE puts the ladder's rungs, links and parts in run.log, with the
# reason when the ladder is dropped, which the report gives only in one line.
equiv_run = cd $(1) && { EQCHECK_VERBOSE=1 $(EQUIV) --config job.yaml > run.log 2>&1; echo $$? > status.txt; }; \
	grep "^ladder:" $(1)/run.log | sed 's/^/equiv: /'; \
	python3 $(CURDIR)/tools/equiv_result.py $(1)/report.json $$(cat $(1)/status.txt) $(1)/verdict.txt \
	  --netlist $(1)/in/$(2) --summary $(3) --name $(4) || true

# Keep only the stages of EQUIV_STAGES in the ladder, because every stage costs
# memory: the node alone peaked at 1.19 GB with all 31 stages and at 0.71 GB
# with these four. The hints only guide the search, so leaving stages out
# cannot make a wrong netlist pass.
equiv_stages = awk -F'\t' -v keep="$(EQUIV_STAGES)" \
	'BEGIN { count = split(keep, names, " "); for (i = 1; i <= count; i++) wanted[names[i]] = 1 } \
	$$1 != "stage" || ($$2 in wanted)' $(1)/ladder.txt > $(1)/ladder.kept && mv $(1)/ladder.kept $(1)/ladder.txt && \
	test $$(grep -c "^stage" $(1)/ladder.txt) -ge 2

# Keep the black boxes of a reference, each with its blackbox mark, but the RAM
# macros, which are read from their Liberty files. Name the box file among the
# inputs where it holds any.
equiv_box_file = awk '/^\(\*/ { marks = marks $$0 "\n"; next } \
	/^module / { keep = ($$2 !~ /^fakeram/); if (keep) printf "%s", marks; marks = "" } keep' \
	$(1)/ref.v.boxes > $(1)/units.boxes
equiv_inputs = if grep -q "^module " $(1)/units.boxes; then \
	  golden="['in/ref.v', 'in/units.boxes']"; candidate="['in/net.v', 'in/units.boxes']"; \
	  else golden="'in/ref.v'"; candidate="'in/net.v'"; fi

comma := ,

# Join the verdicts of several runs: pass only when every run passed, else the
# worst word found
equiv_join = for word in fail error refused undecided; do \
	  if grep -qx $$word $(1); then echo $$word; exit 0; fi; done; \
	  if [ -s $(1) ] && ! grep -qvx pass $(1); then echo pass; else echo error; fi

.PHONY: equiv-block equiv-block-whole equiv-block-units equiv-rtl equiv-rtl-whole equiv-rtl-units

# The proof goes in two steps, because the stages of synthesis that guide the
# RTL proof describe gatesyn's own netlist, and the hold repair and the layout
# add buffers and resize cells. gatesyn's netlist is proved against the RTL with
# the stages as hints (equiv-rtl), and the routed netlist against gatesyn's
# register by register. The routed netlist holds the hold buffers of the repair
# as well as those of the layout, so the chain from RTL to layout has no gap
# without a step of its own for the repaired netlist that was laid out. The
# split also tells a synthesis fault from a layout one. The checker refuses
# inputs in its working folder and paths through links, so each folder holds
# its inputs one level below. A block laid out inside the flow of a whole build
# names that flow's folder and its own results there (FZ_LAYOUT_WORK,
# FZ_LAYOUT_NICK). The blocks of a whole build are black boxes in its top,
# compared at their pins.
#
# A block with proof units is still proved whole from routed to synthesized,
# because the layout moves cells across unit borders and adds ports to the
# units, which the checker refuses unit by unit. Its synthesized netlist keeps
# the units, and equiv-rtl proves each of them against its RTL.
equiv-block:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) equiv-block-whole FZ_BLOCK=$(FZ_BLOCK)

equiv-block-whole:
	$(eval top := $(call orfs_var,$(FZ_BLOCK),DESIGN_NAME))
	$(eval nick := $(call orfs_var,$(FZ_BLOCK),DESIGN_NICKNAME))
	$(eval work := $(or $(FZ_LAYOUT_WORK),$(SYNTH_ROOT)/orfs_$(FZ_BLOCK)))
	$(eval design := $(or $(FZ_LAYOUT_NICK),$(nick)))
	$(eval results := $(work)/results/asap7/$(design)/base)
	$(eval netlist := $(SYNTH_ROOT)/$(nick)/$(top).v)
	$(eval gates := $(call equiv_synth_netlist,$(top),$(nick),$(FZ_BLOCK)))
	$(eval dir := $(work)/equiv/$(design))
	$(eval verdict := $(work)/equivalence_$(design).txt)
	$(eval libs := $(call orfs_var,$(FZ_BLOCK),FZ_WC_CELL_LIBS))
	$(eval model_blocks := $(call orfs_var,$(FZ_BLOCK),FZ_MODEL_BLOCKS))
	@echo "equiv: $(FZ_BLOCK) ($(top)), RTL to synthesis to layout"
	@rm -rf $(dir) $(verdict)
	@mkdir -p $(dir)/in
	@test -f $(results)/6_final.v || { echo "equiv: no routed netlist"; echo error > $(verdict); exit 1; }
	@cmp -s $(netlist) $(results)/1_2_yosys.v || { echo "equiv: $(netlist) is not the netlist that was laid out"; \
	  echo error > $(verdict); exit 1; }
	@test -f $(gates) || { echo "equiv: no netlist $(gates)"; echo error > $(verdict); exit 1; }
	cp $(gates) $(dir)/in/synth.v
	cp $(results)/6_final.v $(dir)/in/routed.v
	@$(foreach block,$(model_blocks),python3 syn/netlist_module.py \
	  $(SYNTH_ROOT)/$(call orfs_var,$(block),DESIGN_NICKNAME)/$(call orfs_var,$(block),DESIGN_NAME).v \
	  $(call orfs_var,$(block),DESIGN_NAME) --ports $(dir)/in/box.v > /dev/null \
	  && cat $(dir)/in/box.v >> $(dir)/in/blocks.v || { echo error > $(verdict); exit 1; };) rm -f $(dir)/in/box.v
	@$(call equiv_controls,$(netlist),$(top)); \
	  $(call equiv_job,$(top),$(if $(model_blocks),['in/synth.v'$(comma) 'in/blocks.v'],'in/synth.v'),$(if $(model_blocks),['in/routed.v'$(comma) 'in/blocks.v'],'in/routed.v'),equiv_layout.job,$(dir)/job.yaml)
	@echo "equiv: routed netlist against $(notdir $(gates))"
	@$(call equiv_run,$(dir),routed.v,$(dir)/summary.txt,layout)
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) equiv-rtl FZ_BLOCK=$(FZ_BLOCK)
	@rtl=$$(cat $(SYNTH_ROOT)/orfs_$(FZ_BLOCK)/equiv/rtl/verdict.txt 2> /dev/null || echo error); \
	  layout=$$(cat $(dir)/verdict.txt 2> /dev/null || echo error); \
	  echo "equiv: RTL to synthesis $$rtl, synthesis to layout $$layout"; \
	  if [ $$rtl != pass ]; then echo $$rtl; else echo $$layout; fi > $(verdict); \
	  [ $$rtl = pass ] && [ $$layout = pass ]

# Prove the synthesized netlist against the RTL, whole or unit by unit as
# FZ_PROOF_UNITS in syn/config.mk asks. The verdict goes to equiv/rtl/verdict.txt.
equiv-rtl:
	$(eval units := $(call orfs_var,$(FZ_BLOCK),FZ_PROOF_UNITS))
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(if $(strip $(units)),equiv-rtl-units FZ_PROOF_UNITS="$(strip $(units))",equiv-rtl-whole) FZ_BLOCK=$(FZ_BLOCK)

# The RAM macros are read from their Liberty files, not from the box file that
# the reference comes with, because the stages name the macros and are read
# with the libraries alone. With the box file the ladder was left out.
# EQUIV_CUT_<top> names the registers that go into boxes in the reference, the
# netlist and every stage alike.
equiv-rtl-whole:
	$(eval top := $(call orfs_var,$(FZ_BLOCK),DESIGN_NAME))
	$(eval nick := $(call orfs_var,$(FZ_BLOCK),DESIGN_NICKNAME))
	$(eval netlist := $(call equiv_synth_netlist,$(top),$(nick),$(FZ_BLOCK)))
	$(eval cut := $(strip $(EQUIV_CUT_$(top))))
	$(eval dir := $(SYNTH_ROOT)/orfs_$(FZ_BLOCK)/equiv/rtl)
	$(eval libs := $(call orfs_var,$(FZ_BLOCK),FZ_WC_CELL_LIBS))
	$(eval boxes := $(foreach block,$(call orfs_var,$(FZ_BLOCK),FZ_MODEL_BLOCKS),$(call orfs_var,$(block),DESIGN_NAME)))
	@echo "equiv: $(FZ_BLOCK) ($(top)), $(notdir $(netlist)) against the RTL"
	@rm -rf $(dir) && mkdir -p $(dir)/in
	@test -f $(netlist) || { echo "equiv: no netlist $(netlist)"; echo error > $(dir)/verdict.txt; exit 1; }
	$(SYNTH) ref --top $(top) -f $(call orfs_var,$(FZ_BLOCK),FZ_FILE_LIST) $(EQUIV_BOXES) \
	  $(foreach box,$(boxes),--blackbox $(box)) \
	  --findings $(dir)/in/ref.found -o $(dir)/in/ref.v > $(dir)/ref.log 2>&1 \
	  || { tail -20 $(dir)/ref.log; echo error > $(dir)/verdict.txt; exit 1; }
	@$(call equiv_box_file,$(dir)/in)
	cp $(netlist) $(dir)/in/net.v
	cp -r $(SYNTH_ROOT)/$(nick)/stages $(dir)/in/stages
	@$(call equiv_stages,$(dir)/in/stages) || { echo "equiv: the ladder keeps fewer than two stages"; \
	  echo error > $(dir)/verdict.txt; exit 1; }
	@echo "equiv: ladder of $$(grep "^stage" $(dir)/in/stages/ladder.txt | cut -f2 | tr '\n' ' ')"
	$(if $(cut),@python3 tools/equiv_cut.py --registers $(cut) --liberty $(libs) --reference $(dir)/in/ref.v \
	  --candidate $(dir)/in/net.v --stages $(dir)/in/stages --names $(dir)/cut.txt \
	  || { echo "equiv: the registers $(cut) cannot be cut"; echo error > $(dir)/verdict.txt; exit 1; })
	@$(call equiv_controls,$(netlist),$(top)); $(call equiv_inputs,$(dir)/in); \
	  $(call equiv_job,$(top),$$golden,$$candidate,equiv_rtl.job,$(dir)/job.yaml)
	@$(call equiv_run,$(dir),net.v,$(dir)/summary.txt,$(top))
	@[ "$$(cat $(dir)/verdict.txt)" = pass ]

# A block too large to prove whole keeps the units of FZ_PROOF_UNITS as modules
# of their own through synthesis and layout, each with the ports of its RTL.
# Each unit of the netlist is proved against its RTL with the other units as
# black boxes, and so is the block's top, where the boxes are compared at
# their pins. No step compares the whole block. equiv-rtl-units takes
# gatesyn's netlist, and equiv-block-units the routed one of a layout.
equiv-block-units:
	$(eval top := $(call orfs_var,$(FZ_BLOCK),DESIGN_NAME))
	$(eval nick := $(call orfs_var,$(FZ_BLOCK),DESIGN_NICKNAME))
	$(eval work := $(or $(FZ_LAYOUT_WORK),$(SYNTH_ROOT)/orfs_$(FZ_BLOCK)))
	$(eval design := $(or $(FZ_LAYOUT_NICK),$(nick)))
	$(eval results := $(work)/results/asap7/$(design)/base)
	$(eval verdict := $(work)/equivalence_$(design).txt)
	@echo "equiv: $(FZ_BLOCK) ($(top)), routed netlist against the RTL unit by unit"
	@rm -f $(verdict)
	@test -f $(results)/6_final.v || { echo "equiv: no routed netlist"; echo error > $(verdict); exit 1; }
	@cmp -s $(SYNTH_ROOT)/$(nick)/$(top).v $(results)/1_2_yosys.v || { \
	  echo "equiv: $(SYNTH_ROOT)/$(nick)/$(top).v is not the netlist that was laid out"; echo error > $(verdict); exit 1; }
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) equiv-units FZ_BLOCK=$(FZ_BLOCK) \
	  FZ_UNITS_NETLIST=$(results)/6_final.v FZ_UNITS_DIR=$(work)/equiv/$(design)
	@verdict=$$(cat $(work)/equiv/$(design)/verdict.txt 2> /dev/null || echo error); \
	  echo $$verdict > $(verdict); echo "equiv: $(design) against the RTL: $$verdict"; [ $$verdict = pass ]

equiv-rtl-units:
	$(eval top := $(call orfs_var,$(FZ_BLOCK),DESIGN_NAME))
	$(eval nick := $(call orfs_var,$(FZ_BLOCK),DESIGN_NICKNAME))
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) equiv-units FZ_BLOCK=$(FZ_BLOCK) \
	  FZ_UNITS_NETLIST=$(call equiv_synth_netlist,$(top),$(nick),$(FZ_BLOCK)) \
	  FZ_UNITS_DIR=$(SYNTH_ROOT)/orfs_$(FZ_BLOCK)/equiv/rtl

# Prove FZ_UNITS_NETLIST unit by unit in FZ_UNITS_DIR. The stages of the
# synthesis describe the whole block, which is over the checker's size limit,
# so no ladder is given and each unit is proved without hints.
equiv-units:
	$(eval top := $(call orfs_var,$(FZ_BLOCK),DESIGN_NAME))
	$(eval netlist := $(FZ_UNITS_NETLIST))
	$(eval dir := $(FZ_UNITS_DIR))
	$(eval libs := $(call orfs_var,$(FZ_BLOCK),FZ_WC_CELL_LIBS))
	$(eval list := $(call orfs_var,$(FZ_BLOCK),FZ_FILE_LIST))
	$(eval modules := $(call orfs_var,$(FZ_BLOCK),FZ_PROOF_UNITS) $(top))
	@echo "equiv: $(FZ_BLOCK) ($(top)), $(notdir $(netlist)) against the RTL in $(words $(modules)) units"
	@rm -rf $(dir) && mkdir -p $(dir)
	@test -f $(netlist) || { echo "equiv: no netlist $(netlist)"; echo error > $(dir)/verdict.txt; exit 1; }
	@for module in $(modules); do \
	  unit=$(dir)/$$module; mkdir -p $$unit/in; \
	  echo "equiv: unit $$module"; \
	  wall=$(EQUIV_WALL); for pair in $(foreach unit,$(modules),$(if $(EQUIV_WALL_$(unit)),$(unit)=$(EQUIV_WALL_$(unit)))); do \
	    [ "$${pair%%=*}" != $$module ] || wall=$${pair#*=}; done; \
	  boxes=$$(for other in $(modules); do [ $$other = $$module ] || printf -- "--blackbox %s " $$other; done); \
	  if ! $(SYNTH) ref --top $$module -f $(list) $(EQUIV_BOXES) $$boxes --findings $$unit/in/ref.found \
	      -o $$unit/in/ref.v > $$unit/ref.log 2>&1 \
	    || ! python3 syn/netlist_module.py $(netlist) $$module --output $$unit/in/net.v; then \
	    tail -5 $$unit/ref.log; echo error > $$unit/verdict.txt; echo "$$module error" >> $(dir)/summary.txt; continue; \
	  fi; \
	  $(call equiv_box_file,$$unit/in); $(call equiv_inputs,$$unit/in); \
	  $(call equiv_controls,$$unit/in/net.v,$$module); \
	  $(call equiv_job,$$module,$$golden,$$candidate,equiv_units.job,$$unit/job.yaml); \
	  grep "^budget_wall_s" $$unit/job.yaml; \
	  ( $(call equiv_run,$$unit,net.v,$(dir)/summary.txt,$$module) ); \
	  rm -rf $$unit/in; \
	done
	@echo "equiv: unit verdicts"; column -t $(dir)/summary.txt
	@cut -d' ' -f2 $(dir)/summary.txt > $(dir)/verdicts.txt; \
	  test $$(wc -l < $(dir)/verdicts.txt) -eq $(words $(modules)) || echo error >> $(dir)/verdicts.txt; \
	  verdict=$$($(call equiv_join,$(dir)/verdicts.txt)); echo $$verdict > $(dir)/verdict.txt; \
	  echo "equiv: $(FZ_BLOCK) against the RTL: $$verdict"; [ $$verdict = pass ]
