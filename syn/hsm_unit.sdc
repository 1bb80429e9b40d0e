# ============================================================================
# hsm_unit.sdc : 600 MHz clock and port budgets of one unit
# ============================================================================
# Times in ps. The full-size synthesis builds each unit on its own with
# these constraints. Every port of a unit faces another unit, which takes
# 0.3 of the cycle on its side, as the engine ports do in hsm.sdc.

set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk]

set input_max  [expr {$clk_period * 0.30}]
set input_min  [expr {$clk_period * 0.25}]
set output_max [expr {$clk_period * 0.30}]
set output_min [expr {$clk_period * 0.05}]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk $data_outputs
set_output_delay -min $output_min -clock clk $data_outputs

# Reset before layout, as in hsm.sdc
if {[info exists prelayout]} {
  set_false_path -from [get_ports rst_n]
}
