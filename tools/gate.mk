# Gate-level simulation of the small build

# The whole small build is its top's netlist and those of its cluster tile and
# controller, top first. GATE_FROM picks the synthesized netlists (synth) or
# the routed ones of the layout with the blocks as macros (routed).
GATE_DIR := $(CURDIR)/build/gate
GATE_FROM ?= synth
GATE_SYNTH_ROOT := $(CURDIR)/build/synth
GATE_NETLISTS_synth := $(GATE_SYNTH_ROOT)/fz_small/fz_top.v \
	$(GATE_SYNTH_ROOT)/fz_small_cluster/fz_cluster_tile.v \
	$(GATE_SYNTH_ROOT)/fz_small_ctrl/fz_ctrl.v
GATE_ROUTED = $(GATE_SYNTH_ROOT)/orfs_small/results/asap7/$(1)/base/6_final.v
GATE_NETLISTS_routed := $(call GATE_ROUTED,fz_small) \
	$(call GATE_ROUTED,fz_small_fz_cluster_tile) \
	$(call GATE_ROUTED,fz_small_fz_ctrl)
GATE_NETLISTS ?= $(GATE_NETLISTS_$(GATE_FROM))
GATE_CASE ?= backpressure_small
GATE_SEED ?= 1
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# The cell models carry specify blocks with zero delays and timing checks that
# would only flag the zero-delay races of a functional run, so they are left out.
GATE_SIM := poppy sim -nospecify

.PHONY: gate-sim gate-reset gate-top gate-program gate-files

# Rename the top's module, so that the testbench wrapper can take its name
gate-files:
	@test -n "$(strip $(GATE_NETLISTS))" || { echo "gate: no netlists for GATE_FROM=$(GATE_FROM)"; exit 1; }
	@for netlist in $(GATE_NETLISTS); do \
	  test -f $$netlist || { echo "gate: no netlist $$netlist, run make $(if $(filter routed,$(GATE_FROM)),pnr,synth) first"; exit 1; }; \
	done
	@test -n "$(strip $(GATE_CELLS))" || { echo "gate: no cell models under FLOW_HOME"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@sed -E -e 's/^module fz_top *\(/module fz_top_gates(/' $(firstword $(GATE_NETLISTS)) > $(GATE_DIR)/fz_top_gates.v
	@grep -q '^module fz_top_gates(' $(GATE_DIR)/fz_top_gates.v || { echo "gate: no fz_top module in $(firstword $(GATE_NETLISTS))"; exit 1; }
	@printf '%s\n' $(GATE_CELLS) $(GATE_DIR)/fz_top_gates.v $(wordlist 2,$(words $(GATE_NETLISTS)),$(GATE_NETLISTS)) \
	  > $(GATE_DIR)/netlist.f

# Start from unknown state, reset and check every control output
gate-reset: gate-files
	@echo "gate: reset from X on the $(GATE_FROM) netlists of the small build"
	@$(GATE_SIM) -f $(GATE_DIR)/netlist.f -f dv/gate/reset_gate.f \
	  --top fz_gate_reset_tb --seed $(GATE_SEED) > $(GATE_DIR)/reset.log 2>&1; \
	  status=$$?; grep -E "^reset:|RESULT" $(GATE_DIR)/reset.log || tail -20 $(GATE_DIR)/reset.log; \
	  [ $$status -eq 0 ] && grep -q "RESULT: PASS" $(GATE_DIR)/reset.log

# Run one top-level case on the netlist
gate-top: gate-files
	@echo "gate: $(GATE_CASE) on the $(GATE_FROM) netlists of the small build"
	@$(GATE_SIM) -f $(GATE_DIR)/netlist.f -f dv/gate/top_gate.f \
	  --top fz_top_tb --seed $(GATE_SEED) +case=dv/tests/cases/$(GATE_CASE).hex \
	  > $(GATE_DIR)/top_$(GATE_CASE).log 2>&1; \
	  status=$$?; grep "RESULT" $(GATE_DIR)/top_$(GATE_CASE).log || tail -20 $(GATE_DIR)/top_$(GATE_CASE).log; \
	  [ $$status -eq 0 ] && grep -q "RESULT: PASS" $(GATE_DIR)/top_$(GATE_CASE).log

# Program a fuse session on the netlist, so that the program address is
# checked while the pulse is high. A run without a pulse fails.
GATE_PROGRAM_CASE ?= program_small

gate-program:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) gate-top GATE_CASE=$(GATE_PROGRAM_CASE)
	@grep "^gate: .* program pulse high" $(GATE_DIR)/top_$(GATE_PROGRAM_CASE).log; \
	  cycles=$$(sed -n 's/^gate: \([0-9]*\) cycles with the fuse program pulse high.*/\1/p' $(GATE_DIR)/top_$(GATE_PROGRAM_CASE).log); \
	  [ -n "$$cycles" ] && [ "$$cycles" -gt 0 ] || { echo "gate: no fuse program pulse in $(GATE_PROGRAM_CASE)"; exit 1; }

gate-sim: gate-reset gate-top gate-program
