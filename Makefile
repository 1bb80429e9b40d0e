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

# Layouts, one row each (name, top, parameters, reason)
PNR_CONFIG   := syn/config.mk
PNR_TABLE    := syn/layouts.tsv
PNR_LIST     := rtl/pnr/pnr.f
PNR_LAYOUTS  := $(shell tail -n +2 $(PNR_TABLE) 2>/dev/null | cut -f1)
PNR_WRAPPERS := $(basename $(notdir $(filter rtl/pnr/%,$(shell sed -e 's@//.*@@' $(PNR_LIST) 2>/dev/null))))

# Model checks, where the models exist
-include model/model.mk

.PHONY: ci check-tools versions lint elab test test-long coverage formal mutants synth pnr-synth pnr clean \
        $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

# ----------------------------------------------------------------------------
# Continuous integration
# ----------------------------------------------------------------------------
# Every step runs even after a failure. The tools are checked first, then
# the other steps run side by side, each with its log in build/ci/. The
# simulations and coverage builds of all steps share CI_SLOTS places, and
# the proofs run beside them on three of every eight jobs. The step times, the
# test summary and one line of step results close the log.
#
# The proofs run at normal priority, and so do the mutants, whose
# equivalence proofs have a time limit of their own. Coverage runs at nice 3
# and the tests at nice 5, so that their load cannot push a proof past its
# limit. Every step, proof and simulation is a session of its own, and its
# scheduling group takes its nice value, because with autogroups on a nice
# value alone only counts inside its group. Before that the merger proof
# got a tenth of a core and ran past FORMAL_TIMEOUT.
ci_share = $(shell echo $$(( $(JOBS) * $(1) / 8 > 0 ? $(JOBS) * $(1) / 8 : 1 )))
CI_SLOTS := $(call ci_share,6)

# Each step as name:jobs:nice
CI_STEPS := lint:2 \
            elab \
            formal:$(call ci_share,3):0 \
            coverage:$(JOBS):3 \
            test:$(JOBS):5 \
            mutants:$(JOBS):0

ci:
	@SIM_THREADS=1 $(PYTHON) dv/run_ci.py --build $(BUILD) --make $(MAKE) --slots $(CI_SLOTS) \
	  check-tools $(CI_STEPS)

check-tools:
	@for command in verilator verilator_coverage slang eqy yosys sby $(TOOL_COMMANDS); do \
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

LINT_TARGETS := $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) \
                $(addprefix lint-pnr-,$(PNR_WRAPPERS))

lint:
	@$(MAKE) --no-print-directory -k -j$(JOBS) -Otarget $(LINT_TARGETS)

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	verilator --lint-only -Wall --timing --top-module $(TOP) \
	  $(addprefix -G,$(PARAMS_$*)) lint/verilator.vlt $(LINT_FILES)

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	slang --quiet --top $(TOP) $(addprefix -G ,$(PARAMS_$*)) \
	  -f lint/slang.f $(LINT_FILES)

# Layout wrappers, each as the top over the whole design
.PHONY: $(addprefix lint-pnr-,$(PNR_WRAPPERS))
$(addprefix lint-pnr-,$(PNR_WRAPPERS)): lint-pnr-%:
	verilator --lint-only -Wall --timing --top-module $* lint/verilator.vlt lint/verilator_pnr.vlt \
	  -f $(MACRO_LIST) -f $(PNR_LIST) -f $(CHK_LIST)
	slang --quiet --top $* -f lint/slang.f -f $(MACRO_LIST) -f $(PNR_LIST) -f $(CHK_LIST)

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
	$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS) $(if $(T),--filter '$(T)')

# Long random runs, outside CI
test-long:
	$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --tests dv/tests/long.list $(if $(T),--filter '$(T)')

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# The tests of make test run again under Verilator, with line, branch and
# covergroup coverage. One build serves every test of a file list and top,
# and at most two builds run at once because each can take several GB. The
# tests of a build start as soon as it ends, so the unit benches run while
# the top-level build compiles. The full-size, four-lane and figure builds
# are left out, by list or by top, and so are the two-engine pair builds,
# whose mirror units the mirror and digest benches cover
# (doc/verification.rst, Coverage). The report also gives the files of
# implied spread matching one by one.
COV_DIR        := $(BUILD)/coverage
COV_LISTS      := dv/tests/tests.list $(sort $(wildcard dv/unit/*/tests.list))
COV_SKIP       := dv/tests/hsm_tb_full.f dv/tests/hsm_tb_figures.f dv/tests/hsm_tb_l4.f \
                  dv/tests/hsm_tb_pair.f dv/tests/hsm_tb_pair_l4.f
COV_SKIP_TOPS  := tb_lane_full
COV_FILES      := 'rtl/lane/hsm_implied*.sv' 'rtl/lane/hsm_sweep*.sv' 'rtl/lane/hsm_matcher*.sv' \
                  rtl/lane/hsm_cancel.sv 'rtl/router/hsm_router*.sv' rtl/csr/hsm_csr_tables.sv \
                  rtl/merger/hsm_out_merger.sv
COV_TABLE      := $(shell sed -e 's/\#.*//' $(COV_LISTS) | awk 'NF >= 4 {print $$1 ":" $$2 ":" $$3}')
COV_KEPT       := $(foreach row,$(COV_TABLE),$(if $(filter $(COV_SKIP) $(COV_SKIP_TOPS),$(wordlist 2,3,$(subst :, ,$(row)))),,$(row)))
COV_TESTS      := $(foreach row,$(COV_KEPT),$(word 1,$(subst :, ,$(row))))
COV_COMMA      := ,
COV_SPACE      := $(subst x, ,x)
COV_FILTER     := $(subst $(COV_SPACE),$(COV_COMMA),$(strip $(COV_TESTS)))
COV_BUILDS     := $(sort $(foreach row,$(COV_KEPT),$(word 2,$(subst :, ,$(row))):$(word 3,$(subst :, ,$(row)))))
COV_BUILD_JOBS := $(shell echo $$(( $(JOBS) > 3 ? $(JOBS) / 2 : 1 )))
COV_OPTIONS    := --binary --timing --assert --coverage-line --coverage-user \
                  -Wno-fatal -Wno-lint -Wno-style -j $(COV_BUILD_JOBS) dv/coverage/coverage.vlt

# Longest builds first, named as <file list>-<top>
COV_FIRST := hsm_tb-hsm_tb_top tb_lane-tb_lane tb_lane-tb_lane_small tb_lane-tb_lane_layout

# The compiler takes most of the time. The unit benches build without
# optimization, because their runs are short and one inlined test task
# of the lane bench becomes a single function of 170,000 lines. The
# Verilator runtime files are the same in every build, so they go through
# ccache where it is installed.
COV_CCACHE  := $(if $(shell command -v ccache),OBJCACHE=ccache)
cov_compile = -MAKEFLAGS 'OPT_FAST=$(if $(filter hsm_tb%,$(1)),-O1,-O0) OPT_SLOW=-O0 OPT_GLOBAL=-O1 $(COV_CCACHE)'

# Verilator takes a parameter as -GNAME=VALUE, so each list is copied with
# that spelling. The random-start list adds options of the simulator to
# hsm_tb.f, and its test runs on the hsm_tb.f build with Verilator's random
# initial values instead.
COV_ALIAS_hsm_tb_random_start := hsm_tb

cov_list   = $(word 1,$(subst :, ,$(1)))
cov_top    = $(word 2,$(subst :, ,$(1)))
cov_name   = $(basename $(notdir $(call cov_list,$(1))))
cov_binary = $(COV_DIR)/obj/$(call cov_name,$(1))-$(call cov_top,$(1))/V$(call cov_top,$(1))
COV_OWN_BUILDS := $(foreach build,$(COV_BUILDS),$(if $(COV_ALIAS_$(call cov_name,$(build))),,$(build)))
COV_BINARIES   := $(foreach build,$(COV_OWN_BUILDS),$(call cov_binary,$(build)))
COV_ALIASES    := $(foreach build,$(COV_BUILDS),$(if $(COV_ALIAS_$(call cov_name,$(build))),\
  --build-alias $(call cov_list,$(build))=$(dir $(call cov_list,$(build)))$(COV_ALIAS_$(call cov_name,$(build))).f))

# Each run finds its build by list and top, and leaves coverage.dat in its
# own folder.
COV_RUN := $(abspath $(COV_DIR))/obj/$$(basename {build} .f)-{top}/V{top} \
  +verilator+seed+{seed} +verilator+error+limit+1000 \
  $$(case {list} in *_random_start.f) echo +verilator+rand+reset+2;; esac) {plusargs}
COV_BUILD := $(MAKE) --no-print-directory BUILD=$(BUILD) JOBS=$(JOBS) \
  $(COV_DIR)/obj/$$(basename {build} .f)-{top}/V{top}

.PHONY: coverage coverage-build FORCE
coverage:
	rm -rf $(COV_DIR)/test $(COV_DIR)/coverage.dat && mkdir -p $(COV_DIR)
	@status=0; \
	SIM_RUN='$(COV_RUN)' SIM_BUILD=true SIM_FAIL_PATTERN='%(Error|Fatal)' \
	  $(PYTHON) dv/run_tests.py --build $(COV_DIR) --run coverage --jobs $(JOBS) --filter '$(COV_FILTER)' \
	  --build-command '$(COV_BUILD)' --build-jobs 2 --build-first '$(subst $(COV_SPACE),$(COV_COMMA),$(COV_FIRST))' \
	  $(COV_ALIASES) > $(COV_DIR)/tests.log || status=1; \
	grep -Ev '^PASS ' $(COV_DIR)/tests.log || true; \
	verilator_coverage --write $(COV_DIR)/coverage.dat $(COV_DIR)/test/*/coverage.dat || status=1; \
	verilator_coverage --write-info $(COV_DIR)/coverage.info $(COV_DIR)/coverage.dat || status=1; \
	$(PYTHON) dv/coverage/report.py $(COV_DIR)/coverage.dat --runs $(COV_DIR)/test \
	  --exclusions dv/coverage/exclusions.txt --cover-points dv/coverage/cover_points.txt \
	  --missed $(COV_DIR)/missed.txt --files $(COV_FILES) || status=1; \
	exit $$status

coverage-build:
	$(MAKE) --no-print-directory -j 2 $(COV_BINARIES)

define COV_BUILD_RULE
$(call cov_binary,$(1)): FORCE
	mkdir -p $$(@D)
	sed -E 's/^-G[[:space:]]+/-G/' $(call cov_list,$(1)) > $$(@D)/files.f
	verilator $(COV_OPTIONS) $(call cov_compile,$(call cov_name,$(1))) \
	  --top-module $(call cov_top,$(1)) -f $$(@D)/files.f \
	  -Mdir $$(@D) > $$(@D)/build.log 2>&1 || { tail -n 20 $$(@D)/build.log; exit 1; }
endef
$(foreach build,$(COV_OWN_BUILDS),$(eval $(call COV_BUILD_RULE,$(build))))

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
# Every dv/formal/*/*.sby runs into build/formal/<name>/. make formal P=name
# runs one proof, P takes globs separated by commas.
FORMAL_TIMEOUT ?= 1200
FORMAL_FIRST   := merger,seq_bound

formal:
	$(PYTHON) dv/formal/run.py --build $(BUILD) --jobs $(JOBS) --timeout $(FORMAL_TIMEOUT) \
	  --first '$(FORMAL_FIRST)' $(if $(P),--filter '$(P)')

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
# make mutants M=name runs the rows whose id or unit matches, M takes globs
# separated by commas. A filter that matches no row fails.
mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) $(if $(M),--filter '$(M)')

# ----------------------------------------------------------------------------
# Synthesis and layout
# ----------------------------------------------------------------------------
# The full size is built one unit at a time at its default (full-size)
# parameters, because the whole engine does not fit the memory of one run.
# Each entry is module:instances. Paths between units are covered by the
# port budgets of UNIT_SDC here, and timed whole in the one-lane build.
SYNTH_UNITS := hsm_lane:4 hsm_ingress:16 hsm_sequencer:1 hsm_journal:1 hsm_router:1 \
               hsm_out_merger:1 hsm_csr:1 hsm_mirror:1 hsm_mirror_digest:1
UNIT_SDC    := syn/hsm_unit.sdc
UNIT_PATHS  := u_sequencer u_router u_merger u_journal u_csr u_mirror u_digest g_lane g_ingress

synth:
	rm -rf $(BUILD)/synth && mkdir -p $(BUILD)/synth
	for entry in $(SYNTH_UNITS); do \
	  unit=$${entry%%:*}; \
	  mkdir -p $(BUILD)/synth/$$unit; \
	  $(call SYNTH_CMD,$$unit,$(RTL_LIST),,$(MACRO_MODULES),$(UNIT_SDC),$(BUILD)/synth/$$unit); \
	done
	$(PYTHON) tools/synth_table.py $(BUILD)/synth $(SYNTH_UNITS) | tee $(BUILD)/synth/units.txt

# The one-lane engine synthesized whole, which times the paths between units
synth-onelane:
	rm -rf $(BUILD)/onelane && mkdir -p $(BUILD)/onelane/synth
	$(call SYNTH_CMD,$(TOP),$(RTL_LIST),$(PARAMS_pnr),$(MACRO_MODULES),$(SDC),$(BUILD)/onelane/synth,$(UNIT_PATHS))
	$(PYTHON) tools/synth_table.py $(BUILD)/onelane synth:1
	cat $(BUILD)/onelane/synth/units.txt

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# Each row of PNR_TABLE is one layout of a unit of the one-lane build (name,
# top, parameters, reason), built from PNR_LIST with the unit constraints.
# Layout NAME is synthesized into build/pnr/NAME/synth/ and laid out in
# build/pnr/NAME/. make pnr L=name runs one. The flow itself runs with -j1,
# because two of its steps raced under the jobs of make pnr.
PNR_PARALLEL ?= 2
PNR_CORES    ?= 3
L            ?= $(PNR_LAYOUTS)

# $(call pnr_field,layout,column)
pnr_field = $(filter-out -,$(shell awk -F'\t' '$$1 == "$(1)" { print $$$(2) }' $(PNR_TABLE)))

.PHONY: synth-onelane $(addprefix pnr-synth-,$(PNR_LAYOUTS)) $(addprefix pnr-,$(PNR_LAYOUTS))

pnr-synth:
	$(MAKE) --no-print-directory -k -j$(PNR_PARALLEL) $(addprefix pnr-synth-,$(L))

pnr:
	status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_PARALLEL) $(addprefix pnr-,$(L)) || status=1; \
	$(PYTHON) tools/pnr_table.py $(BUILD)/pnr $(L) | tee $(BUILD)/pnr/layouts.txt || status=1; \
	exit $$status

$(addprefix pnr-synth-,$(PNR_LAYOUTS)): pnr-synth-%:
	rm -rf $(BUILD)/pnr/$* && mkdir -p $(BUILD)/pnr/$*/synth
	$(call PNR_SYNTH_CMD,$(call pnr_field,$*,2),$(PNR_LIST),$(call pnr_field,$*,3),$(MACRO_MODULES),$(UNIT_SDC),$(BUILD)/pnr/$*/synth)

$(addprefix pnr-,$(PNR_LAYOUTS)): pnr-%: pnr-synth-%
	$(call PNR_CMD,$(PNR_CONFIG),$(BUILD)/pnr/$*) HSM_LAYOUT=$* NUM_CORES=$(PNR_CORES) -j1 \
	  > $(BUILD)/pnr/$*/flow.log 2>&1 || { tail -n 30 $(BUILD)/pnr/$*/flow.log; exit 1; }

# ----------------------------------------------------------------------------
# Activity with heartbeats only
# ----------------------------------------------------------------------------
# The one-lane build is synthesized with clock gates, and its netlist runs
# the heartbeat test, which counts the clock edges of every flop cell. The
# netlist top is renamed so that a shell can take the testbench parameters.
# The window covers eight heartbeat periods, because the netlist simulates
# at under a hundred cycles a second.
ACTIVITY_DIR    := $(BUILD)/activity
ACTIVITY_CYCLES := 512

.PHONY: activity
activity:
	rm -rf $(ACTIVITY_DIR) && mkdir -p $(ACTIVITY_DIR)
	$(call ACTIVITY_SYNTH_CMD,$(TOP),$(RTL_LIST),$(PARAMS_pnr),$(MACRO_MODULES),$(SDC),$(ACTIVITY_DIR))
	sed 's/^module $(TOP)(/module $(TOP)_netlist(/' $(ACTIVITY_DIR)/$(TOP).v > $(ACTIVITY_DIR)/netlist.v
	status=0; \
	$(call NETLIST_SIM_CMD,dv/tests/hsm_tb_netlist.f,$(ACTIVITY_DIR)/netlist.v,hsm_tb_top,1,\
	  +TEST=activity_heartbeats +FLOP_ACTIVITY +ACTIVITY_CYCLES=$(ACTIVITY_CYCLES) \
	  +ACTIVITY_LIST=$(ACTIVITY_DIR)/always.txt) \
	  > $(ACTIVITY_DIR)/sim.log 2>&1 || status=1; \
	grep -E '^activity_heartbeats:|^ERROR' $(ACTIVITY_DIR)/sim.log || true; \
	grep -qx 'TEST PASSED' $(ACTIVITY_DIR)/sim.log || status=1; \
	$(PYTHON) dv/activity_report.py $(ACTIVITY_DIR)/always.txt --netlist $(ACTIVITY_DIR)/netlist.v \
	  > $(ACTIVITY_DIR)/always_by_module.txt || status=1; \
	head -n 30 $(ACTIVITY_DIR)/always_by_module.txt; \
	exit $$status

# ----------------------------------------------------------------------------
# Gate-level simulation
# ----------------------------------------------------------------------------
# The one-lane build is synthesized whole, as for layout, and its netlist
# runs one top-level test from unknown values, with the model's checks and
# the check in the netlist shell that every control output is known once
# reset ends. The netlist is kept and synthesized again only when the RTL
# is newer.
GLS_DIR       := $(BUILD)/gls
GLS_SYNTH_DIR := $(BUILD)/gls_synth
GLS_NETLIST   := $(GLS_SYNTH_DIR)/$(TOP).v
GLS_TEST      := smoke_types
GLS_SEED      := 1

.PHONY: gls
gls:
	if [ ! -s $(GLS_NETLIST) ] || [ -n "$$(find rtl -newer $(GLS_NETLIST) -name '*.sv')" ]; then \
	  rm -rf $(GLS_SYNTH_DIR) && mkdir -p $(GLS_SYNTH_DIR); \
	  $(call SYNTH_CMD,$(TOP),$(RTL_LIST),$(PARAMS_pnr),$(MACRO_MODULES),$(SDC),$(GLS_SYNTH_DIR)); \
	fi
	rm -rf $(GLS_DIR) && mkdir -p $(GLS_DIR)
	sed 's/^module $(TOP)(/module $(TOP)_netlist(/' $(GLS_NETLIST) > $(GLS_DIR)/netlist.v
	status=0; start=$$(date +%s); \
	$(call NETLIST_SIM_CMD,dv/tests/hsm_tb_netlist_gls.f,$(GLS_DIR)/netlist.v,hsm_tb_top,$(GLS_SEED),\
	  +TEST=$(GLS_TEST) +CONTROL_KNOWN) > $(GLS_DIR)/sim.log 2>&1 || status=1; \
	seconds=$$(( $$(date +%s) - start )); \
	grep -E '^$(GLS_TEST):|^netlist:|^(ERROR|FATAL)' $(GLS_DIR)/sim.log | head -n 20 || true; \
	grep -qx 'TEST PASSED' $(GLS_DIR)/sim.log || status=1; \
	grep -qE '^netlist: [0-9]+ cycles, control outputs checked in [1-9]' $(GLS_DIR)/sim.log || status=1; \
	! grep -qE '$(SIM_FAIL_PATTERN)' $(GLS_DIR)/sim.log || status=1; \
	echo "gls: $(GLS_TEST) $$([ $$status = 0 ] && echo passed || echo failed) in $$seconds s" \
	  | tee $(GLS_DIR)/result.txt; \
	exit $$status

# ----------------------------------------------------------------------------
# Equivalence of the routed layouts
# ----------------------------------------------------------------------------
# Each row of the layout table (name, top, parameters, reason) is checked
# against the RTL it was built from, with the RAM macros compared at their
# pins. A layout without a routed netlist fails. make equiv L=name checks one.
PNR_TABLE     ?= syn/layouts.tsv
PNR_LIST      ?= $(RTL_LIST)
EQUIV_DIR     := $(BUILD)/equiv
EQUIV_LAYOUTS := $(shell tail -n +2 $(PNR_TABLE) 2>/dev/null | grep -v '^\#' | cut -f1)

.PHONY: equiv
equiv:
	@test -n "$(or $(L),$(EQUIV_LAYOUTS))" || { echo "no layouts in $(PNR_TABLE)"; exit 1; }
	@mkdir -p $(EQUIV_DIR)
	@status=0; \
	for name in $(or $(L),$(EQUIV_LAYOUTS)); do \
	  top=$$(awk -F'\t' -v name=$$name '$$1 == name { print $$2 }' $(PNR_TABLE)); \
	  params=$$(awk -F'\t' -v name=$$name '$$1 == name { print $$3 }' $(PNR_TABLE)); \
	  if [ -z "$$top" ]; then \
	    echo "$$name is not in $(PNR_TABLE)"; status=1; continue; \
	  fi; \
	  $(call EQUIV_CMD,$$name,$$top,$$params,$(PNR_LIST),$(MACRO_MODULES),$(UNIT_SDC),$(BUILD)/pnr,$(EQUIV_DIR)) \
	    || status=1; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
