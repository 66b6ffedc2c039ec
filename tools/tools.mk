# Team tool commands

PYTHON    ?= python3
GATESYN   ?= gatesyn
# poppy is called by tools/run_test.py (one run a test, in build/tests/<id>/)

# $(call ELAB_SYNTH_LINT,list,top): the synthesis tool's lint, latches refused
ELAB_SYNTH_LINT = $(GATESYN) lint --top $(2) --rules chip --no-latches \
    $(addprefix --ours ,$(MACRO_FILES)) $(addprefix --blackbox ,$(MACRO_NAMES)) -f $(1)

# Tests: one id a row of dv/units/tests.list and dv/top/tests.list
TEST_IDS      := $(shell $(PYTHON) tools/run_test.py --ids)
RUN_TEST       = $(PYTHON) tools/run_test.py
CHECK_RESULTS  = $(PYTHON) dv/check_results.py

# Versions, for logs and CI
TOOL_VERSIONS = $(VERILATOR) --version && $(SLANG) --version && poppy --version && \
    $(GATESYN) --version >/dev/null 2>&1 && $(GATESYN) --version 2>&1 | head -1 && cocotb-config --version | sed 's/^/cocotb /' && \
    $(PYTHON) --version
