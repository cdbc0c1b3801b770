# Gate-level simulation of the synthesized small build

GATE_DIR := $(CURDIR)/build/gate
GATE_NETLIST ?= $(CURDIR)/build/synth/fz_small/fz_top.v
GATE_CASE ?= backpressure_small
GATE_SEED ?= 1
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# The cell models carry specify blocks with zero delays and timing checks that
# would only flag the zero-delay races of a functional run, so they are left out.
GATE_SIM := poppy sim -nospecify

.PHONY: gate-sim gate-reset gate-top gate-files

# Rename the netlist's top, so that the testbench wrapper can take its name
gate-files:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make synth first"; exit 1; }
	@test -n "$(strip $(GATE_CELLS))" || { echo "gate: no cell models under FLOW_HOME"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@sed -e 's/^module fz_top(/module fz_top_gates(/' $(GATE_NETLIST) > $(GATE_DIR)/fz_top_gates.v
	@grep -q '^module fz_top_gates(' $(GATE_DIR)/fz_top_gates.v || { echo "gate: no fz_top module in the netlist"; exit 1; }
	@printf '%s\n' $(GATE_CELLS) $(GATE_DIR)/fz_top_gates.v > $(GATE_DIR)/netlist.f

# Start from unknown state, reset and check every control output
gate-reset: gate-files
	@echo "gate: reset from X on $(GATE_NETLIST)"
	@$(GATE_SIM) -f $(GATE_DIR)/netlist.f -f dv/gate/reset_gate.f \
	  --top fz_gate_reset_tb --seed $(GATE_SEED) > $(GATE_DIR)/reset.log 2>&1; \
	  status=$$?; grep -E "^reset:|RESULT" $(GATE_DIR)/reset.log || tail -20 $(GATE_DIR)/reset.log; \
	  [ $$status -eq 0 ] && grep -q "RESULT: PASS" $(GATE_DIR)/reset.log

# Run one top-level case on the netlist
gate-top: gate-files
	@echo "gate: $(GATE_CASE) on $(GATE_NETLIST)"
	@$(GATE_SIM) -f $(GATE_DIR)/netlist.f -f dv/gate/top_gate.f \
	  --top fz_top_tb --seed $(GATE_SEED) +case=dv/tests/cases/$(GATE_CASE).hex \
	  > $(GATE_DIR)/top_$(GATE_CASE).log 2>&1; \
	  status=$$?; grep "RESULT" $(GATE_DIR)/top_$(GATE_CASE).log || tail -20 $(GATE_DIR)/top_$(GATE_CASE).log; \
	  [ $$status -eq 0 ] && grep -q "RESULT: PASS" $(GATE_DIR)/top_$(GATE_CASE).log

gate-sim: gate-reset gate-top
