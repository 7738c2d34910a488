# DESIGN
export PLATFORM = asap7
export SDC_FILE = $(PNR_ROOT)/syn/ckb_iob.sdc
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)

# The netlist keeps its units as modules, and layout keeps them with their ports, so the routed
# netlist has the units that are proved against the RTL.
export OPENROAD_HIERARCHICAL = 1

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/syn/pnr/macros.tcl

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# TIMING REPAIR
export PRE_CTS_TCL = $(PNR_ROOT)/syn/pnr/time_reset.tcl
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 10

# REPORTS
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr/final_report.tcl
