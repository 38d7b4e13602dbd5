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
synth pnr:
	@echo "make $@: not implemented" >&2
	@exit 1

tool-versions:
	@for tool in gatesyn laypnr poppy eqcheck verilator slang yosys sby; do \
	  printf '%-10s %s\n' "$$tool" "$$($$tool --version 2>&1 | head -n 1)"; done
	@printf '%-10s %s\n' verible "$$(verible-verilog-format --version 2>&1 | head -n 1)"
