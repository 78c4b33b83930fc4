# Clock and port delays of one unit synthesized on its own, times in picoseconds

set core_period 3200

create_clock -name clk -period $core_period [get_ports clk]

set unit_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set unit_outputs [all_outputs]

# Leave 40 % of the period at each port to the unit on the other side, as the
# block constraints do, so that a path through a unit keeps 20 % of it
set_input_delay -max [expr {0.4 * $core_period}] -clock clk $unit_inputs
set_input_delay -min 50 -clock clk $unit_inputs
set_output_delay -max [expr {0.4 * $core_period}] -clock clk $unit_outputs
set_output_delay -min 50 -clock clk $unit_outputs

# Reset is asynchronous and synchronized in the top level
set_false_path -from [get_ports rst_n]
