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

# MODEL WINDOW
# The swap unit has no register on its window, arm and cancel paths, and each model store's cancel_ready_o
# carries the tag compare of the entering crossing, so these paths pass up to three units in one cycle and
# cannot keep the output rule. Each unit on them gets 15% of the period instead: the swap unit's forward and
# response paths and the store's compare must end by 45% of the period, and the arm and cancel pulses, which
# only load the stores' pending flags and targets, by 60%. The units that receive them are timed with those
# later inputs. The ports are found by name, because the unit is only known by its ports here, and the top
# has none of them.
proc mzg_ports_matching {ports patterns} {
  set found [list]
  foreach port $ports {
    foreach pattern $patterns {
      if {[string match $pattern [get_property $port name]]} {
        lappend found $port
        break
      }
    }
  }
  return $found
}

set unit_port_names [list]
foreach port [concat [all_inputs] [all_outputs]] {
  lappend unit_port_names [get_property $port name]
}
set window_early [expr {0.45 * $clock_period}]
set window_late  [expr {0.60 * $clock_period}]

# Model store
if {"cancel_ready_o" in $unit_port_names} {
  set_input_delay  -clock clk -max $window_early [mzg_ports_matching [all_inputs] {rbus_req_i*}]
  set_input_delay  -clock clk -max $window_late [mzg_ports_matching [all_inputs] {swap_arm_i swap_cancel_i swap_target_i*}]
  set_output_delay -clock clk -max [expr {$clock_period - $window_early}] [mzg_ports_matching [all_outputs] {cancel_ready_o}]
}

# Swap unit
if {[lsearch -glob $unit_port_names {swap_cancel_o*}] >= 0} {
  set_input_delay  -clock clk -max $window_early [mzg_ports_matching [all_inputs] {cancel_ready_i*}]
  set_output_delay -clock clk -max [expr {$clock_period - $window_early}] \
    [mzg_ports_matching [all_outputs] {store_req_o* rbus_rsp_o*}]
  set_output_delay -clock clk -max [expr {$clock_period - $window_late}] \
    [mzg_ports_matching [all_outputs] {swap_arm_o* swap_cancel_o* swap_target_o*}]
}

# Register file
if {[lsearch -glob $unit_port_names {model_rsp_i*}] >= 0} {
  set_input_delay -clock clk -max $window_early [mzg_ports_matching [all_inputs] {model_rsp_i*}]
}

# RESET
# rst_n is asynchronous and released through the reset synchronizer, so it carries no timing path.
set_false_path -from [get_ports rst_n]
