# ============================================================================
# Makefile : lint, tests, elaboration, synthesis and layout of Hongshui-ME
# ============================================================================

SHELL         := bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := ci

include tools/tools.mk

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
TOP        := hsm_top
BUILD      := build
PYTHON     ?= python3
JOBS       ?= $(shell nproc)

RTL_LIST   := rtl/hsm.f
CHK_LIST   := rtl/hsm_chk.f
MACRO_LIST := rtl/hsm_macros.f

MACRO_MODELS  := $(shell sed -e 's@//.*@@' -e '/^[[:space:]]*$$/d' $(MACRO_LIST) 2>/dev/null)
MACRO_MODULES := $(basename $(notdir $(MACRO_MODELS)))

# Build sizes as top parameters
PARAMS_full :=
PARAMS_pnr  := NUM_LANES=1 LANE_INSTRUMENTS=64 LANE_SLOTS=4096
BUILDS      := full pnr

SDC         := syn/hsm.sdc
PNR_CONFIG  := syn/config.mk

# Model checks, where the models exist
-include model/model.mk

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_ROWS  := $(shell tail -n +2 $(MUTANT_TABLE) 2>/dev/null | grep -c . || true)

.PHONY: ci check-tools versions lint elab test test-long mutants synth pnr clean \
        $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

# ----------------------------------------------------------------------------
# Continuous integration
# ----------------------------------------------------------------------------
# Every step runs even after a failure, and the test summary closes the log.
CI_STEPS := check-tools lint elab test $(if $(filter-out 0,$(MUTANT_ROWS)),mutants)

ci:
	@status=0; rm -f $(BUILD)/test/summary.txt; \
	for step in $(CI_STEPS); do \
	  echo "=== make $$step"; \
	  $(MAKE) -k --no-print-directory $$step || { echo "=== make $$step failed"; status=1; }; \
	done; \
	echo "=== test summary"; \
	cat $(BUILD)/test/summary.txt || status=1; \
	exit $$status

check-tools:
	@for command in verilator slang $(TOOL_COMMANDS); do \
	  command -v $$command > /dev/null || { echo "$$command is not on PATH"; exit 1; }; \
	done

versions:
	@verilator --version; slang --version; $(TOOL_VERSIONS)

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# Each build is linted with the macro models and the bound checkers, so the
# binds and checker ports are checked too. Waivers live in lint/.
LINT_FILES := -f $(MACRO_LIST) -f $(RTL_LIST) -f $(CHK_LIST)

lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	verilator --lint-only -Wall --timing --top-module $(TOP) \
	  $(addprefix -G,$(PARAMS_$*)) lint/verilator.vlt $(LINT_FILES)

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	slang --quiet --top $(TOP) $(addprefix -G ,$(PARAMS_$*)) \
	  -f lint/slang.f $(LINT_FILES)

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
elab:
	$(call ELAB_CMD,$(TOP),$(RTL_LIST),$(MACRO_MODELS),$(MACRO_MODULES))

# ----------------------------------------------------------------------------
# Simulation tests
# ----------------------------------------------------------------------------
# make test T=name runs one test, T takes globs separated by commas.
test:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) $(if $(T),--filter '$(T)')

# Long random runs, outside CI
test-long:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --tests dv/tests/long.list $(if $(T),--filter '$(T)')

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) $(if $(M),--filter '$(M)')

# ----------------------------------------------------------------------------
# Synthesis and layout
# ----------------------------------------------------------------------------
synth:
	rm -rf $(BUILD)/synth && mkdir -p $(BUILD)/synth
	$(call SYNTH_CMD,$(TOP),$(RTL_LIST),$(PARAMS_full),$(MACRO_MODULES),$(SDC),$(BUILD)/synth)
	cat $(BUILD)/synth/results.txt

pnr:
	rm -rf $(BUILD)/pnr && mkdir -p $(BUILD)/pnr/synth
	$(call SYNTH_CMD,$(TOP),$(RTL_LIST),$(PARAMS_pnr),$(MACRO_MODULES),$(SDC),$(BUILD)/pnr/synth)
	$(call PNR_CMD,$(PNR_CONFIG),$(BUILD)/pnr)

clean:
	rm -rf $(BUILD)
