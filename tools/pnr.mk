# Layout and equivalence commands

LAYOUT_ROUTER := $(shell command -v laypnr)

# Run the stock flow on one design with the router
# $(1) flow target, $(2) work folder, $(3) top module, $(4) netlist,
# $(5) folder of the layout settings, $(6) cores
layout_flow = MAKEFLAGS= make --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(5)/config.mk \
  WORK_HOME=$(2) \
  LAYOUT_TOP=$(3) \
  LAYOUT_NETLIST=$(4) \
  LAYOUT_DIR=$(5) \
  OPENROAD_EXE=$(LAYOUT_ROUTER) \
  PRE_FLOORPLAN_TCL=$(abspath tools/pnr_ports.tcl) \
  NUM_CORES=$(6) \
  $(1)

# Write the reference of the equivalence check from the sources
# $(1) top module, $(2) reference file, $(3) sources and file lists,
# $(4) defines, $(5) libraries
layout_reference = gatesyn ref --top $(1) \
  $(addprefix --lib ,$(5)) \
  $(addprefix -D,$(4)) \
  -o $(2) \
  $(foreach source,$(3),$(if $(filter %.f,$(source)),-f $(source),$(source)))

# Prove a routed netlist equal to its reference
# $(1) top module, $(2) reference file, $(3) routed netlist, $(4) synthesis
# stages, $(5) libraries, $(6) work folder, $(7) threads, $(8) synthesized
# netlist, through which the proof is taken in two steps when it is given
layout_equivalence = bash tools/layout_equivalence.sh $(1) $(2) $(3) $(4) '$(strip $(5))' $(6) $(7) $(8)

# Simulate a netlist from unknown state with the cell models, no timing
# $(1) sources and file lists, $(2) top module, $(3) seed, $(4) threads,
# $(5) log, $(6) plusargs and defines
gate_sim = poppy sim $(1) --top $(2) -nospecify --seed $(3) --threads $(4) $(6) >$(5) 2>&1
