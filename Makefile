# Fitzroy-PSN build and check targets

include tools/flow.mk
include tools/synth.mk
include tools/diag.mk
include tools/gate.mk

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILDS := small large large_ctrl large_cluster
LIST_small := rtl/fz_small.f
TOP_small := fz_top
LIST_large := rtl/fz_large.f
TOP_large := fz_top
LIST_large_ctrl := rtl/fz_large_ctrl.f
TOP_large_ctrl := fz_ctrl
LIST_large_cluster := rtl/fz_large_cluster.f
TOP_large_cluster := fz_cluster_tile

CHECK_DIR := build/checks
JOBS ?= $(shell nproc)
TEST_FLAGS ?=

VERILATOR_LINT := verilator --lint-only -Wall rtl/fz_lint.vlt
SLANG_LINT := slang --quiet

MODEL_DIR := build/model
MODEL_TIMEOUT := 300
MODELS := $(wildcard dv/model_check/*.m)

# Run one named check, log it and record PASS or FAIL in the target's result file.
# $(1) result file, $(2) check name, $(3) command
define run_check
	@mkdir -p $(CHECK_DIR); \
	if { $(3); } > $(CHECK_DIR)/$(2).log 2>&1; then \
	  echo "PASS  $(2)"; echo "PASS $(2)" >> $(CHECK_DIR)/$(1); \
	else \
	  echo "FAIL  $(2) (log: $(CHECK_DIR)/$(2).log)"; tail -n 20 $(CHECK_DIR)/$(2).log | sed 's/^/      /'; \
	  echo "FAIL $(2)" >> $(CHECK_DIR)/$(1); \
	fi
endef

# Print the totals of one result file and fail when it holds a failure or nothing
define close_checks
	@passed=$$(grep -c '^PASS' $(CHECK_DIR)/$(1) || true); \
	failed=$$(grep -c '^FAIL' $(CHECK_DIR)/$(1) || true); \
	echo "$(2): $$passed passed, $$failed failed"; \
	[ "$$failed" -eq 0 ] && [ "$$passed" -gt 0 ]
endef

.PHONY: all lint elab test mutants model formal coverage ci clean

all: ci

VERILATOR_CHECKS := $(addprefix lint_verilator_,$(BUILDS))
SLANG_CHECKS := $(addprefix lint_slang_,$(BUILDS))
LINT_CHECKS := $(VERILATOR_CHECKS) $(SLANG_CHECKS) lint_register_header
ELAB_CHECKS := $(foreach b,$(BUILDS),elab_$(b))
MODEL_CHECKS := $(foreach m,$(MODELS),model_$(basename $(notdir $(m))))

.PHONY: $(LINT_CHECKS) $(ELAB_CHECKS) $(MODEL_CHECKS)

# The register header must match the RTL it is generated from
lint_register_header:
	$(call run_check,lint.txt,$@,python3 sw/gen_fz_regs.py --check)

# Lint every shipped build with Verilator and slang
lint:
	@mkdir -p $(CHECK_DIR) && rm -f $(CHECK_DIR)/lint.txt
	@$(MAKE) --no-print-directory -j $(JOBS) $(LINT_CHECKS)
	$(call close_checks,lint.txt,lint)

$(VERILATOR_CHECKS): lint_verilator_%:
	$(call run_check,lint.txt,$@,$(VERILATOR_LINT) -f $(LIST_$*) --top-module $(TOP_$*))

$(SLANG_CHECKS): lint_slang_%:
	$(call run_check,lint.txt,$@,$(SLANG_LINT) -f $(LIST_$*) --top $(TOP_$*))

# Synthesis lint of every build: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(CHECK_DIR) && rm -f $(CHECK_DIR)/elab.txt
	@$(MAKE) --no-print-directory -j $(JOBS) $(ELAB_CHECKS)
	$(call close_checks,elab.txt,elab)

$(ELAB_CHECKS): elab_%:
	$(call run_check,elab.txt,$@,$(subst {files},$(LIST_$*),$(subst {top},$(TOP_$*),$(ELAB_CMD))))

# Unit and top-level tests through the test runner. The diagnosis subset needs its case
# first, and a failure to write it shows as that test failing.
test:
	@mkdir -p $(CHECK_DIR) && rm -f $(CHECK_DIR)/test.txt
	-@if python3 dv/run_tests.py --list $(TEST_FLAGS) | grep '^diag_subset:' > /dev/null; then \
	  $(MAKE) --no-print-directory diag-subset; fi
	@python3 dv/run_tests.py -j $(JOBS) $(TEST_FLAGS) | tee $(CHECK_DIR)/test.log; \
	status=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(CHECK_DIR)/test.log | tail -n 1); \
	if [ -z "$$summary" ]; then echo "FAIL test runner gave no totals" > $(CHECK_DIR)/test.txt; exit 1; fi; \
	echo "$$summary" > $(CHECK_DIR)/test.txt; \
	exit $$status

# Planted faults against their catching tests
mutants:
	@mkdir -p $(CHECK_DIR) && rm -f $(CHECK_DIR)/mutants.txt
	@python3 dv/mutants/run.py -j 3 | tee $(CHECK_DIR)/mutants.log; \
	status=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(CHECK_DIR)/mutants.log | tail -n 1); \
	if [ -z "$$summary" ]; then echo "FAIL mutant runner gave no totals" > $(CHECK_DIR)/mutants.txt; exit 1; fi; \
	echo "$$summary" > $(CHECK_DIR)/mutants.txt; \
	exit $$status

# Line, branch and cover point coverage under Verilator, outside CI. Add top_large to
# COVERAGE_PARTS to include the large build's top-level tests.
COVERAGE_PARTS ?= units mesh top_small
COVERAGE_JOBS ?= 2
COVERAGE_BUILD_WRAPPER ?=

coverage:
	@mkdir -p $(CHECK_DIR) && rm -f $(CHECK_DIR)/coverage.txt
	@python3 dv/coverage/run.py --parts "$(COVERAGE_PARTS)" -j $(COVERAGE_JOBS) \
	  --build-wrapper "$(COVERAGE_BUILD_WRAPPER)" | tee $(CHECK_DIR)/coverage.log; \
	status=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(CHECK_DIR)/coverage.log | tail -n 1); \
	if [ -z "$$summary" ]; then echo "FAIL coverage gave no totals" > $(CHECK_DIR)/coverage.txt; exit 1; fi; \
	echo "$$summary" > $(CHECK_DIR)/coverage.txt; \
	exit $$status

# Murphi models, outside CI. The generated checker is compiled with -mcx16 for its
# lock-free queues.
model:
	@mkdir -p $(MODEL_DIR) $(CHECK_DIR) && rm -f $(CHECK_DIR)/model.txt
	@command -v rumur > /dev/null || { echo "FAIL  rumur is not installed (Debian package rumur)"; exit 1; }
	@[ -n "$(MODELS)" ] || { echo "FAIL  no Murphi models in dv/model_check"; exit 1; }
	@$(MAKE) --no-print-directory $(MODEL_CHECKS)
	$(call close_checks,model.txt,model)

$(MODEL_CHECKS): model_%:
	$(call run_check,model.txt,$@,rumur --output $(MODEL_DIR)/$*.c dv/model_check/$*.m && \
	  cc -std=c11 -O2 -mcx16 -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread && \
	  { timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$*; status=$$?; \
	    [ $$status -ne 124 ] || echo "model cut off after $(MODEL_TIMEOUT) s"; [ $$status -eq 0 ]; })

# Fault simulator of the diagnosis runs, at its pinned version
KYUPY_VERSION := 0.0.5

.PHONY: diag diag-subset diag-faults diag-kyupy

diag-kyupy:
	@python3 -m pip install -q --root-user-action=ignore kyupy==$(KYUPY_VERSION) < /dev/null \
	  || { echo "diag: kyupy $(KYUPY_VERSION) could not be installed"; exit 1; }

# Stuck-at diagnosis of the 200 listed faults on the netlist tile, outside CI
diag: diag-netlist diag-kyupy
	@python3 dv/diag/run_diag.py --netlist $(DIAG_NETLIST) -j $(JOBS)

# Case of the diagnosis subset that the diag_subset test runs
diag-subset: $(DIAG_DIR)/subset/diag_subset.hex

$(DIAG_DIR)/subset/diag_subset.hex: $(DIAG_NETLIST) $(wildcard dv/diag/*.py) $(wildcard dv/model/*.py) \
  dv/tests/cases/diag_faults.txt
	@$(MAKE) --no-print-directory diag-kyupy
	python3 dv/diag/run_diag.py --netlist $(DIAG_NETLIST) --subset

# Draw the fault list again, which rewrites the committed list
diag-faults: diag-netlist diag-kyupy
	python3 dv/diag/gen_faults.py --netlist $(DIAG_NETLIST)

# SymbiYosys proofs at small sizes, outside CI
formal:
	@dv/formal/run.sh

# Lint, tests, synthesis lint and mutants, each check counted once
ci:
	@mkdir -p $(CHECK_DIR) && rm -f $(CHECK_DIR)/lint.txt $(CHECK_DIR)/elab.txt $(CHECK_DIR)/test.txt \
	  $(CHECK_DIR)/mutants.txt
	-@$(MAKE) --no-print-directory lint
	-@$(MAKE) --no-print-directory test
	-@$(MAKE) --no-print-directory elab
	-@$(MAKE) --no-print-directory mutants
	@passed=0; failed=0; \
	for part in lint elab; do \
	  if [ -f $(CHECK_DIR)/$$part.txt ]; then \
	    passed=$$((passed + $$(grep -c '^PASS' $(CHECK_DIR)/$$part.txt || true))); \
	    failed=$$((failed + $$(grep -c '^FAIL' $(CHECK_DIR)/$$part.txt || true))); \
	  else \
	    echo "$$part gave no results"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	for part in test mutants; do \
	  summary=$$(cat $(CHECK_DIR)/$$part.txt 2>/dev/null); \
	  if [[ "$$summary" =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed ]]; then \
	    passed=$$((passed + BASH_REMATCH[1])); failed=$$((failed + BASH_REMATCH[2])); \
	  else \
	    echo "$$part gave no totals"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "ci totals: lint, test, elab and mutants"; \
	echo "$$passed passed, $$failed failed"; \
	[ "$$failed" -eq 0 ] && [ "$$passed" -gt 0 ]

clean:
	rm -rf build
