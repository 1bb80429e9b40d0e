# ============================================================================
# hsm.sdc : 600 MHz clock and port delays of hsm_top
# ============================================================================
# Times in ps, the unit of the ASAP7 libraries.

current_design hsm_top

# Clock
set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
# Inputs come from and outputs go to registers of the neighbouring block,
# which gets 0.3 of the cycle on its side of each port. That block launches
# and captures on the same clock tree as this one, so its data arrives no
# earlier than the tree's insertion delay plus a clock-to-q.
set input_max  [expr {$clk_period * 0.30}]
set input_min  [expr {$clk_period * 0.25}]
set output_max [expr {$clk_period * 0.30}]
set output_min [expr {$clk_period * 0.05}]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# In layout the port delays count from the clock pin of one register, so
# they follow the propagated tree (0.8 to 1.1 ns of insertion delay in the
# one-lane layout). Counted from the ideal edge instead, every input would
# be buffered for hold and every output would lose the insertion delay.
# Under the ideal clock of synthesis and placement the pin adds nothing.
set port_reference {}
if {![info exists prelayout]
    && ![catch {all_registers -edge_triggered -clock_pins} register_clock_pins]
    && [llength $register_clock_pins] > 0} {
  set port_reference [list -reference_pin [lindex $register_clock_pins 0]]
}

set_input_delay -max $input_max -clock clk {*}$port_reference $data_inputs
set_input_delay -min $input_min -clock clk {*}$port_reference $data_inputs
set_output_delay -max $output_max -clock clk {*}$port_reference $data_outputs
set_output_delay -min $output_min -clock clk {*}$port_reference $data_outputs

# Reset before layout
# rst_n reaches every control flop and stays unbuffered until placement,
# so synthesis would see one huge net and relax the whole clock. Synthesis
# sets prelayout and leaves rst_n untimed, layout times it as an input.
if {[info exists prelayout]} {
  set_false_path -from [get_ports rst_n]
}
