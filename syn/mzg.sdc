# Clock and port constraints for the trigger block, ASAP7 units (ps).
set clock_period 2778

create_clock -name clk -period $clock_period [get_ports clk]

# Every input but the clock and the reset is a data input, so the same file serves the top and each unit.
set data_inputs [list]
foreach port [all_inputs] {
  if {[get_property $port name] ni {clk rst_n}} {
    lappend data_inputs $port
  }
}

# PORT DELAYS
# The link words come from the elastic buffers' flops beside the block, so a third of the period is left for the wires.
# The earliest input is taken at 15% of the period, not 5%, because a unit's inputs come from flops on the same clock
# tree, whose insertion delay (about 410 ps in the feature builder) the port would otherwise be timed without. At 5%
# the hold repair of the wide units ran out of buffers on paths that are not short on the chip.
set_input_delay  -clock clk -max [expr {0.30 * $clock_period}] $data_inputs
set_input_delay  -clock clk -min [expr {0.15 * $clock_period}] $data_inputs
# Every unit output must arrive within 30% of the period (the output rule of the design notes), so the
# other 70% is the output delay.
set_output_delay -clock clk -max [expr {0.70 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min [expr {0.05 * $clock_period}] [all_outputs]

# RESET
# rst_n takes the data inputs' delays, so that every port has its own early and late delay.
set_input_delay -clock clk -max [expr {0.30 * $clock_period}] [get_ports rst_n]
set_input_delay -clock clk -min [expr {0.15 * $clock_period}] [get_ports rst_n]
# At the top rst_n is asynchronous and released through the reset synchronizer, so it carries no
# timing path. A unit's rst_n comes from that synchronizer's flop, and this line also leaves the
# recovery and removal of the unit's registers untimed.
set_false_path -from [get_ports rst_n]
