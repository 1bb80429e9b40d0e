# ============================================================================
# tools.mk : commands and options of the simulation and implementation tools
# ============================================================================

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# ----------------------------------------------------------------------------
# Required commands
# ----------------------------------------------------------------------------
TOOL_COMMANDS := poppy gatesyn
TOOL_VERSIONS := poppy --version; gatesyn --version; laypnr --version; eqcheck --version

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
# The runner fills in {list} {top} {seed} {plusargs}. Assertions are on by
# default, and $error, $fatal or a failed assertion gives exit code 1.
# SIM_THREADS caps the simulation and build threads of one run. make ci
# sets it to 1, because on a loaded machine the extra build threads spin
# and about double the processor time of a short test.
SIM_THREADS      ?=
SIM_THREAD_CAP   := $(if $(SIM_THREADS),--threads $(SIM_THREADS) --build-threads $(SIM_THREADS) )
SIM_RUN          := poppy sim $(SIM_THREAD_CAP)-f {list} --top {top} --seed {seed} {plusargs}
SIM_BUILD        := poppy sim $(SIM_THREAD_CAP)--lint-only -f {list} --top {top}

# Runtime reports start with ERROR: or FATAL:, other errors read [file:line:] error:
SIM_FAIL_PATTERN := ^(ERROR|FATAL):|^[^ ]+:([0-9]+:)? error:|assertion failed
export SIM_RUN SIM_BUILD SIM_FAIL_PATTERN

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# $(call ELAB_CMD,top,file list,macro models,macro modules)
# The clock gate model holds the design's only latch and stands for a
# library cell, so it is a black box like the macros.
CLOCK_GATE_MODULE := hsm_clock_gate
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches \
  $(addprefix --ours ,$(3)) $(addprefix --blackbox ,$(4) $(CLOCK_GATE_MODULE)) -f $(2)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# Standard cells at the slow corner (RVT), macro libraries last because the
# first library sets the time unit.
ASAP7_DIR       := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR   := $(ASAP7_DIR)/lib/NLDM
ASAP7_SLOW_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_DONT_USE  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# $(call SYNTH_CMD,top,file list,parameters,macros,sdc,output folder[,instances])
# The top and the folder may name shell variables. With instances, the
# script also reports the worst paths ending in each of them.
SYNTH_CMD = SYNTH_TOP="$(1)" SYNTH_FILE_LIST='$(2)' SYNTH_PARAMS='$(3)' \
  SYNTH_LIBS='$(ASAP7_SLOW_LIBS) $(foreach m,$(4),$(ASAP7_LIB_DIR)/$(m).lib)' \
  SYNTH_DONT_USE='$(ASAP7_DONT_USE)' SYNTH_SDC='$(5)' SYNTH_OUT="$(6)" \
  SYNTH_THREADS='$(shell nproc)' $(if $(7),SYNTH_INSTANCES='$(7)') \
  gatesyn $(TOOLS_DIR)/synth.tcl > $(6)/synth.log 2>&1 || { tail -n 40 $(6)/synth.log; exit 1; }

# $(call PNR_SYNTH_CMD,top,file list,parameters,macros,sdc,output folder)
# The netlist of a layout holds the library's integrated clock gate inside
# hsm_clock_gate, whose enable the layout then times.
PNR_SYNTH_CMD = SYNTH_DEFINES='HSM_ASAP7_CELLS=1' $(SYNTH_CMD)

# ----------------------------------------------------------------------------
# Place and route
# ----------------------------------------------------------------------------
# $(call PNR_CMD,design config,work folder)
PNR_CMD = $(MAKE) -C $(2) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
  WORK_HOME=$(abspath $(2)) OPENROAD_EXE=$(shell command -v laypnr || echo laypnr-not-on-path) \
  FLOW_HOME=$(FLOW_HOME)

# ----------------------------------------------------------------------------
# Activity count
# ----------------------------------------------------------------------------
# The build turns register enables into integrated clock gates, so the ICG
# cells come off the dont-use list. Its netlist runs on the standard-cell
# models with timing off.
ACTIVITY_DONT_USE := $(filter-out ICG*,$(ASAP7_DONT_USE))
ASAP7_CELL_DIR    := $(ASAP7_DIR)/verilog/stdcell
ASAP7_CELL_MODELS := $(addprefix $(ASAP7_CELL_DIR)/asap7sc7p5t_, \
  AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v \
  SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v) $(ASAP7_CELL_DIR)/empty.v

# $(call ACTIVITY_SYNTH_CMD,top,file list,parameters,macros,sdc,output folder)
ACTIVITY_SYNTH_CMD = SYNTH_TOP='$(1)' SYNTH_FILE_LIST='$(2)' SYNTH_PARAMS='$(3)' \
  SYNTH_LIBS='$(ASAP7_SLOW_LIBS) $(foreach m,$(4),$(ASAP7_LIB_DIR)/$(m).lib)' \
  SYNTH_DONT_USE='$(ACTIVITY_DONT_USE)' SYNTH_SDC='$(5)' SYNTH_OUT="$(6)" \
  SYNTH_THREADS='$(shell nproc)' \
  gatesyn $(TOOLS_DIR)/activity.tcl > $(6)/synth.log 2>&1 || { tail -n 40 $(6)/synth.log; exit 1; }

# $(call NETLIST_SIM_CMD,file list,netlist,top,seed,plusargs)
NETLIST_SIM_CMD = poppy sim -f $(1) $(2) $(ASAP7_CELL_MODELS) -nospecify --top $(3) --seed $(4) $(5)

# ----------------------------------------------------------------------------
# Equivalence of routed layouts
# ----------------------------------------------------------------------------
# Layout synthesis sets this define to put the library's integrated clock
# gate inside hsm_clock_gate, so the reference is read with it too and the
# gate cell has its partner there.
EQUIV_DEFINES := HSM_ASAP7_CELLS=1
EQUIV_CLOCKS  := clk
EQUIV_WALL_S  := 3600
EQUIV_THREADS := 4

# $(call EQUIV_CMD,name,top,parameters,file list,macros,sdc,layout folder,output folder)
# The name, top and parameters may name shell variables.
EQUIV_CMD = EQUIV_LIBS='$(ASAP7_SLOW_LIBS) $(foreach m,$(5),$(ASAP7_LIB_DIR)/$(m).lib)' \
  EQUIV_DONT_USE='$(ASAP7_DONT_USE)' EQUIV_DEFINES='$(EQUIV_DEFINES)' EQUIV_SDC='$(6)' \
  EQUIV_CLOCKS='$(EQUIV_CLOCKS)' EQUIV_WALL_S='$(EQUIV_WALL_S)' EQUIV_THREADS='$(EQUIV_THREADS)' \
  $(TOOLS_DIR)/equiv.sh "$(1)" "$(2)" "$(3)" '$(4)' '$(7)' '$(8)'
