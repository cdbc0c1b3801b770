# Equivalence of each routed netlist to its RTL

EQUIV_WALL ?= 2400
EQUIV_THREADS ?= 4
EQUIV_RSS_GB ?= 8
EQUIV_STAGES ?= read words mapped sized
EQUIV_BOXES := --blackbox fakeram7_2048x39 --blackbox fakeram7_256x32

# Fill in one job file. Every clock is named, and with two clocks the pulse
# rule is off. The resets are named for the RTL proof.
equiv_job = sed -e "s|@TOP@|$(top)|" -e "s|@CLOCKS@|$$clocks|" -e "s|@CONTROL_RULE@|$$rule|" \
	-e "s|@RESETS@|$$resets|" -e "s|@LIBS@|$(foreach lib,$(libs),'$(lib)',)|" -e "s|,\]|]|" \
	-e "s|@WALL@|$(EQUIV_WALL)|" -e "s|@RSS@|$(EQUIV_RSS_GB)|" -e "s|@THREADS@|$(EQUIV_THREADS)|" \
	tools/$(1) > $(2)

# Run the checker in one folder and keep its verdict there. A verdict other than
# pass does not stop the recipe here, so that both steps run and are reported.
equiv_run = cd $(1) && { $(EQUIV) --config job.yaml > run.log 2>&1; echo $$? > status.txt; }; \
	python3 $(CURDIR)/tools/equiv_result.py $(1)/report.json $$(cat $(1)/status.txt) $(1)/verdict.txt \
	  --netlist $(1)/in/$(2) || true

# Keep only the stages of EQUIV_STAGES in the ladder, because every stage costs
# memory: the node alone peaked at 1.19 GB with all 31 stages and at 0.71 GB
# with these four. The hints only guide the search, so leaving stages out
# cannot make a wrong netlist pass.
equiv_stages = awk -F'\t' -v keep="$(EQUIV_STAGES)" \
	'BEGIN { count = split(keep, names, " "); for (i = 1; i <= count; i++) wanted[names[i]] = 1 } \
	$$1 != "stage" || ($$2 in wanted)' $(1)/ladder.txt > $(1)/ladder.kept && mv $(1)/ladder.kept $(1)/ladder.txt && \
	test $$(grep -c "^stage" $(1)/ladder.txt) -ge 2

# The proof goes in two steps, because the stages of synthesis that guide the
# RTL proof name the synthesized netlist, and the layout resizes its cells and
# adds clock tree, hold and tie cells. The synthesized netlist is proved against
# the RTL with the stages as hints, and the routed netlist against the
# synthesized one register by register. The split also tells a synthesis fault
# from a layout one. The checker refuses inputs in its working folder and paths
# through links, so each folder holds its inputs one level below.
# The RAM macros are read from their Liberty files, not from the box file that
# the reference comes with, because the stages name the macros and are read
# with the libraries alone. With the box file the ladder was left out.
.PHONY: equiv-block
equiv-block:
	$(eval top := $(call orfs_var,$(FZ_BLOCK),DESIGN_NAME))
	$(eval nick := $(call orfs_var,$(FZ_BLOCK),DESIGN_NICKNAME))
	$(eval work := $(SYNTH_ROOT)/orfs_$(FZ_BLOCK))
	$(eval results := $(call PNR_RESULTS,$(FZ_BLOCK),$(nick)))
	$(eval netlist := $(SYNTH_ROOT)/$(nick)/$(top).v)
	$(eval dir := $(work)/equiv)
	$(eval libs := $(call orfs_var,$(FZ_BLOCK),WC_LIB_FILES))
	@echo "equiv: $(FZ_BLOCK) ($(top)), RTL to synthesis to layout"
	@rm -rf $(dir) $(work)/equivalence.txt
	@mkdir -p $(dir)/rtl/in $(dir)/layout/in
	@test -f $(results)/6_final.v || { echo "equiv: no routed netlist"; echo error > $(work)/equivalence.txt; exit 1; }
	@cmp -s $(netlist) $(results)/1_2_yosys.v || { echo "equiv: $(netlist) is not the netlist that was laid out"; \
	  echo error > $(work)/equivalence.txt; exit 1; }
	$(SYNTH) ref --top $(top) -f $(call orfs_var,$(FZ_BLOCK),FZ_FILE_LIST) $(EQUIV_BOXES) \
	  --findings $(dir)/rtl/in/ref.found -o $(dir)/rtl/in/ref.v > $(dir)/rtl/ref.log 2>&1 \
	  || { tail -20 $(dir)/rtl/ref.log; echo error > $(work)/equivalence.txt; exit 1; }
	cp $(netlist) $(dir)/rtl/in/net.v
	cp -r $(SYNTH_ROOT)/$(nick)/stages $(dir)/rtl/in/stages
	@$(call equiv_stages,$(dir)/rtl/in/stages) || { echo "equiv: the ladder keeps fewer than two stages"; \
	  echo error > $(work)/equivalence.txt; exit 1; }
	@echo "equiv: ladder of $$(grep "^stage" $(dir)/rtl/in/stages/ladder.txt | cut -f2 | tr '\n' ' ')"
	cp $(netlist) $(dir)/layout/in/synth.v
	cp $(results)/6_final.v $(dir)/layout/in/routed.v
	@if grep -q "^ *input tck;" $(netlist); then clocks="'clk', 'tck'"; rule="control_rule: off"; \
	  resets="rst_n: 0, trst_n: 0"; else clocks="'clk'"; rule=""; resets="rst_n: 0"; fi; \
	  $(call equiv_job,equiv_rtl.job,$(dir)/rtl/job.yaml); \
	  $(call equiv_job,equiv_layout.job,$(dir)/layout/job.yaml)
	@echo "equiv: routed netlist against the synthesized one"
	@$(call equiv_run,$(dir)/layout,routed.v)
	@echo "equiv: synthesized netlist against the RTL"
	@$(call equiv_run,$(dir)/rtl,net.v)
	@rtl=$$(cat $(dir)/rtl/verdict.txt 2> /dev/null || echo error); \
	  layout=$$(cat $(dir)/layout/verdict.txt 2> /dev/null || echo error); \
	  echo "equiv: RTL to synthesis $$rtl, synthesis to layout $$layout"; \
	  if [ $$rtl != pass ]; then echo $$rtl; else echo $$layout; fi > $(work)/equivalence.txt; \
	  [ $$rtl = pass ] && [ $$layout = pass ]
