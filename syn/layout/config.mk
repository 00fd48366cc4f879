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
# Both builds also routed clean two points above these settings (44 % and
# 39 %), so that a later netlist has some margin before routing fails.
ifeq ($(FLOW_VARIANT),small)
export CORE_UTILIZATION ?= 37
else
export CORE_UTILIZATION ?= 42
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# Place by wire length, not by timing
# Timing-driven placement takes out the buffer trees of synthesis and buffers
# every net again for estimated timing. In the small build that left 4,523
# repair cells after placement, and setup repair took 543 of them out again.
# The clock is met with more than 90 ps to spare at WC, so placement by wire
# length, which keeps the trees of synthesis and buffers only the nets that
# break a slew, load or length limit, serves the block with far fewer cells.
export GPL_TIMING_DRIVEN = 0

# Align and guard the pin column of every macro
# The RAM macros have their signal pins on M4 along one edge, each 24 nm short
# of an M4 power pin of the macro, and no obstruction above M4. The hook moves
# each macro by less than one M5 track so that no track crosses its pins, and
# blocks M5 for two tracks inside the pin column, so that every pin is entered
# on M4 from outside the macro.
export POST_MACRO_PLACE_TCL = $(LAYOUT_HOME)/macro_snap.tcl

# Insert tap cells without row pieces that the power grid cannot reach
export TAPCELL_TCL = $(LAYOUT_HOME)/tapcell.tcl

# Repair every failing end
export TNS_END_PERCENT = 100

# Let hold repair use the delay cells of the kit
# The platform leaves out every cell under unit drive (*xp*), and with them
# HB3xp67 and HB4xp67. Nearly every hold fix of this block pads an input port
# against the clock tree, and at BC an HB4xp67 gives about three times the
# delay of a BUFx2 in 1.4 times its area, so the fixes take far fewer cells.
# The other weak cells stay out. The platform sets the list with =, so only
# an override replaces it.
override export DONT_USE_CELLS = *x1p*_ASAP7* A2O1A1*xp*_ASAP7* AOI*xp*_ASAP7* \
  HAxp*_ASAP7* HB1xp67_ASAP7* HB2xp67_ASAP7* INVxp*_ASAP7* MAJIxp*_ASAP7* \
  NAND*xp*_ASAP7* NOR*xp*_ASAP7* O2A1O1I*xp*_ASAP7* OAI*xp*_ASAP7* \
  XNOR2xp*_ASAP7* XOR2xp*_ASAP7* SDF* ICG*

# Count the cells by kind after the steps that add them, and write the
# per-corner timing, net and area summary with the last count
export POST_SYNTH_TCL         = $(LAYOUT_HOME)/census.tcl
export POST_FLOORPLAN_TCL     = $(LAYOUT_HOME)/census.tcl
export POST_DETAIL_PLACE_TCL  = $(LAYOUT_HOME)/census.tcl
export POST_CTS_TCL           = $(LAYOUT_HOME)/census.tcl
export POST_GLOBAL_ROUTE_TCL  = $(LAYOUT_HOME)/census.tcl
export POST_FINAL_REPORT_TCL  = $(LAYOUT_HOME)/summary.tcl
