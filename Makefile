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
# Parse on one thread, since each check holds one job slot
SLANG_LINT := slang --quiet --threads 1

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

# Start each part with the large build, whose checks take longest
LARGEST_FIRST := large $(filter-out large,$(BUILDS))
VERILATOR_CHECKS := $(addprefix lint_verilator_,$(LARGEST_FIRST))
SLANG_CHECKS := $(addprefix lint_slang_,$(LARGEST_FIRST))
LINT_CHECKS := $(VERILATOR_CHECKS) $(SLANG_CHECKS) lint_register_header
ELAB_CHECKS := $(addprefix elab_,$(LARGEST_FIRST))
MODEL_CHECKS := $(foreach m,$(MODELS),model_$(basename $(notdir $(m))))

.PHONY: $(LINT_CHECKS) $(ELAB_CHECKS) $(MODEL_CHECKS)

# A sub-make takes its jobs from the job server of the make that started it, and
# is given -j only when it is the first.
sub_make_jobs = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j $(JOBS))

# The large build's Verilator lint takes about 6.4 GB. When other checks run beside
# it, it waits for that much free memory, for 30 minutes at most.
LINT_LARGE_MEMORY_GB ?= 0
wait_for_memory = for wait in $$(seq 180); do \
	  free=$$(awk '$$1 == "MemAvailable:" { print int($$2 / 1048576) }' /proc/meminfo); \
	  [ "$$free" -ge $(1) ] && break; \
	  [ "$$wait" -gt 1 ] || echo "lint_verilator_large waits for $(1) GB of free memory"; \
	  sleep 10; \
	done

# The register header must match the RTL it is generated from
lint_register_header:
	$(call run_check,lint.txt,$@,python3 sw/gen_fz_regs.py --check)

# Lint every shipped build with Verilator and slang
lint:
	@mkdir -p $(CHECK_DIR) && rm -f $(CHECK_DIR)/lint.txt
	@$(MAKE) --no-print-directory $(sub_make_jobs) $(LINT_CHECKS)
	$(call close_checks,lint.txt,lint)

$(VERILATOR_CHECKS): lint_verilator_%:
	$(if $(filter large,$*),@$(call wait_for_memory,$(LINT_LARGE_MEMORY_GB)))
	$(call run_check,lint.txt,$@,$(VERILATOR_LINT) -f $(LIST_$*) --top-module $(TOP_$*))

$(SLANG_CHECKS): lint_slang_%:
	$(call run_check,lint.txt,$@,$(SLANG_LINT) -f $(LIST_$*) --top $(TOP_$*))

# Synthesis lint of every build: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(CHECK_DIR) && rm -f $(CHECK_DIR)/elab.txt
	@$(MAKE) --no-print-directory $(sub_make_jobs) $(ELAB_CHECKS)
	$(call close_checks,elab.txt,elab)

$(ELAB_CHECKS): elab_%:
	$(call run_check,elab.txt,$@,$(subst {files},$(LIST_$*),$(subst {top},$(TOP_$*),$(ELAB_CMD))))

# Unit and top-level tests through the test runner. The four-state tests run in the
# simulator and every other test under Verilator, where the parts that make coverage
# measures are built with coverage. A failure to make a test's input, such as the
# case of the diagnosis subset, shows as that test failing.
COVERAGE_PARTS ?= units mesh top_small
# Compile jobs of each model build where make passes no job server
TEST_BUILD_JOBS ?= 4

test:
	@mkdir -p $(CHECK_DIR) && rm -f $(CHECK_DIR)/test.txt
	@python3 dv/run_tests.py --sim auto --coverage --coverage-parts "$(COVERAGE_PARTS)" \
	  --coverage-list dv/coverage/cover.f -j $(JOBS) --build-jobs $(TEST_BUILD_JOBS) \
	  $(TEST_FLAGS) < /dev/null | tee $(CHECK_DIR)/test.log; \
	status=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(CHECK_DIR)/test.log | tail -n 1); \
	if [ -z "$$summary" ]; then echo "FAIL test runner gave no totals" > $(CHECK_DIR)/test.txt; exit 1; fi; \
	echo "$$summary" > $(CHECK_DIR)/test.txt; \
	exit $$status

# Planted faults against their catching tests
MUTANT_JOBS ?= 3

mutants:
	@mkdir -p $(CHECK_DIR) && rm -f $(CHECK_DIR)/mutants.txt
	@python3 dv/mutants/run.py -j $(MUTANT_JOBS) | tee $(CHECK_DIR)/mutants.log; \
	status=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(CHECK_DIR)/mutants.log | tail -n 1); \
	if [ -z "$$summary" ]; then echo "FAIL mutant runner gave no totals" > $(CHECK_DIR)/mutants.txt; exit 1; fi; \
	echo "$$summary" > $(CHECK_DIR)/mutants.txt; \
	exit $$status

# Line, branch and cover point coverage of the runs of make test
coverage:
	@mkdir -p $(CHECK_DIR) && rm -f $(CHECK_DIR)/coverage.txt
	@python3 dv/coverage/run.py --parts "$(COVERAGE_PARTS)" \
	  < /dev/null | tee $(CHECK_DIR)/coverage.log; \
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

# SymbiYosys proofs at small sizes, side by side
FORMAL_JOBS ?= 2

formal:
	@mkdir -p $(CHECK_DIR) && rm -f $(CHECK_DIR)/formal.txt
	@FORMAL_JOBS=$(FORMAL_JOBS) dv/formal/run.sh < /dev/null | tee $(CHECK_DIR)/formal.log; \
	status=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(CHECK_DIR)/formal.log | tail -n 1); \
	if [ -z "$$summary" ]; then echo "FAIL proof runner gave no totals" > $(CHECK_DIR)/formal.txt; exit 1; fi; \
	echo "$$summary" > $(CHECK_DIR)/formal.txt; \
	exit $$status

# CI schedule. The four lanes run under one job server of one slot per core (nproc
# follows taskset). Each lane's first job runs on the lane's own slot, and each
# further job, a Verilator build's C++ compile included, takes a token and gives it
# back when it ends, so the cores of a lane that has ended go to the lanes still
# running. On fewer cores than lanes, a lane starts when a slot comes free.
CORES := $(shell nproc)
MEMORY_GB := $(shell awk '$$1 == "MemTotal:" { print int($$2 / 1048576) }' /proc/meminfo)
CI_PARTS := lint test elab mutants formal coverage
CI_LANES := ci-test ci-formal ci-mutants ci-lint

.PHONY: $(CI_LANES) ci-lanes

# Print each line of a lane behind the lane's name, and the lane's wall and processor
# time at its end. The processor time is that of every process the lane waited for.
define lane
	@start=$$(date +%s); echo "ci: $(1) started"; \
	{ $(2); } 2>&1 | sed -u 's/^/$(1) | /'; \
	times > $(CHECK_DIR)/lane_$(1).times; \
	processor=$$(awk 'NR == 2 { split($$1, user_time, /[ms]/); split($$2, system_time, /[ms]/); \
	  printf "%.0f", user_time[1] * 60 + user_time[2] + system_time[1] * 60 + system_time[2] }' \
	  $(CHECK_DIR)/lane_$(1).times); \
	wall=$$(( $$(date +%s) - start )); \
	echo "$(1) $$wall $$processor" > $(CHECK_DIR)/lane_$(1).time; \
	echo "ci: $(1) ended after $$wall s, processor $$processor s"
endef

# The test lane starts first, with the longest builds and runs. Coverage only merges
# the data of the test runs, so it follows them.
ci-test:
	$(call lane,test,$(MAKE) --no-print-directory test JOBS=$(CORES); \
	  $(MAKE) --no-print-directory coverage)

ci-formal:
	$(call lane,formal,$(MAKE) --no-print-directory formal FORMAL_JOBS=$(CORES))

ci-mutants:
	$(call lane,mutants,$(MAKE) --no-print-directory mutants MUTANT_JOBS=$(CORES))

ci-lint:
	$(call lane,lint,$(MAKE) --no-print-directory lint JOBS=$(CORES) LINT_LARGE_MEMORY_GB=8; \
	  $(MAKE) --no-print-directory elab JOBS=$(CORES))

ci-lanes: $(CI_LANES)

# Every CI part, each check counted once
ci:
	@mkdir -p $(CHECK_DIR) && rm -f $(addprefix $(CHECK_DIR)/,$(addsuffix .txt,$(CI_PARTS))) \
	  $(CHECK_DIR)/lane_*.time
	@echo "ci: $(CORES) cores, $(MEMORY_GB) GB; the lanes share $(CORES) job slots"
	-@$(MAKE) --no-print-directory -j $(CORES) ci-lanes
	@echo "ci: lane      wall s  processor s"; \
	total=0; \
	for lane in test formal mutants lint; do \
	  if [ -f $(CHECK_DIR)/lane_$$lane.time ]; then \
	    read name wall processor < $(CHECK_DIR)/lane_$$lane.time; \
	    printf 'ci: %-8s %7d %12d\n' $$lane $$wall $$processor; \
	    total=$$((total + processor)); \
	  else \
	    echo "ci: $$lane gave no times"; \
	  fi; \
	done; \
	echo "ci: processor time of every lane: $$total s"
	@passed=0; failed=0; \
	for entry in lint:$(words $(LINT_CHECKS)) elab:$(words $(ELAB_CHECKS)); do \
	  part=$${entry%:*}; expected=$${entry#*:}; \
	  part_passed=$$(grep -c '^PASS' $(CHECK_DIR)/$$part.txt 2>/dev/null || true); \
	  part_failed=$$(grep -c '^FAIL' $(CHECK_DIR)/$$part.txt 2>/dev/null || true); \
	  passed=$$((passed + part_passed)); failed=$$((failed + part_failed)); \
	  if [ $$((part_passed + part_failed)) -ne "$$expected" ]; then \
	    echo "$$part gave $$((part_passed + part_failed)) results of $$expected"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	for part in test mutants formal coverage; do \
	  summary=$$(cat $(CHECK_DIR)/$$part.txt 2>/dev/null); \
	  if [[ "$$summary" =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed ]]; then \
	    passed=$$((passed + BASH_REMATCH[1])); failed=$$((failed + BASH_REMATCH[2])); \
	  else \
	    echo "$$part gave no totals"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "ci totals: lint, test, elab, mutants, formal and coverage"; \
	echo "$$passed passed, $$failed failed"; \
	[ "$$failed" -eq 0 ] && [ "$$passed" -gt 0 ]

clean:
	rm -rf build
