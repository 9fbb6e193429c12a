# Synthesis and static timing at the ASAP7 slow corner

BUILD ?= build
JOBS ?= $(shell nproc)

include tools/synth.mk

SYN_BUILD := $(BUILD)/syn
SYN_SDC := syn/trm_rma.sdc
SYN_RESET := rst_ni
SYN_THREADS ?= $(JOBS)
SYN_BLOCK := trm_rma
SYN_UNITS := $(shell sed -n 's|^-f rtl/units/\([a-z_]*\)/.*|\1|p' rtl/trm_rma.f)

# Full configuration with the SRAM macros and the clock gate cell
SYN_DEFINES := TRM_ASAP7_MACROS TRM_ASAP7_CELLS
SYN_COMMON := rtl/pkg/trm_pkg.sv rtl/common/common.f rtl/common/asap7_macros.f

# Slow corner libraries of the regular threshold cells
SYN_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS = \
  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# Macro timing, which has a single corner
SYN_MACRO_SHAPES := \
  fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x34 \
  fakeram7_256x32 fakeram7_2048x39 fakeram7_128x64 fakeram7_64x256 \
  fakeram7_64x28 fakeram7_64x25 fakeram_64x22 fakeram7_64x21 \
  fakeram_64x20 fakeram_32x46 fakeram_512x8 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYN_MACRO_LIBS = $(addprefix $(SYN_LIB_DIR)/,$(addsuffix .lib,$(SYN_MACRO_SHAPES)))

# Cells that layout on this platform does not take
# Fractional drive cells have poor pin access, scan cells are not used, and
# clock gates are only placed by hand behind the clock gate wrapper.
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYN_TOPS := $(SYN_UNITS) $(SYN_BLOCK)
SYN_RUNS := $(addprefix synth-,$(SYN_TOPS))

.PHONY: synth synth-report synth-units synth-table synth-check-inputs $(SYN_RUNS)

# Synthesize every unit and the block, then list the results
# A run that fails leaves no summary, so the list below reports it.
synth:
	@$(MAKE) --no-print-directory -f syn/syn.mk --keep-going BUILD=$(BUILD) $(SYN_RUNS) || true
	@$(MAKE) --no-print-directory -f syn/syn.mk BUILD=$(BUILD) synth-report

# List cells, area in square microns, and slack in picoseconds
synth-report:
	@{ \
	  echo "Synthesis at 2.5 ns, ASAP7 slow corner"; \
	  echo "commit $$(git rev-parse --short HEAD 2>/dev/null || echo unknown)"; \
	  git status --porcelain -- rtl 2>/dev/null | sed 's/^/local change: /'; \
	  printf '%-20s %8s %10s %8s %10s %8s %9s\n' top cells area slack negative failing estimate; \
	} | tee $(SYN_BUILD)/summary.txt
	@failed=""; \
	for top in $(SYN_TOPS); do \
	  summary=$(SYN_BUILD)/$$top/summary.txt; \
	  if [ ! -s $$summary ]; then \
	    echo "$$top: no summary in $$summary" | tee -a $(SYN_BUILD)/summary.txt; \
	    failed="$$failed $$top"; \
	    continue; \
	  fi; \
	  awk -v top=$$top '{ value[$$1] = $$2 } \
	    END { printf "%-20s %8s %10s %8s %10s %8s %9s\n", top, value["cells"], value["area"], value["worst_slack"], value["total_negative_slack"], value["failing_endpoints"], value["estimate_slack"] }' \
	    $$summary | tee -a $(SYN_BUILD)/summary.txt; \
	  if awk '$$1 == "worst_slack" && $$2 < 0 { found = 1 } END { exit !found }' $$summary; then \
	    failed="$$failed $$top"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then \
	  echo "FAIL synth: the clock is missed or unreported in:$$failed"; \
	  exit 1; \
	fi; \
	echo "PASS synth"

synth-units: $(addprefix synth-,$(SYN_UNITS))

# Enter the figures of the last runs in the synthesis notes
# Name the runs in SYN_TABLE_TOPS, by default every unit and the block.
SYN_TABLE_TOPS ?= $(SYN_TOPS)
synth-table:
	python3 syn/synth_results.py --build $(SYN_BUILD) --macros "$(SYN_MACRO_SHAPES)" \
	  --update doc/synthesis.rst $(SYN_TABLE_TOPS)

# Fail early where the platform libraries are missing
synth-check-inputs:
	@if [ -z "$(FLOW_HOME)" ]; then \
	  echo "FLOW_HOME is not set, so the ASAP7 libraries cannot be found"; \
	  exit 1; \
	fi
	@for library in $(SYN_LIBS) $(SYN_MACRO_LIBS); do \
	  if [ ! -f $$library ]; then \
	    echo "missing library: $$library"; \
	    exit 1; \
	  fi; \
	done

# Sources of one run: the block takes the whole file list
syn_sources = $(if $(filter $(SYN_BLOCK),$(1)),$(SYN_COMMON) rtl/trm_rma.f,$(SYN_COMMON) rtl/units/$(1)/$(1).f)

$(SYN_RUNS): synth-%: synth-check-inputs
	@mkdir -p $(SYN_BUILD)/$*
	@rm -f $(SYN_BUILD)/$*/summary.txt
	@{ git rev-parse --short HEAD; git status --porcelain -- rtl $(SYN_SDC) $(SYNTH_SCRIPT) | sed 's/^/local change: /'; } \
	  >$(SYN_BUILD)/$*/commit.txt
	@echo "Synthesizing $* into $(SYN_BUILD)/$*"
	@if $(call synth_run,$*,$(SYN_BUILD)/$*,$(call syn_sources,$*),$(SYN_DEFINES),$(SYN_LIBS),$(SYN_MACRO_LIBS),$(SYN_DONT_USE),$(SYN_SDC),$(SYN_RESET),$(SYN_THREADS)) \
	    >$(SYN_BUILD)/$*.log 2>&1; then \
	  echo "done $*: $$(tr '\n' ' ' <$(SYN_BUILD)/$*/summary.txt)"; \
	else \
	  echo "FAIL $* (see $(SYN_BUILD)/$*.log)"; \
	  tail -n 30 $(SYN_BUILD)/$*.log | sed 's/^/  /'; \
	  exit 1; \
	fi
