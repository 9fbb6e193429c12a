# Layout of one unit or the block on the ASAP7 platform

# The calling make sets the design, its netlist and the work folder
export PLATFORM = asap7
export DESIGN_NAME = $(LAYOUT_TOP)
export DESIGN_NICKNAME = $(LAYOUT_TOP)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export VERILOG_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_DIR)/trm_layout.sdc

# Corners
# The flow times and repairs at both corners. The macros have one corner,
# so the same macro timing is read at each.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM macros of the platform
LAYOUT_MACROS := \
  fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x34 \
  fakeram7_256x32 fakeram7_2048x39 fakeram7_128x64 fakeram7_64x256 \
  fakeram7_64x28 fakeram7_64x25 fakeram_64x22 fakeram7_64x21 \
  fakeram_64x20 fakeram_32x46 fakeram_512x8 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The macros have no layout of their own in the platform
export GDS_ALLOW_EMPTY = fake.*

# Units with many SRAM macros
# Their pins sit on one long edge of each macro, so the macros get a wide halo
# on the pin sides and the core a low utilization, which leaves the router
# room to escape every pin.
ifneq ($(filter $(LAYOUT_TOP),trm_target_memory trm_tracker),)
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.50
export MACRO_PLACE_HALO ?= 8 3
endif

# Dense logic beside a few macros
# The macros take the wide halo, and the detailed placer keeps a site free on
# each side of every cell to give the router access to the pins.
ifeq ($(LAYOUT_TOP),trm_event)
export CORE_UTILIZATION ?= 40
export MACRO_PLACE_HALO ?= 8 3
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT ?= 1
endif

# Ports padded for hold
# The host port has thousands of port bits, and the hold padding of its ports
# needs more buffers than the flow's repair after the clock tree adds, so
# the repair goes on after that step (syn/pnr/hold_repair.tcl), and the core
# has the room to place them beside the pins.
ifeq ($(LAYOUT_TOP),trm_host_port)
export CORE_UTILIZATION ?= 35
export PLACE_DENSITY ?= 0.50
export POST_CTS_TCL ?= $(LAYOUT_DIR)/hold_repair.tcl
export LAYOUT_HOLD_BUFFER_PERCENT ?= 60
endif

# Router seed of the initiator
# The default seed left a short at one macro pin, which the final extraction
# refuses, and seed 2 leaves none.
ifeq ($(LAYOUT_TOP),trm_initiator)
export OR_SEED ?= 2
endif

# Floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 2 2

# Macros sit with their pins between the vertical tracks above them
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)/macro_tracks.tcl

# Recovery and removal at the reset pins are timed from placement on
export POST_FLOORPLAN_TCL = $(LAYOUT_DIR)/reset_timing.tcl

# Slack per corner, routing and size of the routed design
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/report_layout.tcl

# Repair
# Hold is repaired with a small margin, so that the fast corner keeps
# positive slack after the final extraction.
export HOLD_SLACK_MARGIN ?= 15
export SETUP_SLACK_MARGIN ?= 0
