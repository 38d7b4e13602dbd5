SIM_ALT := poppy sim -f {files} --top {top} --seed {seed} --timescale 1ns/1ps
SIM_ALT_FAILURE := ^(ERROR|FATAL):

ELAB_CHECKS := --rules chip --no-latches
ELAB_TRUSTED := $(foreach f,$(MODEL_FILES),--ours $(f))
# Any warning or error of the elaboration is a finding.
ELAB_FINDING := ^(Warning|ERROR)

REQUIRED_COMMANDS += gatesyn

.PHONY: sim-alt tool-versions

# ELABORATION
# elab-module-NAME checks one module alone at its default parameters.
elab-module-%:
	@mkdir -p build/elab
	@echo "elab module $*"
	gatesyn lint --top $* $(ELAB_CHECKS) $(ELAB_TRUSTED) $(RTL_ARGS) 2>&1 | tee build/elab/$*.log
	@if grep -qE '$(ELAB_FINDING)' build/elab/$*.log; then \
	  echo "elab: findings in build/elab/$*.log" >&2; exit 1; fi

ifneq ($(HAVE_TOP),)
elab:
	@mkdir -p build/elab
	@echo "elab $(TOP): $(call build_params,$(DEFAULT_BUILD))"
	gatesyn lint --top $(TOP) $(addprefix -G,$(call build_params,$(DEFAULT_BUILD))) $(ELAB_CHECKS) \
	  $(ELAB_TRUSTED) $(RTL_ARGS) 2>&1 | tee build/elab/$(TOP).log
	@if grep -qE '$(ELAB_FINDING)' build/elab/$(TOP).log; then \
	  echo "elab: findings in build/elab/$(TOP).log" >&2; exit 1; fi

else
elab: $(addprefix elab-module-,$(MODULES))
	@test -n "$(MODULES)" || { echo "elab: no RTL found" >&2; exit 1; }
	@echo "elab: rtl/$(TOP).sv is not there yet, so each module was checked alone"
endif

# SECOND SIMULATOR
# Runs every test of dv/tests.txt once more, without coverage.
sim-alt:
	$(PYTHON) dv/run_tests.py --sim-command '$(SIM_ALT)' --failure-pattern '$(SIM_ALT_FAILURE)' \
	  $(TEST_ARGS)

# SYNTHESIS AND LAYOUT
# FLOW_DIR holds every synthesis, layout and gate-level run; give it on the command line to keep
# them out of the work tree.
FLOW_DIR ?= build
FLOW_ROOT := $(abspath $(FLOW_DIR))
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
NUM_CORES ?= $(shell nproc)

# Standard cells of one corner (SS or FF), RVT as in the platform's own default
asap7_cells = $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_$(1)_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_$(1)_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_$(1)_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_$(1)_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_$(1)_nldm_211120.lib.gz

# Every macro that tt_ram_sp can choose has a simulation model in MODEL_FILES.
MACROS := $(filter-out tt_%,$(basename $(notdir $(MODEL_FILES))))
MACRO_LIBS := $(foreach m,$(MACROS),$(ASAP7_LIB_DIR)/$(m).lib)

# The macros' Liberty goes last because the first library sets the time unit.
SYNTH_LIBS := $(call asap7_cells,SS) $(MACRO_LIBS)
SYNTH_SDC := syn/constraints.sdc
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
# Same limit as the layout flow, which refuses larger arrays that are not macros
SYNTH_MEMORY_MAX_BITS ?= 4096

GATESYN := gatesyn
LAYPNR := $(shell command -v laypnr)
POPPY := poppy
EQCHECK := eqcheck

build_by_name = $(filter $(1):%,$(BUILDS))
synth_dir = $(FLOW_ROOT)/synth/$(1)

.PHONY: synth synth-run synth-paths pnr hold-paths equiv gls

# SYNTHESIS
# synth-NAME synthesizes one shipped build at the slow corner; synth is the default build.
synth: synth-$(call build_name,$(DEFAULT_BUILD))

# synth-unit-MODULE synthesizes one unit alone at its default parameters. A unit laid out at other
# parameters (a smaller build, or the default build's port count) has a wrapper in syn/units/
# that sets them, and MODULE is then the wrapper's name.
UNIT_WRAPPERS := $(wildcard syn/units/*.sv)
unit_wrapper = $(filter syn/units/$(1).sv,$(UNIT_WRAPPERS))

synth-unit-%:
	$(MAKE) --no-print-directory synth-run SYNTH_RUN=unit-$* SYNTH_RUN_TOP=$* SYNTH_RUN_PARAMS= \
	  SYNTH_RUN_EXTRA="$(call unit_wrapper,$*)"

synth-%:
	@test -n "$(call build_by_name,$*)" || { echo "synth: no build named $*" >&2; exit 1; }
	$(MAKE) --no-print-directory synth-run SYNTH_RUN=$* SYNTH_RUN_TOP=$(TOP) \
	  SYNTH_RUN_PARAMS="$(call build_params,$(call build_by_name,$*))" SYNTH_SUMMARY_ARGS=--require-slack \
	  SYNTH_KEEP="$(if $(filter command line environment,$(origin SYNTH_KEEP)),$(SYNTH_KEEP),$(SYNTH_KEEP_$*))"

# The file list of a run is the RTL list with the wrapper of a reduced unit, if any, at the end.
synth-run:
	rm -rf $(call synth_dir,$(SYNTH_RUN))
	mkdir -p $(call synth_dir,$(SYNTH_RUN))
	@echo "synth $(SYNTH_RUN_TOP): $(or $(SYNTH_RUN_PARAMS),default parameters)"
	{ cat $(RTL_LIST); for f in $(SYNTH_RUN_EXTRA); do echo "$$f"; done; } \
	  > $(call synth_dir,$(SYNTH_RUN))/files.f
	SYNTH_TOP=$(SYNTH_RUN_TOP) SYNTH_OUT_DIR=$(call synth_dir,$(SYNTH_RUN)) \
	  SYNTH_FILE_LIST=$(call synth_dir,$(SYNTH_RUN))/files.f \
	  SYNTH_SDC=$(SYNTH_SDC) SYNTH_PARAMS="$(SYNTH_RUN_PARAMS)" \
	  SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	  SYNTH_TIE_HIGH="TIEHIx1_ASAP7_75t_R H" SYNTH_TIE_LOW="TIELOx1_ASAP7_75t_R L" \
	  SYNTH_MEMORY_MAX_BITS=$(SYNTH_MEMORY_MAX_BITS) SYNTH_THREADS=$(NUM_CORES) SYNTH_KEEP="$(SYNTH_KEEP)" \
	  $(GATESYN) tools/synth.tcl 2>&1 | tee $(call synth_dir,$(SYNTH_RUN))/synth.log
	$(PYTHON) tools/synth_summary.py --macros "$(MACROS)" $(SYNTH_SUMMARY_ARGS) $(call synth_dir,$(SYNTH_RUN))

# synth-paths times the netlist of one synthesis run again and reports its worst paths into the
# pins PATHS_TO, for a path that the reports of the run do not list.
PATHS_TO ?= *
PATHS_COUNT ?= 3

synth-paths:
	@test -f $(call synth_dir,$(SYNTH_RUN))/$(SYNTH_RUN_TOP).v || \
	  { echo "synth-paths: no netlist for $(SYNTH_RUN), run its synthesis" >&2; exit 1; }
	SYNTH_TOP=$(SYNTH_RUN_TOP) SYNTH_NETLIST=$(call synth_dir,$(SYNTH_RUN))/$(SYNTH_RUN_TOP).v \
	  SYNTH_SDC=$(SYNTH_SDC) SYNTH_LIBS="$(SYNTH_LIBS)" PATHS_TO='$(PATHS_TO)' PATHS_COUNT=$(PATHS_COUNT) \
	  $(GATESYN) tools/synth_paths.tcl 2>&1 | tee $(call synth_dir,$(SYNTH_RUN))/paths_to.rpt
	@grep -q 'slack' $(call synth_dir,$(SYNTH_RUN))/paths_to.rpt || \
	  { echo "synth-paths: no path reported" >&2; exit 1; }

# LAYOUT
# Layout takes one unit alone at its default parameters (PNR_TOP), a reduced unit by the name of its
# wrapper in syn/units/, or the top with a shipped build (PNR_TOP=tt_top PNR_BUILD=NAME), from the
# same config and constraints. Without PNR_TOP, pnr lays out every unit of PNR_UNITS.
PNR_TOP ?=
PNR_BUILD ?= small
PNR_RUN := $(if $(filter $(TOP),$(PNR_TOP)),$(PNR_BUILD),unit-$(PNR_TOP))
PNR_PARAMS := $(if $(filter $(TOP),$(PNR_TOP)),$(call build_params,$(call build_by_name,$(PNR_BUILD))))
PNR_DIR := $(FLOW_ROOT)/pnr/$(PNR_RUN)
PNR_RESULTS := $(PNR_DIR)/results/asap7/$(PNR_TOP)/base
PNR_NETLIST := $(call synth_dir,$(PNR_RUN))/$(PNR_TOP).v
FLOW_MAKE := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR) TT_TOP=$(PNR_TOP) \
  TT_NETLIST=$(PNR_NETLIST) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(NUM_CORES)

# PNR_JOBS layouts run at once, each on its share of NUM_CORES, with its log in build/pnr-all. A
# unit that fails does not stop the others, and the target fails when any unit failed.
PNR_JOBS ?= 2
PNR_ALL_DIR := $(FLOW_ROOT)/pnr-all
PNR_UNIT_CORES := $(shell n=$$(( $(NUM_CORES) / $(PNR_JOBS) )); echo $$(( n > 0 ? n : 1 )))

ifeq ($(PNR_TOP),)
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	rm -rf $(PNR_ALL_DIR)
	mkdir -p $(PNR_ALL_DIR)
	@echo "pnr: $(words $(PNR_UNITS)) units, $(PNR_JOBS) at a time on $(PNR_UNIT_CORES) cores each"
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS)) || true
	$(PYTHON) tools/pnr_summary.py --flow-dir $(FLOW_ROOT) --units "$(PNR_UNITS)" \
	  | tee $(PNR_ALL_DIR)/summary.txt

pnr-unit-%:
	@echo "pnr $*: started, log in $(PNR_ALL_DIR)/$*.log"
	@start=$$(date +%s); \
	  if $(MAKE) --no-print-directory -j 1 pnr PNR_TOP=$* NUM_CORES=$(PNR_UNIT_CORES) \
	    > $(PNR_ALL_DIR)/$*.log 2>&1; then result=pass; else result=fail; fi; \
	  echo "$$result $$(($$(date +%s) - start))" > $(PNR_ALL_DIR)/$*.result; \
	  echo "pnr $*: $$result"; test $$result = pass
else
pnr: synth-$(PNR_RUN)
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)
	cd $(PNR_DIR) && $(FLOW_MAKE) finish 2>&1 | tee $(PNR_DIR)/flow.log
	cd $(PNR_DIR) && $(FLOW_MAKE) SIGNOFF_DIR=$(PNR_DIR)/signoff RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl \
	  RUN_LOG_NAME_STEM=signoff run 2>&1 | tee $(PNR_DIR)/signoff.log
	@cat $(PNR_DIR)/signoff/signoff.rpt
	@grep -qx 'result pass' $(PNR_DIR)/signoff/signoff.rpt || { echo "pnr: sign-off checks failed" >&2; exit 1; }
	$(MAKE) --no-print-directory equiv
endif

# hold-paths groups the ends below the hold margin by start and end, on a saved step of the last
# pnr (HOLD_STEP, by default the clock tree).
HOLD_STEP ?= 4_cts

hold-paths:
	@test -n "$(PNR_TOP)" || { echo "hold-paths: set PNR_TOP to the unit of the layout" >&2; exit 1; }
	@test -f $(PNR_RESULTS)/$(HOLD_STEP).odb || { echo "hold-paths: no $(HOLD_STEP).odb, run make pnr" >&2; exit 1; }
	cd $(PNR_DIR) && HOLD_STEP=$(HOLD_STEP) HOLD_DIR=$(PNR_DIR)/hold $(FLOW_MAKE) \
	  RUN_SCRIPT=$(CURDIR)/syn/hold_paths.tcl RUN_LOG_NAME_STEM=hold_paths run 2>&1 | tee $(PNR_DIR)/hold_paths.log
	@cat $(PNR_DIR)/hold/hold_paths.rpt

# EQUIVALENCE
# The routed netlist is proved against a flat reference written from the RTL of the same build.
EQ_DIR := $(PNR_DIR)/equiv
EQ_JOB := $(EQ_DIR)/job.yaml
EQ_BUDGET_S ?= 1800
# Where the reference holds an x (a read past the end of an array, say), the netlist may give any
# value there, which is what synthesis is allowed to do.
EQ_X_FINDINGS := ^(x|undriven|full_case|parallel_case)\b
empty :=
space := $(empty) $(empty)

equiv:
	@test -n "$(PNR_TOP)" || { echo "equiv: set PNR_TOP to the unit of the layout" >&2; exit 1; }
	@test -f $(PNR_RESULTS)/6_final.v || { echo "equiv: no routed netlist, run make pnr" >&2; exit 1; }
	rm -rf $(EQ_DIR)
	mkdir -p $(EQ_DIR)/in
	$(GATESYN) ref --top $(PNR_TOP) $(addprefix -G,$(PNR_PARAMS)) \
	  $(addprefix --lib ,$(SYNTH_LIBS)) -o $(EQ_DIR)/in/ref.v --findings $(EQ_DIR)/in/ref.findings \
	  -f $(RTL_LIST) $(call unit_wrapper,$(PNR_TOP)) 2>&1 | tee $(EQ_DIR)/ref.log
	cp $(PNR_RESULTS)/6_final.v $(EQ_DIR)/in/routed.v
	cp -r $(call synth_dir,$(PNR_RUN))/stages $(EQ_DIR)/in/stages
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(PNR_TOP)'"; \
	  echo "verilog_design2_top: '$(PNR_TOP)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma) ,$(foreach f,$(SYNTH_LIBS),'$(f)'))]"; \
	  echo "mode: replace"; \
	  if grep -qE '$(EQ_X_FINDINGS)' $(EQ_DIR)/in/ref.findings; then echo "golden_x: dont_care"; \
	  else echo "golden_x: free"; fi; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	  echo "report_json: eqcheck.json"; } > $(EQ_JOB)
	cd $(EQ_DIR) && $(EQCHECK) --config job.yaml 2>&1 | tee eqcheck.log

# GATE LEVEL
# The synthesized top of GLS_BUILD runs from X with the cell models and no timing. The reset check
# of dv/gls runs first, then the smoke test of the top-level testbench with its model and
# scoreboard. gls-sim reruns both on the netlist of the last synthesis.
GLS_BUILD ?= small
GLS_DIR := $(FLOW_ROOT)/gls/$(GLS_BUILD)
GLS_PARAMS = $(call build_params,$(call build_by_name,$(GLS_BUILD)))
GLS_CELLS := $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v) $(PLATFORM_DIR)/verilog/stdcell/empty.v
GLS_SMOKE_ARGS ?= +test=smoke +seed=oak
GLS_SIM = $(POPPY) sim -nospecify --timescale 1ns/1ps $(addprefix -G,$(GLS_PARAMS)) \
  $(addprefix -v ,$(GLS_CELLS)) $(addprefix $(CURDIR)/,$(MODEL_FILES)) \
  $(call synth_dir,$(GLS_BUILD))/$(TOP).v

# gls_check,LOG: a pass line and no error line
gls_check = grep -q 'TEST PASSED' $(1) || { echo "gls: no TEST PASSED in $(1)" >&2; exit 1; }; \
  if grep -qE '$(SIM_ALT_FAILURE)' $(1); then echo "gls: errors in $(1)" >&2; exit 1; fi

.PHONY: gls-sim

gls: synth-$(GLS_BUILD)
	$(MAKE) --no-print-directory gls-sim

gls-sim:
	@test -f $(call synth_dir,$(GLS_BUILD))/$(TOP).v || { echo "gls: no netlist, run make gls" >&2; exit 1; }
	rm -rf $(GLS_DIR)
	mkdir -p $(GLS_DIR)
	start=$$(date +%s); cd $(GLS_DIR) && $(GLS_SIM) --top tb_gls $(CURDIR)/dv/gls/tb_gls.sv 2>&1 \
	  | tee $(GLS_DIR)/reset.log; echo "gls reset check: $$(($$(date +%s) - start)) s"
	@$(call gls_check,$(GLS_DIR)/reset.log)
	start=$$(date +%s); cd $(GLS_DIR) && $(GLS_SIM) --top tb_top +define+TT_GATE_LEVEL \
	  -F $(CURDIR)/dv/gls/smoke.f $(GLS_SMOKE_ARGS) 2>&1 | tee $(GLS_DIR)/smoke.log; \
	  echo "gls smoke test: $$(($$(date +%s) - start)) s"
	@$(call gls_check,$(GLS_DIR)/smoke.log)

tool-versions:
	@for tool in gatesyn laypnr poppy eqcheck verilator slang yosys sby; do \
	  printf '%-10s %s\n' "$$tool" "$$($$tool --version 2>&1 | head -n 1)"; done
	@printf '%-10s %s\n' verible "$$(verible-verilog-format --version 2>&1 | head -n 1)"
