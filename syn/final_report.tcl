# ============================================================================
# final_report.tcl : timing by corner and routed nets of a layout
# ============================================================================
# Runs after the final report of the flow, on the routed layout with its
# extracted or estimated parasitics. Writes 6_layout.rpt beside the reports
# of the flow.

set report_file $::env(REPORTS_DIR)/6_layout.rpt
set channel [open $report_file w]

# Design size
set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
}
puts $channel "cells $cells"
close $channel

report_design_area >> $report_file

# Timing by corner
# Every failing endpoint is listed, so that the total negative slack can be
# summed. The worst path of each check is listed too, passing or not.
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set channel [open $report_file a]
    puts $channel "\n== $corner $check worst"
    close $channel
    report_checks -corner $corner -path_delay $delay -group_path_count 1 \
      -format end >> $report_file
    set channel [open $report_file a]
    puts $channel "\n== $corner $check failing"
    close $channel
    report_checks -corner $corner -path_delay $delay -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max 0 -format end >> $report_file
  }
}

# Clock gate enables
set gate_pins [get_pins -quiet -hierarchical */ENA]
set channel [open $report_file a]
puts $channel "\n== clock gate enables [llength $gate_pins]"
close $channel
if {[llength $gate_pins] > 0} {
  foreach corner {WC BC} {
    foreach {check delay} {setup max hold min} {
      set channel [open $report_file a]
      puts $channel "-- $corner $check"
      close $channel
      report_checks -corner $corner -path_delay $delay -to $gate_pins -format end >> $report_file
    }
  }
}

# Routed nets
# A net needs a route where it joins two or more pins. Supply nets are laid
# by the power grid and are left out.
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
set channel [open $report_file a]
puts $channel "\n== nets"
puts $channel "signal nets $signal_nets"
puts $channel "routed nets $routed_nets"
close $channel
