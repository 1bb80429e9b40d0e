# ============================================================================
# hsm_unit.sdc : 600 MHz clock and port budgets of one unit
# ============================================================================
# Times in ps, the unit of the ASAP7 libraries. The full-size synthesis and
# every layout of make pnr build one unit with these constraints.

set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
# Every port of a unit faces another unit, which takes 0.3 of the cycle on
# its side. That unit launches and captures on a clock tree of its own.
# In layout its port times count from a virtual clock (clk_port) whose
# source latency stands for that tree. The latency is a stated figure, so
# the budgets do not move with the netlist, and -source keeps it once the
# tree is built. Until then clk carries the same figure as ideal latency,
# which the propagated tree replaces after clock tree synthesis.
# Synthesis (prelayout) times the ports on clk itself with no latency,
# which gives the same budgets under an ideal clock. On the virtual clock
# synthesis built the journal input paths 94 ps slower (make synth).
set tree_latency 150

if {[info exists prelayout]} {
  set port_clock clk
} else {
  create_clock -name clk_port -period $clk_period
  set_clock_latency -source $tree_latency [get_clocks clk_port]
  set_clock_latency $tree_latency [get_clocks clk]
  set port_clock clk_port
}

# Minimum delays
# An input changes no earlier than the fastest clock-to-q of a neighbour
# flop (DFFHQNx1, 32 ps at BC). An output must hold past the largest hold
# time of a capturing flop or RAM macro at either corner (69 ps for a flop
# at WC, 50 ps for a macro), so the minima of two facing ports add up to
# less than zero and neither side leaves a hold path unchecked.
set input_max  [expr {$clk_period * 0.30}]
set input_min  32
set output_max [expr {$clk_period * 0.30}]
set output_min -70

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -max $input_max -clock $port_clock $data_inputs
set_input_delay -min $input_min -clock $port_clock $data_inputs
set_output_delay -max $output_max -clock $port_clock $data_outputs
set_output_delay -min $output_min -clock $port_clock $data_outputs

# Port to port
# A path from an input straight to an output, such as a pass-through wire
# or an output gated with rst_n, is held at the output of the block that
# drives the input, whose own minimum already covers the capture hold. It
# gets no second hold check here, where it would need padding for a
# register that is not on it.
set_false_path -hold -from $data_inputs -to $data_outputs

# Reset before layout
# rst_n reaches every control flop and stays unbuffered until placement,
# so synthesis would see one huge net and relax the whole clock. Synthesis
# sets prelayout and leaves rst_n untimed, layout times it as an input.
if {[info exists prelayout]} {
  set_false_path -from [get_ports rst_n]
}
