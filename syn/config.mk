# Layout of one unit of the default build on ASAP7, taken from the synthesized netlist

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = fg_top
export FLOW_VARIANT = $(UNIT)

export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export VERILOG_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(dir $(DESIGN_CONFIG))fg_unit.sdc

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Every unit has 1,500 to 2,200 port bits, so the small units are sized by their pins
utilization_fg_satdet = 40
utilization_fg_regs = 40
utilization_fg_phase = 40
utilization_fg_vloop = 40
utilization_fg_dpwm = 30
utilization_fg_sense = 20
utilization_fg_seq = 4
export CORE_UTILIZATION = $(utilization_$(UNIT))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Hold is repaired before detailed routing, and the routed wires took a few ps back at
# the fast corner, so repair aims 20 ps past zero
export HOLD_SLACK_MARGIN = 20

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export NUM_CORES ?= 4
