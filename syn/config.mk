# ============================================================================
# config.mk : layout settings of every unit layout
# ============================================================================

HSM_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# make pnr sets HSM_LAYOUT to a name of syn/layouts.tsv, whose second column
# gives the top module. Each layout works in its own folder, where its
# netlist was synthesized into synth/.
HSM_LAYOUT_TOP := $(shell awk -F'\t' '$$1 == "$(HSM_LAYOUT)" { print $$2 }' \
                    $(HSM_ROOT)/syn/layouts.tsv)
ifeq ($(HSM_LAYOUT_TOP),)
  $(error layout '$(HSM_LAYOUT)' is not in syn/layouts.tsv)
endif

export DESIGN_NAME         = $(HSM_LAYOUT_TOP)
export DESIGN_NICKNAME     = $(HSM_LAYOUT)
export PLATFORM            = asap7

export SYNTH_NETLIST_FILES = $(WORK_HOME)/synth/$(DESIGN_NAME).v
export VERILOG_FILES       = $(SYNTH_NETLIST_FILES)
export SDC_FILE            = $(HSM_ROOT)/syn/hsm_unit.sdc

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
# Every macro that has a simulation model may be placed
HSM_MACROS := $(basename $(notdir $(shell sed -e 's@//.*@@' $(HSM_ROOT)/rtl/hsm_macros.f)))

export ADDITIONAL_LEFS     = $(foreach m,$(HSM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(HSM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = $(or $(HALO_$(HSM_LAYOUT)),4 4)
export POST_MACRO_PLACE_TCL = $(HSM_ROOT)/syn/macro_snap.tcl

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
# Utilization, density and pin layers by layout, where the defaults do not
# route. The sequencer (8,016 port bits, the heads of all 16 ports) and the
# register block (5,292) are sized by their pins rather than their cells,
# so their pins take two layers each way.
UTILIZATION_DEFAULT        = 50
DENSITY_DEFAULT            = 0.60
PINS_H_DEFAULT             = M4
PINS_V_DEFAULT             = M5

# The ingress port holds 16 RAM macros, whose pins face each other across
# the channels. A 10 um halo and a lower utilization widen those channels.
# With the hold buffers of its ports an 8 um halo left a short at a macro
# pin on M4.
UTILIZATION_ingress        = 35
HALO_ingress               = 10 10

# The journal buffer holds four of the same macros. At the default halo and
# utilization the router left M4 violations at their pins.
UTILIZATION_journal        = 35
HALO_journal               = 8 8

UTILIZATION_sequencer      = 18
PINS_H_sequencer           = M4 M6
PINS_V_sequencer           = M5 M7
UTILIZATION_csr            = 40

# The cancel, sweep and uncross engines reach both the order store and the price
# ladder, so they too have more pins than their cells give room for
UTILIZATION_cancel         = 12
PINS_H_cancel              = M4 M6
PINS_V_cancel              = M5 M7
UTILIZATION_sweep          = 40
PINS_H_sweep               = M4 M6
PINS_V_sweep               = M5 M7
UTILIZATION_uncross        = 40
PINS_H_uncross             = M4 M6
PINS_V_uncross             = M5 M7

# The whole matcher carries the book ports of all three engines (2,644
# pins), so it takes their pin layers
UTILIZATION_matcher        = 40
PINS_H_matcher             = M4 M6
PINS_V_matcher             = M5 M7

# The instrument table RAM (fakeram7_2048x39) is 166.6 um tall, more than
# the side of a router die at the default utilization
UTILIZATION_router         = 35
PINS_H_csr                 = M4 M6
PINS_V_csr                 = M5 M7

# The mirror link has 2,678 port bits, past the 2,456 pin places of one layer each way
UTILIZATION_mirror         = 40
PINS_H_mirror              = M4 M6
PINS_V_mirror              = M5 M7

export CORE_UTILIZATION    = $(or $(UTILIZATION_$(HSM_LAYOUT)),$(UTILIZATION_DEFAULT))
export PLACE_DENSITY       = $(or $(DENSITY_$(HSM_LAYOUT)),$(DENSITY_DEFAULT))
export IO_PLACER_H         = $(or $(PINS_H_$(HSM_LAYOUT)),$(PINS_H_DEFAULT))
export IO_PLACER_V         = $(or $(PINS_V_$(HSM_LAYOUT)),$(PINS_V_DEFAULT))
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2

# Timing repair waits for placement, because rst_n is buffered only there and
# a floorplan repair would size gates against one unbuffered net.
export REMOVE_ABC_BUFFERS  = 1

# ----------------------------------------------------------------------------
# Timing repair margins (ps)
# ----------------------------------------------------------------------------
# Repair works on parasitics estimated before routing, and the routed clock
# trees came out up to 31 ps faster at BC and up to 80 ps faster at WC than
# that estimate. Output hold at BC lost up to 36 ps after routing, so hold
# is repaired 50 ps past the port minimum. Where the default buffer limit
# stops it after the clock tree, hold_repair.tcl repairs again.
SETUP_MARGIN_DEFAULT       = 0
HOLD_MARGIN_DEFAULT        = 50

# The order store pads its input paths for hold and then lost 62 ps of
# setup at WC when its capture tree came out faster after routing
SETUP_MARGIN_order_store   = 80

# The trail outputs of the cancel engine leave a carry chain whose short
# paths need hold padding that the long ones cannot give up at a setup
# margin of 80. The hold margin is raised instead.
SETUP_MARGIN_cancel        = 20
HOLD_MARGIN_cancel         = 100

export SETUP_SLACK_MARGIN  = $(or $(SETUP_MARGIN_$(HSM_LAYOUT)),$(SETUP_MARGIN_DEFAULT))
export HOLD_SLACK_MARGIN   = $(or $(HOLD_MARGIN_$(HSM_LAYOUT)),$(HOLD_MARGIN_DEFAULT))
export POST_CTS_TCL        = $(HSM_ROOT)/syn/hold_repair.tcl

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
# Timing by corner, routed nets and clock gate checks of the final layout
export POST_FINAL_REPORT_TCL = $(HSM_ROOT)/syn/final_report.tcl
