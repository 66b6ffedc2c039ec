# Pyroxenite-ICT build and test

include tools/tools.mk

VERILATOR ?= verilator
SLANG     ?= slang

# Parallel jobs for `make` (each test is one job)
JOBS ?= $(shell nproc 2>/dev/null || echo 2)

# Lint and elab builds: name|file list|top. The first is the shipped build.
LINT_BUILDS := pxt_top|rtl/pxt.f|pxt_top common|dv/units/common/common_lint.f|pxt_common_lint
build_name  = $(word 1,$(subst |, ,$(1)))
build_flist = $(word 2,$(subst |, ,$(1)))
build_top   = $(word 3,$(subst |, ,$(1)))
build_of    = $(filter $(1)|%,$(LINT_BUILDS))


# Models of the ASAP7 macros (simulation only). Lint reads them as library
# files; synthesis lint as trusted black boxes, so macros are checked at their pins.
MACROS_F    := dv/macros/macros.f
MACRO_FILES := $(shell $(PYTHON) dv/scripts/filelist.py files $(MACROS_F))
MACRO_NAMES := $(basename $(notdir $(MACRO_FILES)))

# $(call FILELIST_CHECK,list): every file named exists, else fail clearly
FILELIST_CHECK = $(PYTHON) dv/scripts/filelist.py check $(1)

# $(call LINT_VERILATOR,list,top)
LINT_VERILATOR = $(VERILATOR) --lint-only -Wall --top-module $(2) \
    rtl/lint_waivers.vlt $(addprefix -v ,$(MACRO_FILES)) -f $(1)

# $(call LINT_SLANG,list,top): default warnings, every warning an error
LINT_SLANG = $(SLANG) -Werror --top $(2) $(addprefix -v ,$(MACRO_FILES)) -f $(1)


MAKEFLAGS += --jobs=$(JOBS) --output-sync=target --keep-going --no-builtin-rules
.DEFAULT_GOAL := help

BUILD_NAMES := $(foreach b,$(LINT_BUILDS),$(call build_name,$(b)))

.PHONY: help check lint test test-long elab versions clean run-model
.PHONY: $(addprefix lint-,$(BUILD_NAMES)) $(addprefix elab-,$(BUILD_NAMES))
.PHONY: $(addprefix run-,$(TEST_IDS)) $(addprefix test-,$(TEST_IDS))

help:
	@echo "Targets:"
	@echo "  check       lint, test, elab and formal, then mutants: what CI runs"
	@echo "  lint        Verilator -Wall and slang on each lint build (pxt_top, common)"
	@echo "  test        every unit and top-level test but the long rows, then dv/check_results.py"
	@echo "  test-long   the rows marked long, outside CI"
	@echo "  elab        synthesis lint with latches, loops and bad drivers refused, on each build"
	@echo "  test-<id>   one test run and its results, e.g. make test-common.skid"
	@echo "  lint-<b>, elab-<b>   one build: $(BUILD_NAMES)"
	@echo "  mutants     every row of dv/mutants/mutants.tsv against its test"
	@echo "  formal      every proof of dv/formal"
	@echo "  coverage    line and branch coverage of every test row"
	@echo "  accuracy    fitter position and motion accuracy on the full parameter grid"
	@echo "  reorder     reorder detection on 2,000 score sequences"
	@echo "  fit-study   fitter round schemes against a joint least-squares fit, in float64"
	@echo "  state-study state discrimination targets on synthetic readout sequences, reference model only"
	@echo "  motion-study micromotion width rounds and alarm on synthetic frames, in float64"
	@echo "  rotate-study rotating-mode tracking on synthetic crystal sequences"
	@echo "  synth       synthesis of the top and every unit, see doc/synthesis.rst"
	@echo "  equiv       equivalence of every unit netlist and its RTL"
	@echo "  pnr         place and route of pxt_top to GDS, pnr-<top> for one unit"
	@echo "  equiv-routed  equivalence of the routed pxt_top, equiv-routed-<top> for a unit"
	@echo "  gate-sim    gate-level simulation of the routed pxt_top (GATE_NETLIST=synth for the synthesized one)"
	@echo "  versions    tool versions"
	@echo "  clean       remove build/"
	@echo "Variables: JOBS=$(JOBS) (parallel jobs), PXT_SEED (test seed, default 1),"
	@echo "  PXT_TEST_TIMEOUT (seconds a test run, default 1800)"
	@echo "Tests ($(words $(TEST_IDS))): see dv/units/tests.list and dv/top/tests.list"

# Start the proofs first, so that they run beside the tests, and the mutants
# only after the tests, so that both do not share the cores
check:
	$(MAKE) lint formal elab test
	$(MAKE) mutants MUTANT_BASELINE=$(or $(PXT_BUILD),build)

versions:
	@$(TOOL_VERSIONS)

lint: $(addprefix lint-,$(BUILD_NAMES))

elab: $(addprefix elab-,$(BUILD_NAMES))

test: $(addprefix run-,$(CI_TEST_IDS)) run-model
	@$(CHECK_RESULTS)

# The rows marked long, left out of CI for its hour
test-long: $(addprefix run-,$(LONG_TEST_IDS))
	@$(CHECK_RESULTS) --long

# One lint and one elab target per build (explicit rules: phony targets
# take no pattern rules)
define BUILD_RULES
lint-$(call build_name,$(1)):
	@echo "== lint $(call build_name,$(1))"
	@$$(call FILELIST_CHECK,$(call build_flist,$(1)))
	$$(call LINT_VERILATOR,$(call build_flist,$(1)),$(call build_top,$(1)))
	$$(call LINT_SLANG,$(call build_flist,$(1)),$(call build_top,$(1)))

elab-$(call build_name,$(1)):
	@echo "== elab $(call build_name,$(1))"
	@$$(call FILELIST_CHECK,$(call build_flist,$(1)))
	$$(call ELAB_SYNTH_LINT,$(call build_flist,$(1)),$(call build_top,$(1)))
endef
$(foreach b,$(LINT_BUILDS),$(eval $(call BUILD_RULES,$(b))))

# One run per test id, and test-<id> to run one test and judge it
define TEST_RULES
run-$(1):
	@$$(RUN_TEST) $(1)

test-$(1): run-$(1)
	@$$(CHECK_RESULTS) $(1)
endef
$(foreach t,$(TEST_IDS),$(eval $(call TEST_RULES,$(t))))

# Check the reference model against its independent implementations
run-model:
	@mkdir -p build/tests/model
	@$(PYTHON) -m pytest -q -p no:cacheprovider --junitxml=build/tests/model/results.xml dv/model > build/tests/model/pytest.log 2>&1; \
	  echo "test model: pytest exit $$?"

clean:
	rm -rf build

# Synthesis and equivalence, reports in build/syn/ (not part of CI)
.PHONY: synth equiv $(addprefix synth-,$(SYN_TOPS)) $(addprefix equiv-,$(SYN_TOPS))
synth: $(addprefix synth-,$(SYN_TOPS))
	@$(SYNTH_TABLE)

equiv:
	+@$(EQ_ALL)

# Layout, checks of the routed netlist and gate-level simulation, results in
# build/pnr/, build/syn/equiv-routed/ and build/tests/ (not part of CI)
.PHONY: pnr equiv-routed gate-sim $(addprefix pnr-,$(SYN_TOPS)) $(addprefix equiv-routed-,$(SYN_TOPS))
pnr: pnr-pxt_top

equiv-routed: equiv-routed-pxt_top

# Mutation testing: each row of dv/mutants/mutants.tsv in its own copy under
# build/mutants/, failing unless every row is killed or waived
.PHONY: mutants
mutants:
	@$(PYTHON) dv/mutants/mutants.py run -j $(JOBS) $(if $(MUTANT_BASELINE),--baseline $(MUTANT_BASELINE))

# Formal proofs: every SymbiYosys file in dv/formal/, work folders in
# build/formal/, failing on any failed or undecided proof
.PHONY: formal
formal:
	@$(PYTHON) dv/formal/run_formal.py --jobs 2 --out build/formal

# Targets of the specification measured at full size (not part of CI; CI
# runs a subset of each through the rows fit.accuracy_ci and perm.reorder)
.PHONY: accuracy reorder fit-study
accuracy:
	@$(PYTHON) dv/scripts/fit_accuracy.py --ions 6000

reorder:
	@$(PYTHON) dv/scripts/reorder_target.py --sequences 2000

# Round schemes of the fitter on chains and 2D crystals (float64, two processes)
fit-study:
	@$(PYTHON) dv/scripts/fit_study.py --frames 100 --jobs 2

# State discrimination targets on 60 readout sequences, run on the reference
# model alone (not part of CI; CI runs eight sequences through
# dv/model/test_state_study.py)
.PHONY: state-study
state-study:
	@$(PYTHON) dv/scripts/state_study.py --sequences 60 --out $(or $(PXT_BUILD),build)/state_study

# Width rounds of the micromotion estimator against a least-squares width
# fit, and the alarm on moving and still ions, in float64 on two processes
# (not part of CI; CI runs a subset through dv/model/test_motion_study.py).
# The line is marked recursive so that its progress shows as it runs.
.PHONY: motion-study
motion-study:
	+@$(PYTHON) dv/scripts/motion_study.py --frames 40 --sequences 36 --jobs 2 --out $(or $(PXT_BUILD),build)/motion_study

# Rotating-mode targets on 1,400 synthetic crystal sequences at the track
# table's input, on the reference model in two processes (not part of CI;
# CI runs a subset through dv/model/test_rotate_study.py)
.PHONY: rotate-study
rotate-study:
	+@$(PYTHON) dv/scripts/rotate_study.py --sequences 1000 --jumps 200 --aborts 200 --jobs 2 --out $(or $(PXT_BUILD),build)/rotate_study

# Line and branch coverage of every test row on Verilator, report in
# build/coverage/ (not part of CI). The line is marked recursive so that
# --output-sync does not hold its progress back until the end.
.PHONY: coverage
coverage:
	+@$(PYTHON) dv/scripts/coverage.py -j $(JOBS)
