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
synth: | $(BUILD)
	$(SYNTH_RUN) fg_top syn/fg_top.sdc $(BUILD)/synth $(RTL_FILES)

# Formal proofs at two phases: the PWM with free settings, then the register
# block driving the PWM
formal: | $(BUILD)
	mkdir -p $(BUILD)/formal
	cd formal && sby -f --prefix ../$(BUILD)/formal/fg_dpwm fg_dpwm.sby
	cd formal && sby -f --prefix ../$(BUILD)/formal/fg_shadow fg_shadow.sby

# Planted faults: see dv/mutants
mutants: | $(BUILD)
	python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants $(MUTANTS)

$(BUILD):
	mkdir -p $(BUILD)

clean:
	rm -rf $(BUILD)
