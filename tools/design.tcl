# ============================================================================
# design.tcl : libraries and sources of a gatesyn run
# ============================================================================
# Sourced by synth.tcl and activity.tcl. Settings come from the environment.

# File list
# Reads plain paths and nested -f lists, relative to the current folder.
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
set_thread_count $::env(SYNTH_THREADS)
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)

# Registers keep their polarity, so equivalence checks can pair them
set_design_rules -same_polarity

# Sources
set read_args [list -top $top]
foreach param $::env(SYNTH_PARAMS) {
  lappend read_args -parameter $param
}
if {[info exists ::env(SYNTH_DEFINES)]} {
  foreach define $::env(SYNTH_DEFINES) {
    lappend read_args -define $define
  }
}
read_rtl {*}$read_args {*}[read_file_list $::env(SYNTH_FILE_LIST)]
