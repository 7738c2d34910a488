# Layout runs the stock OpenROAD flow scripts with the router as their
# OpenROAD, and takes the netlist of synthesis as it is.
PNR_EXE ?= $(shell command -v $(PNR))

# $(call pnr_flow,CONFIG,NETLIST,WORKDIR,CORES,LOG): the whole flow of one
# variant, from the netlist to the final report, in WORKDIR. The flow's own
# make runs serially, because under make -j it asks for a floorplan file
# before the step that writes it; the steps use CORES threads each.
# The router gives the netlist's modules no ports of its own (pnr_keep_modules.tcl, after the
# netlist is read), so the routed netlist keeps the units that are proved against the RTL.
pnr_flow = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
  PNR_ROOT=$(CURDIR) PNR_NETLIST=$(abspath $(2)) WORK_HOME=$(abspath $(3)) \
  POST_SYNTH_TCL=$(CURDIR)/tools/pnr_keep_modules.tcl OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(4) \
  finish > $(5) 2>&1
