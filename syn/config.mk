# Layout of the default build of fg_top on ASAP7, from the synthesized netlist

export PLATFORM = asap7
export DESIGN_NAME = fg_top
export DESIGN_NICKNAME = fg_top

# The make target places the synthesized netlist and fg_top.sdc where the flow's own
# synthesis would leave them, so the flow starts from that netlist
export SYNTH_NETLIST_FILES = $(TOP_NETLIST)
export VERILOG_FILES = $(TOP_NETLIST)
export SDC_FILE = $(dir $(DESIGN_CONFIG))fg_top.sdc

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Hold repair aims 20 ps past zero because the routed wires take a few ps back at the
# fast corner
export HOLD_SLACK_MARGIN = 20

# Worst slack of each corner and the unrouted nets, for the report check
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corner_report.tcl

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export NUM_CORES ?= 4
