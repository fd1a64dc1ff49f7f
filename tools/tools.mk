# Commands of the team's simulator, synthesis, router and equivalence tools.
# Everything outside tools/ refers to them only through these variables.

# Simulator
SIM_RUN ?= poppy sim
SIM_TOP_FLAG = --top
SIM_SEED_FLAG = --seed
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module {module}
SIM_VERSION = poppy --version

# Structural check of the whole design
ELAB_CHECK = gatesyn lint --rules chip --no-latches --top

# Synthesis
SYNTH_SCRIPT = tools/synth.tcl
SYNTH_RUN = gatesyn $(SYNTH_SCRIPT)
SYNTH_VERSION = gatesyn --version

# Place and route, equivalence
PNR_EXE = /usr/local/bin/laypnr
EQ_RUN = eqcheck --config

export SIM_RUN SIM_TOP_FLAG SIM_SEED_FLAG SIM_RANDOM_INIT
