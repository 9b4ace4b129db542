# Layout settings for one unit of the block, shared by every unit
PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(PNR_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME ?= $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(REPO_DIR)/syn/ane_ofdmrx.sdc

# Macros the netlist instantiates
PNR_MACROS := $(sort $(shell grep -ohE '\b(fakeram7|fakeregfile)_[0-9]+x[0-9]+\b' $(PNR_NETLIST)))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner drives optimization, fast corner is checked for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.62
export MACRO_PLACE_HALO = 2 2

# The weight former's input registers need hold buffers beside them, which
# found no room in packed rows at the common density
ifeq ($(DESIGN_NAME),ane_wform)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif

# The refresh loop has about 2,200 ports on some 5,000 cells, more than the
# edges of a core at the common utilization have pin positions
ifeq ($(DESIGN_NAME),ane_refresh_loop)
export CORE_UTILIZATION = 30
endif

# The MMSE lane mux has about 2,800 ports on some 1,100 cells, whose pin
# positions need a die perimeter of at least 268 um
ifeq ($(DESIGN_NAME),ane_lane_mux)
export CORE_UTILIZATION = 2
endif

# The register-file macro has all its signal pins on M4 along one edge. The
# macro placer stacked these macros in columns with pin edges facing the backs
# of others, and the router left M4 spacing faults at the pins. They are
# placed back to back in pairs instead, pin edges facing open core
# (macro_place.tcl), which the macro placer then leaves alone. These units
# keep the lower utilization and density of the earlier attempt.
ifneq ($(filter fakeregfile_%,$(PNR_MACROS)),)
export MACRO_PLACEMENT_TCL = $(PNR_DIR)/macro_place.tcl
export MACRO_PLACE_HALO = 10 10
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif

# The weight store's read path runs from all four RAMs of a column through a
# 4:1 mux, and for the first two columns on through the SINR multiply. With
# the macro placer's arrangement the columns of each RAM lay across the die,
# and so did every register group of that path. Its macros are placed in
# column groups around channels of standard cells (wstore_macros.tcl), and
# its data ports beside their group (wstore_pins.tcl).
ifeq ($(DESIGN_NAME),ane_wstore)
export MACRO_PLACEMENT_TCL = $(PNR_DIR)/wstore_macros.tcl
export PRE_IO_PLACEMENT_TCL = $(PNR_DIR)/wstore_pins.tcl
endif

export HOLD_SLACK_MARGIN ?= 30
export SETUP_SLACK_MARGIN ?= 0

# Slack per corner, open nets and constraint gaps, for check_layout.py
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/final_checks.tcl
