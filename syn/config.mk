# ============================================================================
# config.mk : layout settings of the one-lane build
# ============================================================================

HSM_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export DESIGN_NAME         = hsm_top
export DESIGN_NICKNAME     = hsm_top
export PLATFORM            = asap7

# The netlist comes from make pnr, built with the one-lane parameters into
# the synth folder of the same work folder, so any BUILD folder works
export SYNTH_NETLIST_FILES = $(WORK_HOME)/synth/hsm_top.v
export VERILOG_FILES       = $(SYNTH_NETLIST_FILES)
export SDC_FILE            = $(HSM_ROOT)/syn/hsm.sdc

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
# Every macro that has a simulation model may be placed
HSM_MACROS := $(basename $(notdir $(shell sed -e 's@//.*@@' $(HSM_ROOT)/rtl/hsm_macros.f)))

export ADDITIONAL_LEFS     = $(foreach m,$(HSM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(HSM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY     = fake.*

# The ingress FIFO register files, the lane and the sequencer meet in one
# region of the die, where narrow channels between macros overflowed in
# global routing. An 8 um halo and a lower density spread that region.
export MACRO_PLACE_HALO    = 8 8

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION    = 40
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.45

# Timing repair waits for placement, because rst_n is buffered only there and
# a floorplan repair would size gates against one unbuffered net.
export REMOVE_ABC_BUFFERS  = 1
