# Layout tool under the OpenROAD flow

LAYOUT_EXE   := /usr/local/bin/laypnr
LAYOUT_CORES ?= 4

# Build the clock tree for a leaf slew of 94 ps (load ratio 1.5)
# At the default aim of 37.5 ps the tree of the small build had 10 levels, 224
# ps at BC to the registers of the register slave, and every path from an
# input port, whose minimum delay is 50 ps, was padded for hold by nearly that
# much. On the same placement the wider aim gave 7 levels, 458 clock buffers
# instead of 624 and 41 % less hold shortfall at BC before repair.
LAYOUT_CTS_ARGS := -sink_clustering_enable -repair_clock_nets -load_ratio 1.5

# Run the stock flow to GDS: $(call layout_run,CONFIG,WORK_DIR,VARIANT,NETLIST)
# The flow runs its steps one after another, because its top target lists them
# as prerequisites and breaks under make -j.
layout_run = $(MAKE) --no-print-directory -j1 -C $(2) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) FLOW_VARIANT=$(3) \
  SYNTH_NETLIST_FILES=$(abspath $(4)) OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(LAYOUT_CORES) \
  CTS_ARGS="$(LAYOUT_CTS_ARGS)"
