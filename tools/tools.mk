# Team tool commands

PYTHON    ?= python3
GATESYN   ?= gatesyn
# poppy is called by tools/run_test.py (one run a test, in build/tests/<id>/)

# $(call ELAB_SYNTH_LINT,list,top): the synthesis tool's lint, latches refused
ELAB_SYNTH_LINT = $(GATESYN) lint --top $(2) --rules chip --no-latches \
    $(addprefix --ours ,$(MACRO_FILES)) $(addprefix --blackbox ,$(MACRO_NAMES)) -f $(1)

# Tests: one id a row of dv/units/tests.list and dv/top/tests.list
TEST_IDS      := $(shell $(PYTHON) tools/run_test.py --ids)
CI_TEST_IDS   := $(shell $(PYTHON) tools/run_test.py --ids ci)
LONG_TEST_IDS := $(shell $(PYTHON) tools/run_test.py --ids long)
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
    pxt_matcher:rtl/match pxt_fitter:rtl/fit pxt_perm:rtl/perm pxt_cal_fetch:rtl/ingest \
    pxt_state:rtl/state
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

# pxt_top clears its registers through the reset synchronizer, and the
# check finds no pairing of their states without a reset, so its job holds
# rst_n low for three cycles, one more than the synchronizer's depth.
EQ_RESET_TOPS ?= pxt_top

# $(call EQ_JOB,top,folder[,hints folder]). Unknown values of the reference count as don't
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
    $(if $(filter $(EQ_RESET_TOPS),$(1)),echo "reset: {rst_n: 0}"; echo "reset_cycles: 3";) \
    $(if $(3),echo "hints: ['$(3)']";) \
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
	@$$(call EQ_JOB,$(1),$(SYN_DIR)/equiv/$(1),out/st)
	@echo "checking $(1), up to $(EQ_WALL_S) s"
	@cd $$$$(realpath $(SYN_DIR)/equiv/$(1)) && $(EQCHECK) --config job.yaml > run.log 2>&1; \
	  status=$$$$?; grep -h 'Verdict' run.log || tail -3 run.log; \
	  echo "equivalence $(1): exit $$$$status"; exit $$$$status
endef
$(foreach t,$(SYN_TOPS),$(eval $(call EQ_RULES,$(t))))

# ---------------------------------------------------------------------------
# Place and route (make pnr, make pnr-<top>; not part of CI)

# The stock flow runs on laypnr and starts from the synthesized netlist of
# make synth-<top>, so its own synthesis step is skipped: the netlist and the
# SDC are copied in as the step's results, and -o keeps make from redoing it.
FLOW_HOME   ?= /opt/orfs/flow
LAYPNR      ?= /usr/local/bin/laypnr
PNR_DIR     ?= build/pnr
PNR_CORES   ?= 2
PNR_CONFIG   = $(abspath syn/config.mk)
PNR_TARGET  ?= finish
# PNR_SYNTH=0 reuses the netlist already in $(SYN_DIR)/<top>/
PNR_SYNTH   ?= 1
PNR_TIME    ?= /usr/bin/time -v
pnr_results  = $(abspath $(PNR_DIR)/$(1))/results/asap7/$(1)/base

# $(call PNR_FLOW,top,flow targets)
PNR_FLOW = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(1) WORK_HOME=$(abspath $(PNR_DIR)/$(1)) \
    SYNTH_NETLIST_FILES=$(abspath $(SYN_DIR)/$(1)/$(1).v) \
    OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
    -o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc $(2)

define PNR_RULES
pnr-$(1): $(if $(filter 0,$(PNR_SYNTH)),,synth-$(1))
	@echo "== place and route $(1)"
	@test -f $(SYN_DIR)/$(1)/$(1).v && ! grep -q '^status *failed' $(SYN_DIR)/$(1)/summary.txt || \
	  { echo "pnr $(1): no synthesized netlist in $(SYN_DIR)/$(1)"; exit 1; }
	@rm -rf $(PNR_DIR)/$(1)
	@mkdir -p $(call pnr_results,$(1))
	@cp $(SYN_DIR)/$(1)/$(1).v $(call pnr_results,$(1))/1_2_yosys.v
	@cp syn/layout.sdc $(call pnr_results,$(1))/1_2_yosys.sdc
	@echo "running the flow to $(PNR_TARGET), log in $(PNR_DIR)/$(1)/flow.log"
	@$(PNR_TIME) -o $(PNR_DIR)/$(1)/time.log $$(call PNR_FLOW,$(1),$(PNR_TARGET)) \
	  > $(PNR_DIR)/$(1)/flow.log 2>&1; status=$$$$?; \
	  grep -E 'Elapsed \(wall|Maximum resident' $(PNR_DIR)/$(1)/time.log; \
	  if [ $$$$status -ne 0 ]; then echo "pnr $(1): flow failed, see $(PNR_DIR)/$(1)/flow.log"; \
	    grep -m 5 -E 'ERROR|^Error' $(PNR_DIR)/$(1)/flow.log || tail -5 $(PNR_DIR)/$(1)/flow.log; exit 1; fi
	@$(PYTHON) syn/pnr_report.py $(PNR_DIR)/$(1) $(1) > $(PNR_DIR)/$(1)/summary.txt; \
	  status=$$$$?; cat $(PNR_DIR)/$(1)/summary.txt; exit $$$$status
endef
$(foreach t,$(SYN_TOPS),$(eval $(call PNR_RULES,$(t))))

# Every unit top, one after the other, so that a large check has the
# machine to itself. A unit that fails or ends without an answer fails the
# run, after all have been tried.
EQ_UNITS := $(filter-out pxt_top,$(SYN_TOPS))
EQ_ALL = failed=""; \
  for t in $(EQ_UNITS); do \
    $(MAKE) --no-print-directory equiv-$$t || failed="$$failed $$t"; \
  done; \
  if [ -n "$$failed" ]; then echo "equivalence not proved:$$failed"; exit 1; fi; \
  echo "equivalence proved for all $(words $(EQ_UNITS)) units"

# Routed netlist against the RTL. The router writes one flat netlist, so a
# unit is checked on the layout of its own top (make pnr-<unit>); the
# reference is written from the sources that its synthesis read. The
# synthesis that fed the layout kept no stages, so no hints are given,
# unless EQ_ROUTED_HINTS=1 takes the stages of make equiv-<unit>. Those
# hints are used only when that run wrote the very netlist that was laid out.
EQ_ROUTED_HINTS ?= 0
pnr_netlist = $(call pnr_results,$(1))/6_final.v
eq_routed_hints = $(if $(filter 1,$(EQ_ROUTED_HINTS)),out/st)

define EQ_ROUTED_RULES
equiv-routed-$(1):
	@echo "== equivalence of the routed $(1)"
	@test -f $$(call pnr_netlist,$(1)) || { echo "no routed netlist of $(1): run make pnr-$(1)"; exit 1; }
	@rm -rf $(SYN_DIR)/equiv-routed/$(1)
	@mkdir -p $(SYN_DIR)/equiv-routed/$(1)/out
	@cp $$(call pnr_netlist,$(1)) $(SYN_DIR)/equiv-routed/$(1)/out/$(1).v
	@if [ "$(EQ_ROUTED_HINTS)" = 1 ]; then \
	  cmp -s $(SYN_DIR)/equiv/$(1)/out/$(1).v $(SYN_DIR)/$(1)/$(1).v || \
	    { echo "the netlist of make equiv-$(1) is not the one laid out, so its stages do not apply"; exit 1; }; \
	  cp -r $(SYN_DIR)/equiv/$(1)/out/st $(SYN_DIR)/equiv-routed/$(1)/out/st; \
	  echo "hints: the stages of make equiv-$(1), whose netlist was laid out"; \
	fi
	@$(GATESYN) ref --top $(1) $$(addprefix --lib ,$$(EQ_LIBS)) -o $(SYN_DIR)/equiv-routed/$(1)/out/ref.v \
	  --findings $(SYN_DIR)/equiv-routed/$(1)/out/findings.txt -f $(SYN_DIR)/$(1)/sources.f \
	  > $(SYN_DIR)/equiv-routed/$(1)/ref.log 2>&1 || { echo "reference of $(1) failed"; exit 1; }
	@$$(call EQ_JOB,$(1),$(SYN_DIR)/equiv-routed/$(1),$(eq_routed_hints))
	@echo "checking the routed $(1), up to $(EQ_WALL_S) s"
	@cd $$$$(realpath $(SYN_DIR)/equiv-routed/$(1)) && $(EQCHECK) --config job.yaml > run.log 2>&1; \
	  status=$$$$?; grep -h 'Verdict' run.log || tail -3 run.log; \
	  echo "equivalence of the routed $(1): exit $$$$status"; exit $$$$status
endef
$(foreach t,$(SYN_TOPS),$(eval $(call EQ_ROUTED_RULES,$(t))))

# ---------------------------------------------------------------------------
# Gate-level simulation (make gate-sim; not part of CI)

# The routed netlist by default, GATE_NETLIST=synth for the synthesized one.
# The kit's RVT cell models run without their specify blocks, from unknown
# values, with the macro models of dv/macros. The same test runs on the RTL
# first, to keep the fitter's ion stream for the model of the netlist run.
GATE_NETLIST ?= routed
GATE_DIR     ?= build/gate
GATE_CELLS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
    $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
gate_netlist  = $(if $(filter synth,$(GATE_NETLIST)),$(abspath $(SYN_DIR)/pxt_top/pxt_top.v),$(call pnr_netlist,pxt_top))

# Netlist rows of dv/top/gate.list, in order. Each row is judged as soon as
# it ends, and the last call gives the verdict of the whole run. The loop is
# marked recursive so that --output-sync shows each verdict when it comes,
# which also means that make -n runs it.
GATE_ROWS    ?= gate.top.reset gate.top.linear gate.top.2d gate.top.rotate

gate-sim:
	@echo "== gate-level simulation of the $(GATE_NETLIST) netlist of pxt_top"
	@test -f $(gate_netlist) || { echo "no netlist $(gate_netlist)"; exit 1; }
	@test -n "$(filter %SEQ_RVT_TT_220101.v,$(GATE_CELLS))" || { echo "no ASAP7 cell models in $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@{ echo "$(gate_netlist)"; for f in $(GATE_CELLS); do echo "$$f"; done; \
	   echo "-f dv/macros/macros.f"; } > $(GATE_DIR)/gate.f
	@rm -rf $(GATE_DIR)/ions
	@PXT_ION_RECORD=$(abspath $(GATE_DIR)/ions) $(RUN_TEST) --list dv/top/gate.list gate.rtl
	@$(CHECK_RESULTS) gate.rtl || :
	+@for row in $(GATE_ROWS); do \
	  PXT_ION_REPLAY=$(abspath $(GATE_DIR)/ions) $(RUN_TEST) --list dv/top/gate.list \
	    --flist $(GATE_DIR)/gate.f $$row; \
	  $(CHECK_RESULTS) $$row || :; \
	done
	@$(CHECK_RESULTS) gate.rtl $(GATE_ROWS)
