# ============================================================================
# activity.tcl : gatesyn build with clock gates for the activity count
# ============================================================================
# Settings come from the environment, set by ACTIVITY_SYNTH_CMD in
# tools/tools.mk.

set top     $::env(SYNTH_TOP)
set out_dir $::env(SYNTH_OUT)

# Libraries and sources
# The integrated clock gates stay usable here, unlike in the main build.
source [file join [file dirname [info script]] design.tcl]

# Constraints
# prelayout stays unset, so rst_n is timed and the enable of a register
# with a synchronous reset can drive a clock gate.
set_reset_inputs rst_n
read_sdc $::env(SYNTH_SDC)

# Every register enable becomes a clock gate where the tool allows one
set_clock_gating -min_bits 1
synthesize

write_netlist $out_dir/$top.v
write_register_record $out_dir/registers.txt
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
