# Layout of the units at the ASAP7 corners, with the equivalence check

BUILD ?= build
JOBS ?= $(shell nproc)

ifndef SYN_BUILD
include syn/syn.mk
endif
include tools/pnr.mk

LAYOUT_BUILD := $(BUILD)/pnr
LAYOUT_DIR := $(abspath syn/pnr)
LAYOUT_SDC := syn/pnr/trm_layout.sdc
LAYOUT_CORES ?= 2

# Units laid out at full size, and those past 100,000 cells, which take too
# long at full size, in the reduced configuration
LAYOUT_FULL := trm_ctrl trm_initiator trm_target_frontend trm_target_memory
LAYOUT_SMALL := trm_atomic trm_ordering trm_frontend trm_tracker trm_counter trm_event \
  trm_host_port
LAYOUT_CELL_LIMIT := 100000
LAYOUT_UNITS := $(LAYOUT_FULL) $(LAYOUT_SMALL)

# Sources shared by every unit, for the commit that the layout comes from
LAYOUT_RTL_PATHS := rtl/pkg rtl/common

layout_defines = $(SYN_DEFINES) $(if $(filter $(1),$(LAYOUT_SMALL)),TRM_SMALL)

# Libraries of the equivalence check
LAYOUT_EQ_LIBS = $(SYN_LIBS) $(SYN_MACRO_LIBS)

.PHONY: pnr pnr-report $(addprefix pnr-,$(LAYOUT_UNITS)) \
  $(addprefix pnr-syn-,$(LAYOUT_UNITS)) $(addprefix pnr-route-,$(LAYOUT_UNITS)) \
  $(addprefix pnr-eq-,$(LAYOUT_UNITS)) $(addprefix pnr-resume-,$(LAYOUT_UNITS))

# Lay out every unit, two at a time, run the gate-level tests, then check
# the reports; the gate-level reset test takes the block netlist of make synth
pnr:
	@$(MAKE) --no-print-directory -f syn/pnr/pnr.mk --keep-going -j2 BUILD=$(BUILD) $(addprefix pnr-,$(LAYOUT_UNITS)) || true
	@status=0; \
	$(MAKE) --no-print-directory -f syn/pnr/pnr.mk BUILD=$(BUILD) gate-test || status=1; \
	$(MAKE) --no-print-directory -f syn/pnr/pnr.mk BUILD=$(BUILD) pnr-report || status=1; \
	if [ $$status -ne 0 ]; then echo "FAIL pnr"; else echo "PASS pnr"; fi; \
	exit $$status

pnr-report:
	@python3 syn/pnr/check_layout.py --build $(LAYOUT_BUILD) --full "$(LAYOUT_FULL)" --small "$(LAYOUT_SMALL)" --cell-limit $(LAYOUT_CELL_LIMIT) --out $(LAYOUT_BUILD)/summary.txt

# One unit: synthesis, layout, equivalence
$(addprefix pnr-,$(LAYOUT_UNITS)): pnr-%:
	@$(MAKE) --no-print-directory -f syn/pnr/pnr.mk BUILD=$(BUILD) pnr-syn-$*
	@$(MAKE) --no-print-directory -f syn/pnr/pnr.mk BUILD=$(BUILD) pnr-route-$*
	@$(MAKE) --no-print-directory -f syn/pnr/pnr.mk BUILD=$(BUILD) pnr-eq-$*

$(addprefix pnr-syn-,$(LAYOUT_UNITS)): pnr-syn-%: synth-check-inputs
	@mkdir -p $(LAYOUT_BUILD)/$*
	@rm -rf $(LAYOUT_BUILD)/$*/syn
	@echo "layout $*: synthesis, defines $(call layout_defines,$*)"
	@{ git log -1 --format='commit %h' -- $(LAYOUT_RTL_PATHS) rtl/units/$*; \
	  git status --porcelain -- $(LAYOUT_RTL_PATHS) rtl/units/$* | sed 's/^/local change /'; } \
	  >$(LAYOUT_BUILD)/$*/rtl_commit.txt
	@if $(call synth_run,$*,$(LAYOUT_BUILD)/$*/syn,$(call syn_sources,$*),$(call layout_defines,$*),$(SYN_LIBS),$(SYN_MACRO_LIBS),$(SYN_DONT_USE),$(LAYOUT_SDC),$(SYN_RESET),$(LAYOUT_CORES),stages $(LAYOUT_BUILD)/$*/syn/stages) \
	    >$(LAYOUT_BUILD)/$*/syn.log 2>&1; then \
	  echo "layout $*: synthesized, $$(tr '\n' ' ' <$(LAYOUT_BUILD)/$*/syn/summary.txt)"; \
	else \
	  echo "FAIL layout $*: synthesis (see $(LAYOUT_BUILD)/$*/syn.log)"; \
	  tail -n 20 $(LAYOUT_BUILD)/$*/syn.log | sed 's/^/  /'; \
	  exit 1; \
	fi

$(addprefix pnr-route-,$(LAYOUT_UNITS)): pnr-route-%:
	@rm -rf $(LAYOUT_BUILD)/$*/flow
	@mkdir -p $(LAYOUT_BUILD)/$*/flow
	@echo "layout $*: placement and routing, log in $(LAYOUT_BUILD)/$*/flow.log"
	@if $(call layout_flow,finish,$(abspath $(LAYOUT_BUILD)/$*/flow),$*,$(abspath $(LAYOUT_BUILD)/$*/syn/$*.v),$(LAYOUT_DIR),$(LAYOUT_CORES)) \
	    >$(LAYOUT_BUILD)/$*/flow.log 2>&1; then \
	  echo "layout $*: routed"; \
	else \
	  echo "FAIL layout $*: the flow stopped (see $(LAYOUT_BUILD)/$*/flow.log)"; \
	  tail -n 20 $(LAYOUT_BUILD)/$*/flow.log | sed 's/^/  /'; \
	  exit 1; \
	fi

# Go on with a layout from the last step that ended, with the same settings
# The synthesized netlist and constraints in the results are marked old, so
# that the flow does not start again from synthesis.
$(addprefix pnr-resume-,$(LAYOUT_UNITS)): pnr-resume-%:
	@echo "layout $*: placement and routing from the last step that ended, log in $(LAYOUT_BUILD)/$*/flow_resume.log"
	@if $(call layout_flow,$(addprefix -o ,$(addprefix $(abspath $(LAYOUT_BUILD)/$*/flow/results/asap7/$*/base)/,1_2_yosys.v 1_2_yosys.sdc)) finish,$(abspath $(LAYOUT_BUILD)/$*/flow),$*,$(abspath $(LAYOUT_BUILD)/$*/syn/$*.v),$(LAYOUT_DIR),$(LAYOUT_CORES)) \
	    >$(LAYOUT_BUILD)/$*/flow_resume.log 2>&1; then \
	  echo "layout $*: routed"; \
	else \
	  echo "FAIL layout $*: the flow stopped (see $(LAYOUT_BUILD)/$*/flow_resume.log)"; \
	  tail -n 20 $(LAYOUT_BUILD)/$*/flow_resume.log | sed 's/^/  /'; \
	  exit 1; \
	fi

$(addprefix pnr-eq-,$(LAYOUT_UNITS)): pnr-eq-%:
	@mkdir -p $(LAYOUT_BUILD)/$*
	@echo "layout $*: reference of the equivalence check"
	@$(call layout_reference,$*,$(LAYOUT_BUILD)/$*/ref.v,$(call syn_sources,$*),$(call layout_defines,$*),$(LAYOUT_EQ_LIBS)) \
	  >$(LAYOUT_BUILD)/$*/ref.log 2>&1 || { echo "FAIL layout $*: reference (see $(LAYOUT_BUILD)/$*/ref.log)"; exit 1; }
	@$(call layout_equivalence,$*,$(LAYOUT_BUILD)/$*/ref.v,$(LAYOUT_BUILD)/$*/flow/results/asap7/$*/base/6_final.v,$(LAYOUT_BUILD)/$*/syn/stages,$(LAYOUT_EQ_LIBS),$(LAYOUT_BUILD)/$*/eq,$(LAYOUT_CORES),$(LAYOUT_BUILD)/$*/syn/$*.v)

# Gate-level tests
# The reset test runs the full-size block netlist of the synthesis target
# from unknown state. The top-level testbench runs the reduced configuration,
# so its test takes a netlist of the block synthesized in that configuration.
GATE_BUILD := $(LAYOUT_BUILD)/gate
GATE_FULL_NETLIST ?= $(SYN_BUILD)/$(SYN_BLOCK)/$(SYN_BLOCK).v
GATE_SMALL_NETLIST := $(GATE_BUILD)/syn/$(SYN_BLOCK).v
GATE_TEST ?= put_single
GATE_SEED ?= 1
GATE_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(wildcard $(GATE_MODEL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GATE_MODEL_DIR)/empty.v
gate_sources = rtl/pkg/trm_pkg.sv -f dv/models/models.f $(GATE_CELL_MODELS) $(1)

.PHONY: gate-test gate-reset gate-syn-small gate-top

gate-test:
	@$(MAKE) --no-print-directory -f syn/pnr/pnr.mk BUILD=$(BUILD) gate-reset
	@$(MAKE) --no-print-directory -f syn/pnr/pnr.mk BUILD=$(BUILD) gate-top

# Reset of the full-size block from unknown state
gate-reset:
	@mkdir -p $(GATE_BUILD)
	@if [ ! -s $(GATE_FULL_NETLIST) ]; then \
	  echo "FAIL gate_reset: no block netlist in $(GATE_FULL_NETLIST), run make synth-$(SYN_BLOCK) first"; \
	  exit 1; \
	fi
	@echo "gate_reset: $(GATE_FULL_NETLIST) from unknown state, log in $(GATE_BUILD)/gate_reset.log"
	@status=0; \
	$(call gate_sim,$(call gate_sources,$(GATE_FULL_NETLIST)) dv/gate/tb_gate_reset.sv,tb_gate_reset,$(GATE_SEED),$(LAYOUT_CORES),$(GATE_BUILD)/gate_reset.log,+testname=gate_reset) || status=$$?; \
	if [ $$status -eq 0 ] && grep -q '^PASS gate_reset' $(GATE_BUILD)/gate_reset.log && ! grep -q '^FAIL' $(GATE_BUILD)/gate_reset.log; then \
	  grep '^gate reset:' $(GATE_BUILD)/gate_reset.log; \
	  echo "PASS gate_reset"; \
	else \
	  tail -n 30 $(GATE_BUILD)/gate_reset.log; \
	  echo "FAIL gate_reset (see $(GATE_BUILD)/gate_reset.log)"; \
	  exit 1; \
	fi

# Block netlist in the reduced configuration
gate-syn-small: synth-check-inputs
	@mkdir -p $(GATE_BUILD)
	@echo "gate: synthesizing the reduced block into $(GATE_BUILD)/syn"
	@if $(call synth_run,$(SYN_BLOCK),$(GATE_BUILD)/syn,$(SYN_COMMON) rtl/trm_rma.f,$(SYN_DEFINES) TRM_SMALL,$(SYN_LIBS),$(SYN_MACRO_LIBS),$(SYN_DONT_USE),$(SYN_SDC),$(SYN_RESET),$(LAYOUT_CORES)) \
	    >$(GATE_BUILD)/syn.log 2>&1; then \
	  echo "gate: synthesized, $$(tr '\n' ' ' <$(GATE_BUILD)/syn/summary.txt)"; \
	else \
	  echo "FAIL gate: synthesis (see $(GATE_BUILD)/syn.log)"; \
	  exit 1; \
	fi

# One top-level test with every engine replaced by the reduced netlist
gate-top: gate-syn-small
	@echo "gate_$(GATE_TEST): four engines as netlists, log in $(GATE_BUILD)/gate_$(GATE_TEST).log"
	@status=0; \
	$(call gate_sim,$(call gate_sources,$(GATE_SMALL_NETLIST)) -f dv/gate/tb_gate.f,tb_trm_rma,$(GATE_SEED),$(LAYOUT_CORES),$(GATE_BUILD)/gate_$(GATE_TEST).log,+define+TRM_SMALL +test=$(GATE_TEST) +testname=$(GATE_TEST)) || status=$$?; \
	if [ $$status -eq 0 ] && grep -q '^PASS $(GATE_TEST)' $(GATE_BUILD)/gate_$(GATE_TEST).log && ! grep -q '^FAIL' $(GATE_BUILD)/gate_$(GATE_TEST).log; then \
	  echo "PASS gate_$(GATE_TEST)"; \
	else \
	  tail -n 30 $(GATE_BUILD)/gate_$(GATE_TEST).log; \
	  echo "FAIL gate_$(GATE_TEST) (see $(GATE_BUILD)/gate_$(GATE_TEST).log)"; \
	  exit 1; \
	fi
