# Ogeechee-SCL layout settings

LAYOUT_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_HOME := $(abspath $(LAYOUT_HOME)/../..)

# Name the design and its netlist
export PLATFORM        = asap7
export DESIGN_NAME    ?= ogc_top
export DESIGN_NICKNAME = ogc
export SDC_FILE        = $(LAYOUT_HOME)/ogc_top.sdc
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
$(error SYNTH_NETLIST_FILES must name the synthesized netlist)
endif

# Add every macro that the RAM wrappers can pick
RAM_MACROS := $(sort $(shell grep -ohE '\bfake(ram|regfile)[0-9]*_[0-9]+x[0-9]+\b' \
  $(PROJECT_HOME)/rtl/common/ogc_ram_sp.v $(PROJECT_HOME)/rtl/common/ogc_ram_1r1w.v))
ifeq ($(strip $(RAM_MACROS)),)
$(error no RAM macro found in the RAM wrappers)
endif
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Time at the slow and the fast corner
# The macros have one Liberty view, which serves both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the floorplan
# The default build's final netlist left 69 violations at 40 % and 3 at 38 %,
# all at pins of a DMA write-buffer macro (see the known issues).
# The small build gets more empty core. At 40 % the router left six
# violations at two pins of a DMA write-buffer macro, which it entered from
# an M5 track inside the macro. With the netlists of adaptive list size it
# left three at one such pin at 35 % and again at 33 %, and at 31 % it routes
# clean.
ifeq ($(FLOW_VARIANT),small)
export CORE_UTILIZATION ?= 31
else
export CORE_UTILIZATION ?= 38
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# Align the pin column of every macro between M5 tracks
# The RAM macros have their signal pins on M4 along one edge, each 24 nm short
# of an M4 power pin of the macro. Where an M5 track crossed that column, the
# router dropped a via into each pin, padded it with M4 toward the power pins
# and left a violation at nearly every pin of the macro. The hook moves each
# macro by less than one track after macro placement, so that its pins are
# entered on M4 from outside the macro.
export POST_MACRO_PLACE_TCL = $(LAYOUT_HOME)/macro_snap.tcl

# Repair every failing end
export TNS_END_PERCENT = 100

# Write the per-corner timing, net and area summary
export POST_FINAL_REPORT_TCL = $(LAYOUT_HOME)/summary.tcl
