# Forging-VRC build and check targets

include tools/tools.mk

BUILD ?= build
RTL_FILES := $(addprefix rtl/,$(shell cat rtl/fg_top.f))
CHECKER_FILES := $(addprefix rtl/,$(shell cat rtl/fg_checkers.f 2>/dev/null))

# Build corners: each parameter across its range with the others at their defaults,
# and the two combined corners
BUILDS := default p1 p2 p3 p4 p5 p7 p8 s8 s9 s11 s12 w4 w5 w7 w8 p2s8w4 p8s12w8
params_default :=
$(foreach n,1 2 3 4 5 7 8,$(eval params_p$(n) := NUM_PHASES=$(n)))
$(foreach n,8 9 11 12,$(eval params_s$(n) := SAMPLE_WIDTH=$(n)))
$(foreach n,4 5 7 8,$(eval params_w$(n) := WINDOW=$(n)))
params_p2s8w4 := NUM_PHASES=2 SAMPLE_WIDTH=8 WINDOW=4
params_p8s12w8 := NUM_PHASES=8 SAMPLE_WIDTH=12 WINDOW=8

VERILATOR_LINT := verilator --lint-only -Wall --quiet-stats --top-module fg_top
SLANG_LINT := slang --top fg_top --error-limit 50

.PHONY: all check lint test elab synth formal coverage mutants clean builds

all: lint test elab

# Every check of a landing, with one closing count
check:
	bash dv/scripts/check.sh

# Lint: every build corner with both linters; waivers sit in the RTL with a reason
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@echo "lint $* ($(params_$*))"
	@$(VERILATOR_LINT) $(addprefix -G,$(params_$*)) $(RTL_FILES)
	@$(SLANG_LINT) $(addprefix -G,$(params_$*)) $(RTL_FILES) > $(BUILD)/slang-$*.log 2>&1 \
	  || { cat $(BUILD)/slang-$*.log; exit 1; }
	@! grep -q "warning:" $(BUILD)/slang-$*.log || { cat $(BUILD)/slang-$*.log; exit 1; }

$(addprefix lint-,$(BUILDS)): | $(BUILD)

builds:
	@echo $(BUILDS)

# Self-checking unit and top-level tests; TESTS selects by regular expression.
# Each pattern reaches the runner quoted and unexpanded, so '|' and '$' keep their meaning.
TEST_PATTERNS = $(foreach pattern,$(value TESTS),'$(pattern)')

test: | $(BUILD)
	python3 dv/scripts/run_tests.py --build $(BUILD)/test $(if $(JOBS),--jobs $(JOBS)) $(TEST_PATTERNS)

# Line, branch and cover-point coverage over the test lists, selected by TESTS as for make test
coverage: | $(BUILD)
	python3 dv/scripts/coverage.py --build $(BUILD)/coverage $(if $(JOBS),--jobs $(JOBS)) $(TEST_PATTERNS)

# Synthesis reads the whole design: no latch, loop, undriven or multiply driven net
elab: | $(BUILD)
	$(ELAB_CHECK) fg_top $(RTL_FILES) > $(BUILD)/elab.log 2>&1 || { cat $(BUILD)/elab.log; exit 1; }
	@! grep -E "^(ERROR|Warning)" $(BUILD)/elab.log || { echo "elab: findings above"; exit 1; }
	@echo "elab: clean"

# Synthesis and timing of the default build at the slow corner
SYNTH_TOP = $(SYNTH_RUN) fg_top syn/fg_top.sdc $(BUILD)/synth $(RTL_FILES)

synth: | $(BUILD)
	$(SYNTH_TOP)

# Formal proofs at two phases: the PWM with free settings, then the register
# block driving the PWM
formal: | $(BUILD)
	mkdir -p $(BUILD)/formal
	cd formal && sby -f --prefix ../$(BUILD)/formal/fg_dpwm fg_dpwm.sby
	cd formal && sby -f --prefix ../$(BUILD)/formal/fg_shadow fg_shadow.sby

# Planted faults: see dv/mutants
mutants: | $(BUILD)
	python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants $(if $(JOBS),--jobs $(JOBS)) $(MUTANTS)

$(BUILD):
	mkdir -p $(BUILD)

clean:
	rm -rf $(BUILD)

# Layout, equivalence and gate-level runs of a release; outside CI
SYNTH_NETLIST := $(BUILD)/synth/fg_top.v
PNR_DIR := $(BUILD)/pnr
PNR_RESULTS = $(PNR_DIR)/results/asap7/fg_top/base
ROUTED_NETLIST = $(PNR_RESULTS)/6_final.v

# The flow starts from its own synthesis results, which are the synthesized netlist and
# fg_top.sdc copied in place; -o keeps it from redoing its synthesis over them
PNR_START = $(abspath $(PNR_RESULTS))/1_2_yosys
PNR_ARGS = DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(PNR_DIR)) \
  TOP_NETLIST=$(abspath $(SYNTH_NETLIST)) NUM_CORES=$(PNR_CORES) \
  -o $(PNR_START).v -o $(PNR_START).sdc
PNR_CORES ?= 4

.PHONY: pnr pnr-report eq eq-synth eq-route gls

$(SYNTH_NETLIST): $(RTL_FILES) syn/fg_top.sdc $(SYNTH_SCRIPT) | $(BUILD)
	$(SYNTH_TOP)

# The whole default build in one piece, at both corners
pnr: $(SYNTH_NETLIST)
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_RESULTS)
	cp $(SYNTH_NETLIST) $(PNR_START).v
	cp syn/fg_top.sdc $(PNR_START).sdc
	nice $(PNR_FLOW) $(PNR_ARGS) finish > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -n 40 $(PNR_DIR)/flow.log; exit 1; }
	$(MAKE) --no-print-directory pnr-report

pnr-report:
	python3 syn/check_layout.py $(PNR_DIR) $(PNR_DIR)/summary.txt

# Equivalence in two steps: the synthesized top against the RTL, then the routed top
# against the synthesized one
eq: eq-synth eq-route

eq-synth: $(SYNTH_NETLIST)
	$(EQ_RUN) rtl fg_top $(SYNTH_NETLIST) $(BUILD)/synth/stages $(BUILD)/eq/synth $(RTL_FILES)

eq-route:
	@test -f $(ROUTED_NETLIST) || { echo "eq: no routed netlist, run make pnr"; exit 1; }
	@cmp -s $(PNR_START).v $(SYNTH_NETLIST) \
	  || { echo "eq: the layout was made from another netlist, run make pnr"; exit 1; }
	$(EQ_RUN) netlist fg_top $(SYNTH_NETLIST) $(ROUTED_NETLIST) $(BUILD)/eq/route

# Top-level tests on the synthesized default build, started from unknown state,
# GLS_JOBS at a time, each within GLS_BUDGET_S seconds of wall-clock time
GLS_TESTS ?= regulate regulate_trunc sat_min_on detection
GLS_BUDGET_S ?= 5400
GLS_JOBS ?= 2
GLS_DEFINES = +define+FG_GATES_PHASES=6 +define+FG_GATES_SAMPLE_WIDTH=10 +define+FG_GATES_WINDOW=6
GLS_NETLIST = $(BUILD)/gls/fg_top_gates.v

gls: $(GLS_NETLIST)
	@$(MAKE) --no-print-directory -j$(GLS_JOBS) $(addprefix gls-,$(GLS_TESTS))
	@status=0; for test in $(GLS_TESTS); do \
	  cat $(BUILD)/gls/$$test/result; grep -q "^pass" $(BUILD)/gls/$$test/result || status=1; \
	done; exit $$status

$(GLS_NETLIST): $(SYNTH_NETLIST)
	mkdir -p $(BUILD)/gls
	sed -e 's/^module fg_top(/module fg_top_gates(/' $(SYNTH_NETLIST) > $@
	grep -q "^module fg_top_gates(" $@ || { echo "gls: no fg_top module in $(SYNTH_NETLIST)"; exit 1; }

gls-%: $(GLS_NETLIST)
	@rm -rf $(BUILD)/gls/$*
	@mkdir -p $(BUILD)/gls/$*
	@start=$$(date +%s); \
	( cd $(BUILD)/gls/$* && timeout $(GLS_BUDGET_S) nice $(SIM_RUN) -F $(CURDIR)/dv/gls/files.f \
	    ../fg_top_gates.v $(SIM_GATE_MODELS) $(GLS_DEFINES) $(SIM_TOP_FLAG) tb_top \
	    $(SIM_SEED_FLAG) 1 +TEST=$* > sim.log 2>&1 ); status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 124 ]; then \
	  echo "FAIL  gls.$*  over its budget of $(GLS_BUDGET_S) s" > $(BUILD)/gls/$*/result; \
	elif [ $$status -eq 0 ] && grep -q "^PASS $*" $(BUILD)/gls/$*/sim.log \
	    && grep -q "^gate level: .* unknown in 0 clocks" $(BUILD)/gls/$*/sim.log; then \
	  echo "pass  gls.$*  $$seconds s" > $(BUILD)/gls/$*/result; \
	else \
	  echo "FAIL  gls.$*  see $(BUILD)/gls/$*/sim.log" > $(BUILD)/gls/$*/result; \
	fi; cat $(BUILD)/gls/$*/result
