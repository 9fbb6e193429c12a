# Idle and full-load power at the ASAP7 typical corner

BUILD ?= build
JOBS ?= $(shell nproc)

include tools/power.mk

POWER_BUILD := $(BUILD)/power
POWER_REVISION ?= HEAD
POWER_SRC := $(POWER_BUILD)/src
POWER_TOP := trm_rma
POWER_SDC := syn/trm_rma.sdc
POWER_SCRIPT := syn/power/power.tcl
POWER_THREADS ?= 4

# Requirement: idle power at most this percentage of full-load power
POWER_LIMIT_PERCENT := 5

# Activity windows in clock cycles of 2.5 ns
# The full-load window opens once acknowledgements return at a steady rate,
# and the idle window once the puts of the idle run have drained and every
# unit has gated. The testbench fails a run that is not in that state. The
# simulator takes the window start in its time step, the picosecond of the
# testbench's precision.
POWER_PERIOD_NS := 2.5
POWER_PERIOD_PS := 2500
POWER_CYCLES := 2000
POWER_START_full := 4000
POWER_START_idle := 5500
POWER_RUNS := full idle

# Full configuration with the SRAM macros and the clock gate cell
POWER_DEFINES := TRM_ASAP7_MACROS TRM_ASAP7_CELLS
POWER_SOURCES := rtl/pkg/trm_pkg.sv rtl/common/common.f rtl/common/asap7_macros.f rtl/trm_rma.f

# Synthesis at the slow corner, as for timing
POWER_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
POWER_CELL_GROUPS := SIMPLE_RVT_%_nldm_211120.lib.gz AO_RVT_%_nldm_211120.lib.gz \
  OA_RVT_%_nldm_211120.lib.gz INVBUF_RVT_%_nldm_220122.lib.gz SEQ_RVT_%_nldm_220123.lib
power_cell_libs = $(addprefix $(POWER_LIB_DIR)/asap7sc7p5t_,$(subst %,$(1),$(POWER_CELL_GROUPS)))
POWER_MACRO_SHAPES := \
  fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x34 \
  fakeram7_256x32 fakeram7_2048x39 fakeram7_128x64 fakeram7_64x256 \
  fakeram7_64x28 fakeram7_64x25 fakeram_64x22 fakeram7_64x21 \
  fakeram_64x20 fakeram_32x46 fakeram_512x8 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
POWER_MACRO_LIBS = $(addprefix $(POWER_LIB_DIR)/,$(addsuffix .lib,$(POWER_MACRO_SHAPES)))

# Cells barred as in timing synthesis, and also the seven- to nine-input
# AND-OR and OR-AND cells. Their power tables have 700 to 2,700 states, and
# the power analysis takes 30 to 100 ms for each instance of them, which
# would make one analysis of the block last hours.
POWER_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* \
  AO322* AO331* AO332* AO333* OA331* OA332* OA333*

# Power at the typical corner, with the single corner of the macros
POWER_LIBS = $(call power_cell_libs,TT) $(POWER_MACRO_LIBS)

# Behavioral models of the cells for the gate-level runs
POWER_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
POWER_CELL_MODELS = $(wildcard $(POWER_MODEL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(POWER_MODEL_DIR)/empty.v

# Paths inside the exported source tree
POWER_NETLIST := ../syn/$(POWER_TOP).v
POWER_SIM_SOURCES := rtl/pkg/trm_pkg.sv -f dv/models/models.f $(POWER_CELL_MODELS) \
  $(POWER_NETLIST) -f dv/power/tb_power.f

.PHONY: power power-source power-synth power-macros power-activity power-analysis power-report \
  $(addprefix power-activity-,$(POWER_RUNS)) $(addprefix power-analysis-,$(POWER_RUNS))

# Export the revision, synthesize it, simulate both runs, then compare them
power:
	@$(MAKE) --no-print-directory -f syn/power/power.mk BUILD=$(BUILD) power-source
	@$(MAKE) --no-print-directory -f syn/power/power.mk BUILD=$(BUILD) power-synth
	@$(MAKE) --no-print-directory -f syn/power/power.mk BUILD=$(BUILD) power-macros
	@$(MAKE) --no-print-directory -f syn/power/power.mk BUILD=$(BUILD) -j2 power-activity
	@$(MAKE) --no-print-directory -f syn/power/power.mk BUILD=$(BUILD) -j2 power-analysis
	@$(MAKE) --no-print-directory -f syn/power/power.mk BUILD=$(BUILD) power-report

# Take the design and testbench of one revision, so that the figures belong to it
power-source:
	@if [ -z "$(FLOW_HOME)" ]; then \
	  echo "FLOW_HOME is not set, so the ASAP7 libraries cannot be found"; \
	  exit 1; \
	fi
	@for library in $(call power_cell_libs,SS) $(POWER_LIBS) $(POWER_CELL_MODELS); do \
	  if [ ! -f $$library ]; then \
	    echo "missing file: $$library"; \
	    exit 1; \
	  fi; \
	done
	@rm -rf $(POWER_SRC)
	@mkdir -p $(POWER_SRC)
	@git archive $(POWER_REVISION) rtl dv syn tools | tar -x -C $(POWER_SRC)
	@git rev-parse --short $(POWER_REVISION) >$(POWER_BUILD)/revision.txt
	@echo "Measuring power at revision $$(cat $(POWER_BUILD)/revision.txt) in $(POWER_SRC)"
	@git status --porcelain -- rtl dv | sed 's/^/not measured, local change: /'

power-synth:
	@mkdir -p $(POWER_BUILD)/syn
	@rm -f $(POWER_BUILD)/syn/summary.txt
	@echo "Synthesizing $(POWER_TOP) into $(POWER_BUILD)/syn"
	@if (cd $(POWER_SRC) && $(call synth_run,$(POWER_TOP),../syn,$(POWER_SOURCES),$(POWER_DEFINES),$(call power_cell_libs,SS),$(POWER_MACRO_LIBS),$(POWER_DONT_USE),$(POWER_SDC),rst_ni,$(JOBS))) \
	    >$(POWER_BUILD)/syn.log 2>&1; then \
	  echo "done synthesis: $$(tr '\n' ' ' <$(POWER_BUILD)/syn/summary.txt)"; \
	else \
	  echo "FAIL synthesis (see $(POWER_BUILD)/syn.log)"; \
	  tail -n 30 $(POWER_BUILD)/syn.log | sed 's/^/  /'; \
	  exit 1; \
	fi

# Count the SRAM macros of each unit in the netlist
power-macros:
	@awk '$$1 ~ /^fake(ram|regfile)/ { name = $$2; sub(/^\\/, "", name); split(name, part, "."); \
	    count[part[1]]++ } END { for (unit in count) printf "%-22s %5d\n", unit, count[unit] }' \
	  $(POWER_BUILD)/syn/$(POWER_TOP).v | sort >$(POWER_BUILD)/macros.txt
	@total=$$(awk '{ total += $$2 } END { print total + 0 }' $(POWER_BUILD)/macros.txt); \
	if [ "$$total" -eq 0 ]; then \
	  echo "FAIL power: no SRAM macro found in $(POWER_BUILD)/syn/$(POWER_TOP).v"; \
	  exit 1; \
	fi; \
	printf '%-22s %5d\n' total $$total >>$(POWER_BUILD)/macros.txt; \
	echo "SRAM macros in the netlist: $$total (see $(POWER_BUILD)/macros.txt)"

power-activity: $(addprefix power-activity-,$(POWER_RUNS))

# Simulate one run of the netlist and keep the activity of its window
$(addprefix power-activity-,$(POWER_RUNS)): power-activity-%:
	@rm -f $(POWER_BUILD)/$*.saif $(POWER_BUILD)/$*.log
	@echo "Simulating the $* run: $(POWER_CYCLES) cycles from cycle $(POWER_START_$*)"
	@from=$$(( $(POWER_START_$*) * $(POWER_PERIOD_PS) )); \
	if (cd $(POWER_SRC) && $(call power_sim,$(POWER_SIM_SOURCES),tb_power,1,$(POWER_THREADS),../$*.saif,tb_power.u_dut,$$from,+run=$* +window_start=$(POWER_START_$*) +window_cycles=$(POWER_CYCLES))) \
	    >$(POWER_BUILD)/$*.log 2>&1 && grep -q '^PASS power_$*' $(POWER_BUILD)/$*.log && [ -s $(POWER_BUILD)/$*.saif ]; then \
	  grep -E 'window|request beats|enabled in' $(POWER_BUILD)/$*.log | sed 's/^/  /'; \
	  echo "done $* run"; \
	else \
	  echo "FAIL $* run (see $(POWER_BUILD)/$*.log)"; \
	  tail -n 30 $(POWER_BUILD)/$*.log | sed 's/^/  /'; \
	  exit 1; \
	fi

power-analysis: $(addprefix power-analysis-,$(POWER_RUNS))

# Compute the power of one run from its activity
$(addprefix power-analysis-,$(POWER_RUNS)): power-analysis-%:
	@rm -f $(POWER_BUILD)/$*.power $(POWER_BUILD)/$*.power.summary
	@echo "Computing the power of the $* run"
	@if POWER_LIBS='$(POWER_LIBS)' \
	    POWER_NETLIST=$(POWER_BUILD)/syn/$(POWER_TOP).v \
	    POWER_TOP=$(POWER_TOP) \
	    POWER_SDC=$(POWER_SRC)/$(POWER_SDC) \
	    POWER_ACTIVITY=$(POWER_BUILD)/$*.saif \
	    POWER_SCOPE=tb_power/u_dut \
	    POWER_CYCLES=$(POWER_CYCLES) \
	    POWER_PERIOD_NS=$(POWER_PERIOD_NS) \
	    POWER_OUT=$(POWER_BUILD)/$*.power \
	    sta -no_init -exit $(POWER_SCRIPT) >$(POWER_BUILD)/$*.sta.log 2>&1 && \
	    [ -s $(POWER_BUILD)/$*.power.summary ]; then \
	  grep '^power:' $(POWER_BUILD)/$*.sta.log | tail -n 1; \
	else \
	  echo "FAIL power of the $* run (see $(POWER_BUILD)/$*.sta.log)"; \
	  tail -n 30 $(POWER_BUILD)/$*.sta.log | sed 's/^/  /'; \
	  exit 1; \
	fi

# Compare idle against full load, in watts, and check the requirement
# The totals are the sums of the groups. The timer's own total line comes out
# smaller than that sum when the design holds macros, so it is printed beside
# them only for reference.
power-report:
	@for run in $(POWER_RUNS); do \
	  if [ ! -s $(POWER_BUILD)/$$run.power.summary ]; then \
	    echo "FAIL power: no result for the $$run run"; \
	    exit 1; \
	  fi; \
	done
	@if awk -v limit=$(POWER_LIMIT_PERCENT) -v revision=$$(cat $(POWER_BUILD)/revision.txt) ' \
	  FNR == 1 { file++; run = (file == 1) ? "full" : "idle" } \
	  { line[run, $$1] = $$0 } \
	  END { \
	    printf "Power at the ASAP7 typical corner, revision %s\n", revision; \
	    printf "%-6s %-14s %12s %12s %12s %12s\n", "run", "group", "internal", "switching", "leakage", "total"; \
	    count = split("sequential combinational clock macro pad", groups, " "); \
	    for (r = 1; r <= 2; r++) { \
	      name = (r == 1) ? "full" : "idle"; \
	      for (k = 2; k <= 5; k++) sum[name, k] = 0; \
	      for (g = 1; g <= count; g++) { \
	        if (!((name, groups[g]) in line)) { printf "FAIL power: no %s group in the %s run\n", groups[g], name; exit 1 } \
	        split(line[name, groups[g]], word, " "); \
	        for (k = 2; k <= 5; k++) sum[name, k] += word[k]; \
	        printf "%-6s %-14s %12.4e %12.4e %12.4e %12.4e\n", name, groups[g], word[2], word[3], word[4], word[5]; \
	      } \
	      printf "%-6s %-14s %12.4e %12.4e %12.4e %12.4e\n", name, "sum", sum[name, 2], sum[name, 3], sum[name, 4], sum[name, 5]; \
	      if ((name, "total") in line) { \
	        split(line[name, "total"], word, " "); \
	        printf "%-6s %-14s %12.4e %12.4e %12.4e %12.4e\n", name, "report total", word[2], word[3], word[4], word[5]; \
	      } \
	    } \
	    if (sum["full", 5] <= 0) { print "FAIL power: the full-load total is not positive"; exit 1 } \
	    ratio = 100 * sum["idle", 5] / sum["full", 5]; \
	    printf "idle is %.2f%% of full load, limit %s%%\n", ratio, limit; \
	    if (ratio > limit) { print "FAIL power: idle power is above the limit"; exit 1 } \
	    print "PASS power" \
	  }' $(POWER_BUILD)/full.power.summary $(POWER_BUILD)/idle.power.summary \
	    >$(POWER_BUILD)/result.txt; then \
	  cat $(POWER_BUILD)/result.txt; \
	else \
	  cat $(POWER_BUILD)/result.txt; \
	  exit 1; \
	fi
