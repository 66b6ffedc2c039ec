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

# ---------------------------------------------------------------------------
# Synthesis and equivalence (make synth, make equiv; not part of CI)

SYN_DIR       ?= build/syn
SYN_THREADS   ?= 8
SYN_SDC       ?= syn/pxt_top.sdc
SYN_FLIST     ?= rtl/pxt.f
SYN_PLATFORM  ?= $(FLOW_HOME)/platforms/asap7

# Slow corner: RVT standard cells at SS, then the macros of the RAM wrappers.
# The first library sets the time unit (ps), so the macros, in ns, come last.
SYN_LIB_DIR    = $(SYN_PLATFORM)/lib/NLDM
SYN_CELL_LIBS  = $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_, \
    AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
    OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
    SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACRO_LIBS = $(addprefix $(SYN_LIB_DIR)/,$(addsuffix .lib,$(MACRO_NAMES)))
SYN_LEFS       = $(SYN_PLATFORM)/lef/asap7_tech_1x_201209.lef \
    $(SYN_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
    $(addprefix $(SYN_PLATFORM)/lef/,$(addsuffix .lef,$(MACRO_NAMES)))

# Same bar as the platform's layout: the weakest drives congest routing, and
# scan flops and clock gates have no place in this netlist
SYN_DONT_USE  ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Tops and their source folders (pxt_top reads the whole list)
SYN_UNITS := pxt_top: pxt_ingest:rtl/ingest pxt_frame_store:rtl/store \
    pxt_detector:rtl/detect pxt_track:rtl/track pxt_assign:rtl/assign \
    pxt_result:rtl/result pxt_regs:rtl/regs \
    pxt_matcher:rtl/match pxt_fitter:rtl/fit pxt_perm:rtl/perm pxt_cal_fetch:rtl/ingest
SYN_TOPS  := $(foreach u,$(SYN_UNITS),$(firstword $(subst :, ,$(u))))
syn_folder = $(word 2,$(subst :, ,$(filter $(1):%,$(SYN_UNITS))))

# $(call SYNTH,top,out folder[,stages folder])
SYNTH = $(GATESYN) tools/synth.tcl -top $(1) -out $(2) -flist $(SYN_FLIST) \
    -sdc $(SYN_SDC) -threads $(SYN_THREADS) -keep '$(call syn_folder,$(1))' \
    -libs '$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)' -lefs '$(SYN_LEFS)' \
    -dont_use '$(SYN_DONT_USE)' $(if $(3),-stages $(3))

# $(call SYNTH_NOTES,folder): clock verdict and warning count from the log
SYNTH_NOTES = { sed -n \
      -e 's/.*build for speed would have some \([0-9]*\) ps.*/clock           loose, a build for speed would have \1 ps to spare/p' \
      -e 's/.*\[FLOW-042\].*/clock           out of reach (missed by over 15%)/p' $(1)/synth.log; \
    printf 'warnings        %s (see synth.log)\n' $$(grep -c '^Warning' $(1)/synth.log); }

# One run a top. A top that does not build still gets a summary, so that
# the table shows it.
define SYNTH_RULES
synth-$(1):
	@echo "== synth $(1)"
	@mkdir -p $(SYN_DIR)/$(1)
	@rm -f $(SYN_DIR)/$(1)/summary.txt
	@if $$(call SYNTH,$(1),$(SYN_DIR)/$(1)) > $(SYN_DIR)/$(1)/synth.log 2>&1; then \
	  $$(call SYNTH_NOTES,$(SYN_DIR)/$(1)) >> $(SYN_DIR)/$(1)/summary.txt; \
	  cat $(SYN_DIR)/$(1)/summary.txt; \
	else \
	  printf 'top             %s\nstatus          failed (see synth.log)\n' $(1) > $(SYN_DIR)/$(1)/summary.txt; \
	  echo "synth $(1): failed, see $(SYN_DIR)/$(1)/synth.log"; \
	  grep -m 5 'ERROR' $(SYN_DIR)/$(1)/synth.log || tail -5 $(SYN_DIR)/$(1)/synth.log; \
	fi
endef
$(foreach t,$(SYN_TOPS),$(eval $(call SYNTH_RULES,$(t))))

# Table of all summaries, failing if a top did not build
SYNTH_TABLE = printf '%-16s %-9s %8s %10s %8s %8s  %s\n' top status cells area_um2 slack estimate macros \
    > $(SYN_DIR)/summary.txt; \
  for t in $(SYN_TOPS); do \
    awk -v t=$$t '{ k = $$1; $$1 = ""; sub(/^ +/, ""); v[k] = $$0 } \
      END { printf "%-16s %-9s %8s %10s %8s %8s  %s\n", t, v["status"], v["cells"], v["area_um2"], \
        v["slack_ps"], v["estimate_ps"], v["macros"] }' $(SYN_DIR)/$$t/summary.txt >> $(SYN_DIR)/summary.txt; \
  done; \
  cat $(SYN_DIR)/summary.txt; \
  ! grep -q ' failed' $(SYN_DIR)/summary.txt

# Equivalence check. eqcheck refuses inputs in its working folder and paths
# through links, so it runs in the real folder of the job with the inputs in
# out/ below it. Only exit 0 passes; 2 (no answer) can hide a real fault.
EQCHECK      ?= eqcheck
EQ_WALL_S    ?= 1800
EQ_LIBS       = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
EQ_X_KINDS   := x|undriven|full_case|parallel_case
eq_comma     := ,
eq_quoted     = $(subst ' ','$(eq_comma) ',$(foreach f,$(1),'$(f)'))

# $(call EQ_JOB,top,folder). Unknown values of the reference count as don't
# care only where its findings name them.
EQ_JOB = { \
    echo "input_paths:"; \
    echo "  - ['out/ref.v', 'out/ref.v.boxes']"; \
    echo "  - ['out/$(1).v', 'out/ref.v.boxes']"; \
    echo "verilog_design1_top: '$(1)'"; \
    echo "verilog_design2_top: '$(1)'"; \
    echo "liberty_files: [$(call eq_quoted,$(EQ_LIBS))]"; \
    echo "mode: replace"; \
    if grep -qE '^($(EQ_X_KINDS)) ' $(2)/out/findings.txt; then \
      echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
    echo "coarse_cells: true"; \
    echo "clock: ['clk']"; \
    echo "hints: ['out/st']"; \
    echo "budget_wall_s: $(EQ_WALL_S)"; \
    echo "threads: $(SYN_THREADS)"; \
    echo "report_json: 'out/report.json'"; \
    echo "log_file: 'out/check.log'"; \
  } > $(2)/job.yaml

# Synthesis with stages, the reference, the job, the check
define EQ_RULES
equiv-$(1):
	@echo "== equivalence $(1)"
	@rm -rf $(SYN_DIR)/equiv/$(1)
	@mkdir -p $(SYN_DIR)/equiv/$(1)/out
	@$$(call SYNTH,$(1),$(SYN_DIR)/equiv/$(1)/out,$(SYN_DIR)/equiv/$(1)/out/st) \
	  > $(SYN_DIR)/equiv/$(1)/synth.log 2>&1 || { echo "synthesis of $(1) failed"; exit 1; }
	@$(GATESYN) ref --top $(1) $$(addprefix --lib ,$$(EQ_LIBS)) -o $(SYN_DIR)/equiv/$(1)/out/ref.v \
	  --findings $(SYN_DIR)/equiv/$(1)/out/findings.txt -f $(SYN_DIR)/equiv/$(1)/out/sources.f \
	  > $(SYN_DIR)/equiv/$(1)/ref.log 2>&1 || { echo "reference of $(1) failed"; exit 1; }
	@$$(call EQ_JOB,$(1),$(SYN_DIR)/equiv/$(1))
	@echo "checking $(1), up to $(EQ_WALL_S) s"
	@cd $$$$(realpath $(SYN_DIR)/equiv/$(1)) && $(EQCHECK) --config job.yaml > run.log 2>&1; \
	  status=$$$$?; grep -h 'Verdict' run.log || tail -3 run.log; \
	  echo "equivalence $(1): exit $$$$status"; exit $$$$status
endef
$(foreach t,$(SYN_TOPS),$(eval $(call EQ_RULES,$(t))))
