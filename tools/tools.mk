# Commands of the team's simulator, synthesis, router and equivalence tools.
# Everything outside tools/ refers to them only through these variables.

# Simulator
SIM_RUN ?= poppy sim
SIM_TOP_FLAG = --top
SIM_SEED_FLAG = --seed
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module {module}
# A line of the simulator's own $error report, for the known-issue match of make test
SIM_ERROR_LINE = ^ERROR:
SIM_VERSION = poppy --version

# Structural check of the whole design
ELAB_CHECK = gatesyn lint --rules chip --no-latches --top

# Synthesis
SYNTH_SCRIPT = tools/synth.tcl
SYNTH_RUN = gatesyn $(SYNTH_SCRIPT)
SYNTH_VERSION = gatesyn --version

# Place and route: the stock flow with the router standing in for OpenROAD
FLOW_HOME ?= /opt/orfs/flow
PNR_EXE = /usr/local/bin/laypnr
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_EXE)
PNR_VERSION = laypnr -version

# Equivalence: the synthesized top against the RTL, each routed unit against synthesis
EQ_RUN = bash tools/eq.sh
EQ_VERSION = eqcheck --version

# Gate-level simulation with the PDK's cell models, delays off
STDCELL_MODELS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
SIM_GATE_MODELS = -nospecify $(addprefix -v ,$(wildcard $(STDCELL_MODELS)/asap7sc7p5t_*_RVT_*.v) \
  $(wildcard $(STDCELL_MODELS)/empty.v))

export SIM_RUN SIM_TOP_FLAG SIM_SEED_FLAG SIM_RANDOM_INIT SIM_ERROR_LINE
