# Clocks and port delays of one unit on its own, times in picoseconds

set core_period 3200
set apb_period 10000
set gmii_period 8000

create_clock -name clk -period $core_period [get_ports clk]

# Hold every net to the cells' own 320 ps slew limit and to 32 loads. The
# fan-out limit is what makes synthesis buffer a wide net such as the write
# mask of a folded RAM word, which it otherwise left driving 38 macro pins.
set_max_transition 320 [current_design]
set_max_fanout 32 [current_design]

# Split the APB side from the core side, on the host unit only
set apb_inputs [get_ports -quiet {paddr psel penable pwrite pwdata pstrb pprot}]
set apb_outputs [get_ports -quiet {prdata pready pslverr}]
set reset_ports [get_ports -quiet {rst_n presetn gmii_rx_rst_n}]
set apb_clock [get_ports -quiet pclk]
set gmii_inputs [get_ports -quiet {gmii_rxd gmii_rx_dv gmii_rx_er}]
set gmii_clock [get_ports -quiet gmii_rx_clk]

if {[llength $apb_clock] > 0} {
  create_clock -name pclk -period $apb_period $apb_clock

  # Bound the register bridge crossing to one core period, as the block
  # constraints do. Each side holds its request or response stable while the
  # level that announces it passes a two-flop synchronizer, so one core period
  # of data path leaves at least one far-side cycle against skew. Clock
  # latency and hold mean nothing between these unrelated clocks.
  set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk] $core_period
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk] $core_period
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]

  set_input_delay -max [expr {0.4 * $apb_period}] -clock pclk $apb_inputs
  set_input_delay -min 50 -clock pclk $apb_inputs
  set_output_delay -max [expr {0.4 * $apb_period}] -clock pclk $apb_outputs
  set_output_delay -min 50 -clock pclk $apb_outputs
  set_input_delay -max [expr {0.4 * $apb_period}] -clock pclk [get_ports presetn]
  set_input_delay -min 50 -clock pclk [get_ports presetn]
}

# Time the GMII receive side of gep_rs on its own clock. Every path into clk
# passes the gray-coded pointers of the asynchronous FIFO through the
# synchronizer wrapper, or a reset synchronizer, and a FIFO word is read only
# after its write pointer has passed two flops, so the clocks are grouped as
# asynchronous. This is the crossing's one exception.
if {[llength $gmii_clock] > 0} {
  create_clock -name gmii_rx_clk -period $gmii_period $gmii_clock
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks gmii_rx_clk]

  set_input_delay -max [expr {0.4 * $gmii_period}] -clock gmii_rx_clk $gmii_inputs
  set_input_delay -min 50 -clock gmii_rx_clk $gmii_inputs
  set_input_delay -max [expr {0.4 * $gmii_period}] -clock gmii_rx_clk [get_ports gmii_rx_rst_n]
  set_input_delay -min 50 -clock gmii_rx_clk [get_ports gmii_rx_rst_n]
}

# Leave 40 % of the period at each core port to the unit on the other side,
# as the block constraints do, so that a path through a unit keeps 20 % of it
set core_inputs [all_inputs -no_clocks]
foreach port [concat $apb_inputs $reset_ports $gmii_inputs] {
  set core_inputs [delete_from_list $core_inputs $port]
}
set core_outputs [all_outputs]
foreach port $apb_outputs {
  set core_outputs [delete_from_list $core_outputs $port]
}
set_input_delay -max [expr {0.4 * $core_period}] -clock clk $core_inputs
set_input_delay -min 50 -clock clk $core_inputs
set_output_delay -max [expr {0.4 * $core_period}] -clock clk $core_outputs
set_output_delay -min 50 -clock clk $core_outputs

# Give the core reset a delay like every other port, and leave the paths of
# both resets untimed. The top synchronizes rst_n before it reaches a unit,
# and the host unit synchronizes presetn inside.
set_input_delay -max [expr {0.4 * $core_period}] -clock clk [get_ports rst_n]
set_input_delay -min 50 -clock clk [get_ports rst_n]
set_false_path -from $reset_ports
