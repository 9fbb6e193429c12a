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

# Units laid out at full size, and those past 40,000 cells at the reduced size
LAYOUT_FULL := trm_ctrl trm_atomic trm_tracker trm_initiator trm_target_frontend
LAYOUT_SMALL := trm_event trm_counter trm_target_memory trm_host_port trm_ordering trm_frontend
LAYOUT_UNITS := $(LAYOUT_FULL) $(LAYOUT_SMALL)

layout_defines = $(SYN_DEFINES) $(if $(filter $(1),$(LAYOUT_SMALL)),TRM_SMALL)

# Libraries of the equivalence check
LAYOUT_EQ_LIBS = $(SYN_LIBS) $(SYN_MACRO_LIBS)

.PHONY: pnr pnr-report $(addprefix pnr-,$(LAYOUT_UNITS)) \
  $(addprefix pnr-syn-,$(LAYOUT_UNITS)) $(addprefix pnr-route-,$(LAYOUT_UNITS)) \
  $(addprefix pnr-eq-,$(LAYOUT_UNITS))

# Lay out every unit, two at a time, then check the reports
pnr:
	@$(MAKE) --no-print-directory -f syn/pnr/pnr.mk --keep-going -j2 BUILD=$(BUILD) $(addprefix pnr-,$(LAYOUT_UNITS)) || true
	@$(MAKE) --no-print-directory -f syn/pnr/pnr.mk BUILD=$(BUILD) pnr-report

pnr-report:
	@python3 syn/pnr/check_layout.py --build $(LAYOUT_BUILD) --full "$(LAYOUT_FULL)" --small "$(LAYOUT_SMALL)" --out $(LAYOUT_BUILD)/summary.txt

# One unit: synthesis, layout, equivalence
$(addprefix pnr-,$(LAYOUT_UNITS)): pnr-%:
	@$(MAKE) --no-print-directory -f syn/pnr/pnr.mk BUILD=$(BUILD) pnr-syn-$*
	@$(MAKE) --no-print-directory -f syn/pnr/pnr.mk BUILD=$(BUILD) pnr-route-$*
	@$(MAKE) --no-print-directory -f syn/pnr/pnr.mk BUILD=$(BUILD) pnr-eq-$*

$(addprefix pnr-syn-,$(LAYOUT_UNITS)): pnr-syn-%: synth-check-inputs
	@mkdir -p $(LAYOUT_BUILD)/$*
	@rm -rf $(LAYOUT_BUILD)/$*/syn
	@echo "layout $*: synthesis, defines $(call layout_defines,$*)"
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

$(addprefix pnr-eq-,$(LAYOUT_UNITS)): pnr-eq-%:
	@mkdir -p $(LAYOUT_BUILD)/$*
	@echo "layout $*: reference of the equivalence check"
	@$(call layout_reference,$*,$(LAYOUT_BUILD)/$*/ref.v,$(call syn_sources,$*),$(call layout_defines,$*),$(LAYOUT_EQ_LIBS)) \
	  >$(LAYOUT_BUILD)/$*/ref.log 2>&1 || { echo "FAIL layout $*: reference (see $(LAYOUT_BUILD)/$*/ref.log)"; exit 1; }
	@$(call layout_equivalence,$*,$(LAYOUT_BUILD)/$*/ref.v,$(LAYOUT_BUILD)/$*/flow/results/asap7/$*/base/6_final.v,$(LAYOUT_BUILD)/$*/syn/stages,$(LAYOUT_EQ_LIBS),$(LAYOUT_BUILD)/$*/eq,$(LAYOUT_CORES))
