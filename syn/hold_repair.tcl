# ============================================================================
# hold_repair.tcl : hold repair past the default buffer limit
# ============================================================================
# Every output held to the port minimum at BC needs padding of about 100 ps
# behind its register, and in a unit with wide register-driven ports that
# takes more hold buffers than the repair inserts by default. The repair
# runs again where hold still fails, with room for more buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement -verbose
