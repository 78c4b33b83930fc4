# Clock and port delays of one unit synthesized on its own, times in picoseconds

set core_period 3200

create_clock -name clk -period $core_period [get_ports clk]

# Hold every net to the cells' own 320 ps slew limit and to 32 loads. The
# fan-out limit is what makes synthesis buffer a wide net such as the write
# mask of a folded RAM word, which it otherwise left driving 38 macro pins.
set_max_transition 320 [current_design]
set_max_fanout 32 [current_design]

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
