# ============================================================================
# hold_repair.tcl : hold repair past the default buffer limit
# ============================================================================
# Every output held to the port minimum at BC needs padding of about 100 ps
# behind its register, and in a unit with wide register-driven ports that
# takes more hold buffers than one repair inserts. The repair runs again
# while hold still fails, up to three times.
for {set pass 0} {$pass < 3} {incr pass} {
  if {[worst_slack -min] >= $::env(HOLD_SLACK_MARGIN)} {
    break
  }
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 \
    -warn_on_max_buffer_count
}
detailed_placement
check_placement -verbose
