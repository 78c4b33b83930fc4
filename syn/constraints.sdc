# Clocks and port delays of both builds, times in picoseconds

set core_period 3200
set apb_period 10000
set gmii_period 8000

create_clock -name clk -period $core_period [get_ports clk]
create_clock -name pclk -period $apb_period [get_ports pclk]

# The OLT's GMII receive clock of the 1 Gb/s upstream. Every path from it into
# clk passes the gray-coded pointers of the asynchronous FIFO in gep_rs through
# the synchronizer wrapper, or a reset synchronizer, and a FIFO word is read
# only after its write pointer has passed two flops, so the two clocks are
# grouped as asynchronous.
set gmii_clock [get_ports -quiet gmii_rx_clk]
set gmii_inputs [get_ports -quiet {gmii_rxd gmii_rx_dv gmii_rx_er}]
if {[llength $gmii_clock] > 0} {
  create_clock -name gmii_rx_clk -period $gmii_period $gmii_clock
  set_clock_groups -asynchronous -group [get_clocks {clk pclk}] -group [get_clocks gmii_rx_clk]
  set_input_delay -max [expr {0.4 * $gmii_period}] -clock gmii_rx_clk $gmii_inputs
  set_input_delay -min 50 -clock gmii_rx_clk $gmii_inputs
  set_input_delay -max [expr {0.4 * $gmii_period}] -clock gmii_rx_clk [get_ports gmii_rx_rst_n]
  set_input_delay -min 50 -clock gmii_rx_clk [get_ports gmii_rx_rst_n]
  set_false_path -from [get_ports gmii_rx_rst_n]
}

# Bound the register bridge crossing, the only one, to one core period. Each
# side holds its request or response stable while the level that announces it
# passes a two-flop synchronizer, so the far side captures the data no sooner
# than two of its own clock cycles after that level arrives, and one core
# period leaves at least one of those cycles against skew. Clock latency and
# hold mean nothing between these unrelated clocks. OpenSTA spells
# -datapath_only as -ignore_clock_latency.
set crossing_delay $core_period
set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk] $crossing_delay
set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk] $crossing_delay
set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]

# Hold every net to the cells' own 320 ps slew limit and to 32 loads. The
# fan-out limit is what makes synthesis buffer a wide net such as the write
# mask of a folded RAM word, which it otherwise left driving 38 macro pins.
set_max_transition 320 [current_design]
set_max_fanout 32 [current_design]

set core_inputs [get_ports -quiet {xgmii_rx* s_axis_tdata s_axis_tkeep s_axis_tlast s_axis_tuser s_axis_tvalid m_axis_tready mdio_i}]
set core_outputs [get_ports -quiet {xgmii_tx* s_axis_tready m_axis_tdata m_axis_tkeep m_axis_tlast m_axis_tuser m_axis_tvalid xoff_* burst_start laser_en mdc mdio_o mdio_oe irq}]
set apb_inputs [get_ports -quiet {paddr psel penable pwrite pwdata pstrb pprot}]
set apb_outputs [get_ports -quiet {prdata pready pslverr}]

# Leave 40 % of each period to the logic outside the block
set_input_delay -max [expr {0.4 * $core_period}] -clock clk $core_inputs
set_input_delay -min 50 -clock clk $core_inputs
set_output_delay -max [expr {0.4 * $core_period}] -clock clk $core_outputs
set_output_delay -min 50 -clock clk $core_outputs
set_input_delay -max [expr {0.4 * $apb_period}] -clock pclk $apb_inputs
set_input_delay -min 50 -clock pclk $apb_inputs
set_output_delay -max [expr {0.4 * $apb_period}] -clock pclk $apb_outputs
set_output_delay -min 50 -clock pclk $apb_outputs

# Give the reset ports delays like every other port, and leave their paths
# untimed, because both resets are asynchronous and synchronized inside
set_input_delay -max [expr {0.4 * $core_period}] -clock clk [get_ports rst_n]
set_input_delay -min 50 -clock clk [get_ports rst_n]
set_input_delay -max [expr {0.4 * $apb_period}] -clock pclk [get_ports presetn]
set_input_delay -min 50 -clock pclk [get_ports presetn]
set_false_path -from [get_ports {rst_n presetn}]
