# Clocks and port delays of both builds, times in picoseconds

set core_period 3200
set apb_period 10000
set gmii_period 8000

create_clock -name clk -period $core_period [get_ports clk]
create_clock -name pclk -period $apb_period [get_ports pclk]

# Bound the register bridge crossing to one core period. Each side holds its
# request or response stable while the level that announces it passes a
# two-flop synchronizer, so the far side captures the data no sooner than two
# of its own clock cycles after that level arrives, and one core period leaves
# at least one of those cycles against skew. Clock latency and hold mean
# nothing between these unrelated clocks. OpenSTA spells -datapath_only as
# -ignore_clock_latency.
set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk] $core_period
set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk] $core_period
set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]

# The OLT's GMII receive clock of the 1 Gb/s upstream
set gmii_clock [get_ports -quiet gmii_rx_clk]
set gmii_inputs [get_ports -quiet {gmii_rxd gmii_rx_dv gmii_rx_er gmii_rx_rst_n}]
if {[llength $gmii_clock] > 0} {
  create_clock -name gmii_rx_clk -period $gmii_period $gmii_clock

  # Bound the GMII crossing of gep_rs to one core period. The bits of a gray
  # pointer must reach its synchronizer within one period of the clock that
  # samples it, and a FIFO word is read from the storage two clocks after its
  # pointer has reached the synchronizer, so one core period covers both
  # directions and the word with at least a clock to spare. Clock latency and
  # hold mean nothing between these unrelated clocks.
  set_max_delay -ignore_clock_latency -from [get_clocks gmii_rx_clk] -to [get_clocks clk] $core_period
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks gmii_rx_clk] $core_period
  set_false_path -hold -from [get_clocks gmii_rx_clk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks gmii_rx_clk]

  # Leave the clears that cross untimed. Each reaches a reset synchronizer,
  # which asserts at once and releases through two flops of its own clock.
  set_false_path -from [get_clocks clk] -to [all_registers -clock gmii_rx_clk -async_pins]
  set_false_path -from [get_clocks gmii_rx_clk] -to [all_registers -clock clk -async_pins]

  set_input_delay -max [expr {0.4 * $gmii_period}] -clock gmii_rx_clk $gmii_inputs
  set_input_delay -min 50 -clock gmii_rx_clk $gmii_inputs
}

# Hold every net to the cells' own 320 ps slew limit and to 32 loads. The
# fan-out limit is what makes synthesis buffer a wide net such as the write
# mask of a folded RAM word, which it otherwise left driving 38 macro pins.
set_max_transition 320 [current_design]
set_max_fanout 32 [current_design]

# Split the ports by clock, every port that is not on pclk or gmii_rx_clk
# being on clk
set apb_inputs [get_ports {paddr psel penable pwrite pwdata pstrb pprot presetn}]
set apb_outputs [get_ports {prdata pready pslverr}]
set core_inputs [all_inputs -no_clocks]
foreach port [concat $apb_inputs $gmii_inputs] {
  set core_inputs [delete_from_list $core_inputs $port]
}
set core_outputs [all_outputs]
foreach port $apb_outputs {
  set core_outputs [delete_from_list $core_outputs $port]
}

# Leave 40 % of each period to the logic outside the block
set_input_delay -max [expr {0.4 * $core_period}] -clock clk $core_inputs
set_input_delay -min 50 -clock clk $core_inputs
set_output_delay -max [expr {0.4 * $core_period}] -clock clk $core_outputs
set_output_delay -min 50 -clock clk $core_outputs
set_input_delay -max [expr {0.4 * $apb_period}] -clock pclk $apb_inputs
set_input_delay -min 50 -clock pclk $apb_inputs
set_output_delay -max [expr {0.4 * $apb_period}] -clock pclk $apb_outputs
set_output_delay -min 50 -clock pclk $apb_outputs

# Leave the reset ports untimed, because each reaches only the reset
# synchronizer of its own clock
set_false_path -from [get_ports -quiet {rst_n presetn gmii_rx_rst_n}]

# Time the release of each synchronized reset at every flop that it clears,
# recovery at the slow corner and removal at the fast one. The layout builds
# the reset nets, which synthesis leaves unbuffered, so a netlist before
# placement is timed at its data pins only.
if {[info exists before_placement] && $before_placement} {
  set_false_path -to [all_registers -async_pins]
}
