# ============================================================================
# synth.tcl : gatesyn synthesis of one build of the engine
# ============================================================================
# Settings come from the environment, set by SYNTH_CMD in tools/tools.mk.

set top       $::env(SYNTH_TOP)
set out_dir   $::env(SYNTH_OUT)

# Libraries and sources
source [file join [file dirname [info script]] design.tcl]

# Constraints
# The constraints leave the unbuffered reset untimed while this is set.
set prelayout 1
set_reset_inputs rst_n
read_sdc $::env(SYNTH_SDC)

# Build
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# Reports
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_checks -path_count 20 -path_delay max > $out_dir/setup.txt
report_checks -path_count 100000 -slack_max 0 -format end > $out_dir/failing.txt
report_checks -path_count 20 -path_delay min > $out_dir/hold.txt
report_wns > $out_dir/wns.txt
report_tns > $out_dir/tns.txt
report_estimate -path_count 4 > $out_dir/estimate.txt

# Worst path of each unit
# Endpoints inside a unit carry the instance path, so a pattern on the
# instance name selects them. units.txt holds one line a unit.
if {[info exists ::env(SYNTH_INSTANCES)]} {
  set summary [open $out_dir/units.txt w]
  foreach instance $::env(SYNTH_INSTANCES) {
    set cells [get_cells -quiet -hierarchical "${instance}*"]
    if {[llength $cells] == 0} {
      continue
    }
    set name [regsub -all {[^A-Za-z0-9_]} $instance _]
    report_checks -to $cells -path_count 5 > $out_dir/path_$name.txt
    report_checks -to $cells -path_count 1 -format end > $out_dir/worst_$name.txt
    set channel [open $out_dir/worst_$name.txt]
    puts $summary "$instance [string trim [read $channel]]"
    close $channel
  }
  close $summary
}

# Macro pins
set macros [get_cells -quiet -hierarchical -filter "is_macro == true" *]
if {[llength $macros] > 0} {
  report_checks -to $macros -path_count 20 > $out_dir/macros.txt
}
