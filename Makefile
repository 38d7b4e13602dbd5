SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

PYTHON ?= python3
TOP := tt_top

# Shipped builds of the top, as name:PARAMETER=value,... with the default first
BUILDS := default:LAYERS=6,SEGS_PER_LINK=64,EVENTS=16 \
          small:LAYERS=4,SEGS_PER_LINK=16,EVENTS=4 \
          large:LAYERS=8,SEGS_PER_LINK=128,EVENTS=32 \
          l4s32e8:LAYERS=4,SEGS_PER_LINK=32,EVENTS=8 \
          l5s32e8:LAYERS=5,SEGS_PER_LINK=32,EVENTS=8 \
          l7s32e8:LAYERS=7,SEGS_PER_LINK=32,EVENTS=8

# SOURCES
# Synthesis reads RTL_LIST alone and takes the macros from their Liberty views.
# The simulation models of the macros are added for every other tool.
RTL_LIST := rtl/tt_default.f
MODEL_LIST := rtl/common/macros/models.f
WAIVERS := rtl/lint_waivers.vlt

# Until the file list exists, the package comes first and every other file in rtl/ follows.
RTL_FILES := $(if $(wildcard $(RTL_LIST)),\
  $(shell sed -e 's|//.*||' -e 's|\#.*||' $(RTL_LIST)),\
  $(wildcard rtl/*_pkg.sv) $(filter-out %_pkg.sv,$(wildcard rtl/*.sv rtl/common/*.sv)))
RTL_ARGS := $(if $(wildcard $(RTL_LIST)),-f $(RTL_LIST),$(RTL_FILES))
MODEL_FILES := $(shell sed -e 's|//.*||' -e 's|\#.*||' $(MODEL_LIST))

# Without the top, each module of rtl/ is checked alone at its default parameters.
HAVE_TOP := $(wildcard rtl/$(TOP).sv)
MODULES := $(basename $(notdir $(filter-out %_pkg.sv,$(filter %.sv,$(RTL_FILES)))))

# Units in the file list that the top does not instantiate yet, checked alone by lint and elab
UNITS := tt_xchg_out tt_xchg_in

# LAYOUT LIST
# Every unit of the block, laid out alone at its own defaults or through its wrapper in syn/units/
# (syn/README.rst, "Layout by unit"). make pnr without PNR_TOP lays out each of them, the largest
# first.
PNR_UNITS := tt_dedup_small tt_zsel_small tt_cfg tt_fit_tables_small tt_finder_small \
  tt_link_input_default tt_xchg_in tt_meb tt_decision_small tt_event_seq tt_xchg_out tt_fit \
  tt_outfmt tt_reset_sync

# SYNTHESIS HIERARCHY
# Units that the synthesis of a shipped build keeps as hierarchy of their own, each repeated unit
# built once. A flat run of the default build needs more than the 24 GB of the machine, and this
# list keeps it near 19 GB (syn/README.rst, "Default build"). SYNTH_KEEP on the command line
# overrides it.
SYNTH_KEEP_default := tt_link_input tt_zsel tt_finder tt_fit tt_dedup tt_fit_tables tt_decision \
  tt_xchg_in tt_xchg_out

comma := ,
build_name = $(word 1,$(subst :, ,$(1)))
build_params = $(subst $(comma), ,$(word 2,$(subst :, ,$(1))))
DEFAULT_BUILD := $(firstword $(BUILDS))

# Commands that lint, test and elab need; the tools include adds its own
REQUIRED_COMMANDS := $(PYTHON) verilator verilator_coverage slang

.PHONY: all lint test elab coverage formal mutants mutants-draw regress model synth pnr clean check-tools

# TIERS
# CI runs the tier ci of the tests, proofs and mutants, and make regress the tier all: every test of
# dv/tests.txt, every proof at its full depth and every mutant row with its proof (README.md, "CI
# and regress"). make test TIER=all runs the whole list alone.
TIER ?= ci

all: lint test elab

# LINT
# lint-module-NAME checks one module alone at its default parameters.
lint-module-%:
	@echo "lint module $*"
	verilator --lint-only --quiet -Wall --top-module $* $(WAIVERS) $(RTL_ARGS) -f $(MODEL_LIST)
	slang -q -Werror --top $* $(RTL_ARGS) -f $(MODEL_LIST)

ifneq ($(HAVE_TOP),)
lint: $(foreach b,$(BUILDS),lint-$(call build_name,$(b))) $(addprefix lint-module-,$(UNITS))

define lint_build
.PHONY: lint-$(call build_name,$(1))
lint-$(call build_name,$(1)):
	@echo "lint $(call build_name,$(1)): $(call build_params,$(1))"
	verilator --lint-only --quiet -Wall --top-module $(TOP) $(addprefix -G,$(call build_params,$(1))) \
	  $(WAIVERS) $(RTL_ARGS) -f $(MODEL_LIST)
	slang -q -Werror --top $(TOP) $(addprefix -G,$(call build_params,$(1))) $(RTL_ARGS) -f $(MODEL_LIST)
endef
$(foreach b,$(BUILDS),$(eval $(call lint_build,$(b))))

else
lint: $(addprefix lint-module-,$(MODULES))
	@test -n "$(MODULES)" || { echo "lint: no RTL found" >&2; exit 1; }
	@echo "lint: rtl/$(TOP).sv is not there yet, so each module was checked alone"
endif

# SIMULATION
# TEST_ARGS passes options to the runner, for example TEST_ARGS='--filter fifo'.
# The suite of the tier runs once with coverage counters, in build/cov (build/cov-all for the tier
# all). make coverage reports from the data of that run when it was the whole tier on the current
# sources, and runs the tier itself otherwise.
test:
	$(PYTHON) dv/gen/test_gen.py
	$(PYTHON) dv/run_tests.py --tier $(TIER) --coverage --prune $(TEST_ARGS)
	$(MAKE) --no-print-directory physics-check

# The figures count the RTL alone, against dv/coverage_exclusions.txt (doc/coverage.rst).
# COVERAGE_ARGS=--no-rerun fails on missing or stale data instead of running the suite, as CI does.
coverage:
	$(PYTHON) dv/coverage_report.py --tier $(TIER) $(COVERAGE_ARGS)

# FORMAL AND MUTANTS
# FORMAL_ARGS and MUTANT_ARGS pass options to the scripts, for example MUTANT_ARGS='-j4 --units fifo,meb'.
formal:
	$(PYTHON) formal/run.py --tier $(TIER) $(FORMAL_ARGS)

mutants:
	$(PYTHON) dv/mutants/run.py --tier $(TIER) $(MUTANT_ARGS)

# The whole regression, run before every change of VERSION: the steps of CI at the tier all, with
# their logs and times in build/regress. It records the mutants' killing tests in
# dv/mutants/kills.tsv, which is committed with the run's figures in README.md.
regress:
	bash .ci/run --tier all

# MUTANT_SEED names a later draw, which removes the rows whose line is gone and adds the missing ones.
mutants-draw:
	@test -n "$(MUTANT_SEED)" || { echo "mutants-draw: set MUTANT_SEED to a name for the draw" >&2; exit 1; }
	$(PYTHON) dv/mutants/draw.py --add --seed $(MUTANT_SEED)

# PORT TRACE
# Runs top-level tests with the port trace on the RTL of a reference commit and on the work tree's
# RTL, and compares the traces (doc/verification.rst, "Port trace"). PORT_TRACE_ARGS passes options
# and test names, for example PORT_TRACE_ARGS='--ref main top_smoke'.
.PHONY: port-trace
port-trace:
	$(PYTHON) dv/port_trace.py $(PORT_TRACE_ARGS)

clean:
	rm -rf build

check-tools:
	@for tool in $(REQUIRED_COMMANDS); do \
	  command -v $$tool >/dev/null || { echo "error: $$tool is not on PATH" >&2; exit 1; }; done

# Synthesis, layout, the second simulator and the elaboration checks
elab: $(addprefix elab-module-,$(UNITS))
include tools/tools.mk

include model/model.mk
include dv/gen/physics.mk
