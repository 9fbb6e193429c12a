# Tahiti-RMA build

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

# Design and test inputs
FILELIST := rtl/trm_rma.f
LINT_TOP := trm_rma
ELAB_TOP = $(LINT_TOP)
CLOCK_GATE := trm_clk_gate
TEST_LIST := dv/tests.list
KNOWN_ISSUES := doc/known_issues.rst
TESTS :=

# Build settings
BUILD := build
JOBS := $(shell nproc)
VERILATOR := verilator
SLANG := slang
VERILATOR_BUILD_FLAGS :=

# Checks run on every change, in this order
CI_CHECKS := lint test elab coverage formal mutants

# Configurations
CONFIGS := full small
DEFINES_full :=
DEFINES_small := +define+TRM_SMALL

include tools/tools.mk
-include model/model.mk
include dv/mutants/mutants.mk
include formal/formal.mk
include dv/coverage/coverage.mk
-include syn/syn.mk
-include syn/power/power.mk
-include syn/pnr/pnr.mk

LINT_WAIVERS := rtl/lint/verilator.vlt
SLANG_WAIVERS := rtl/lint/slang.f
LINT_RUNS := $(addprefix lint-verilator-,$(CONFIGS)) $(addprefix lint-slang-,$(CONFIGS))
ELAB_RUNS := $(addprefix elab-,$(CONFIGS))

# Start a parallel sub-make unless a job server is already running
PARALLEL = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))
SUBMAKE = $(MAKE) --no-print-directory --keep-going --output-sync=target $(PARALLEL)

# Run a command into a log and report the outcome
# $(1) label, $(2) log, $(3) command
define run_logged
@mkdir -p $(dir $(2))
@echo '$$ $(strip $(3))' >$(2)
@if $(3) >>$(2) 2>&1; then \
  echo "PASS $(1)"; \
else \
  echo "FAIL $(1) (see $(2))"; \
  tail -n 40 $(2) | sed 's/^/  /'; \
  exit 1; \
fi
endef

.PHONY: all ci lint test test-verilator soak elab model check-tools run-times clean $(LINT_RUNS) $(ELAB_RUNS)

all: lint test elab

# Run every check of CI in turn and fail if any of them failed
ci:
	@failed=""; \
	for check in $(CI_CHECKS); do \
	  echo "== make $$check"; \
	  started=$$(date +%s); \
	  $(MAKE) --no-print-directory $$check || failed="$$failed $$check"; \
	  echo "== make $$check took $$(( $$(date +%s) - started )) s"; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL ci:$$failed"; exit 1; fi; \
	echo "PASS ci"

# Lint every configuration with both tools
lint:
	@echo "Linting $(FILELIST) with top $(LINT_TOP) in configurations: $(CONFIGS)"
	@$(SUBMAKE) $(LINT_RUNS)

$(addprefix lint-verilator-,$(CONFIGS)): lint-verilator-%:
	$(call run_logged,$@,$(BUILD)/lint/verilator-$*.log,$(VERILATOR) --lint-only -Wall --top-module $(LINT_TOP) $(DEFINES_$*) $(LINT_WAIVERS) -f $(FILELIST))

$(addprefix lint-slang-,$(CONFIGS)): lint-slang-%:
	$(call run_logged,$@,$(BUILD)/lint/slang-$*.log,$(SLANG) --top $(LINT_TOP) $(DEFINES_$*) -f $(SLANG_WAIVERS) -f $(FILELIST))

# Run the regression
test:
	$(RUN_TESTS) --list $(TEST_LIST) --known-issues $(KNOWN_ISSUES) --out $(BUILD)/test --jobs $(JOBS) $(TESTS)

test-verilator:
	$(RUN_TESTS_VERILATOR) --list $(TEST_LIST) --known-issues $(KNOWN_ISSUES) --out $(BUILD)/vtest --jobs $(JOBS) --build-flags "$(VERILATOR_BUILD_FLAGS)" $(TESTS)

# Run the mixed random test on many seeds, outside CI, in the reduced or full configuration
SEEDS := 20
FIRST_SEED := 1000
SOAK_OPS := 200
SOAK_ARGS :=
SOAK_CONFIG := small
soak:
	@if [ "$(filter $(SOAK_CONFIG),$(CONFIGS))" != "$(SOAK_CONFIG)" ]; then \
	  echo "SOAK_CONFIG must be one of: $(CONFIGS)"; \
	  exit 1; \
	fi
	@mkdir -p $(BUILD)/soak
	@for seed in $$(seq $(FIRST_SEED) $$(($(FIRST_SEED) + $(SEEDS) - 1))); do \
	  echo "mixed_random_$(SOAK_CONFIG)_seed$$seed tb_trm_rma dv/tb/tb.f $$seed $(DEFINES_$(SOAK_CONFIG)) +test=mixed_random +mixed_ops=$(SOAK_OPS) +wall_seconds=1200 $(SOAK_ARGS)"; \
	done >$(BUILD)/soak/soak.list
	$(RUN_TESTS) --list $(BUILD)/soak/soak.list --known-issues /dev/null --out $(BUILD)/soak --jobs $(JOBS)

# Check the synthesizable design of every configuration
elab:
	@echo "Elaborating $(FILELIST) with top $(ELAB_TOP) in configurations: $(CONFIGS)"
	@$(SUBMAKE) $(ELAB_RUNS)

$(ELAB_RUNS): elab-%:
	$(call run_logged,$@,$(BUILD)/elab/$*.log,$(ELAB_CHECK) $(DEFINES_$*) -f $(FILELIST))

# Keep the run times of the last test, coverage and proof runs as the order of the next runs
run-times:
	@for pair in $(BUILD)/test/times.txt:dv/test_times.txt $(BUILD)/coverage/times.txt:dv/coverage/run_times.txt \
	  $(BUILD)/formal/times.txt:formal/proof_times.txt; do \
	  if [ -f $${pair%%:*} ]; then cp $${pair%%:*} $${pair#*:}; echo "Copied $${pair%%:*} to $${pair#*:}"; \
	  else echo "No $${pair%%:*}, so $${pair#*:} is kept"; fi; \
	done

# Report the commands that the build needs
check-tools:
	@for command in $(TOOL_COMMANDS) $(VERILATOR) $(SLANG) $(COVERAGE_COMMANDS) $(FORMAL_COMMANDS) python3; do \
	  if ! path=$$(command -v $$command); then \
	    echo "missing command: $$command is not on PATH"; \
	    exit 1; \
	  fi; \
	  echo "$$command: $$path, $$($$command --version 2>&1 | head -n 1)"; \
	done

# Fail where the models have no make include yet
ifeq ($(wildcard model/model.mk),)
model:
	@echo "No model/model.mk, so there is no model to check"
	@exit 1
endif

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/test $(BUILD)/vtest $(BUILD)/soak $(BUILD)/syn $(BUILD)/coverage \
	  $(BUILD)/formal $(BUILD)/pnr
