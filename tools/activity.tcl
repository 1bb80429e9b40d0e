# ============================================================================
# activity.tcl : gatesyn build with clock gates for the activity count
# ============================================================================
# Settings come from the environment, set by ACTIVITY_SYNTH_CMD in
# tools/tools.mk.

set top     $::env(SYNTH_TOP)
set out_dir $::env(SYNTH_OUT)

# File list
proc read_file_list {path} {
  set files {}
  set channel [open $path]
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {//.*$|#.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend files {*}[read_file_list $nested]
    } else {
      lappend files $line
    }
  }
  close $channel
  return $files
}

# Libraries
# The integrated clock gates stay usable here, unlike in the main build.
set_thread_count $::env(SYNTH_THREADS)
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)
set_design_rules -same_polarity

# Sources
set read_args [list -top $top]
foreach param $::env(SYNTH_PARAMS) {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args {*}[read_file_list $::env(SYNTH_FILE_LIST)]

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
