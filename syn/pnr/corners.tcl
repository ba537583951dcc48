source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts [format "corner %s setup_ws %.2f hold_ws %.2f" $corner $setup $hold]
}

# OUTPUT ARRIVAL
# A unit is timed with 30% of the period assumed before its inputs, so a path between units
# holds only if the driving unit's outputs arrive within that 30%. Each output is checked at
# the slow corner. The model window's ports keep the later budgets of the MODEL WINDOW section
# of the SDC, and are listed apart.
set clock_period [get_property [get_clocks clk] period]
set budget [expr {0.30 * $clock_period}]
set outputs [all_outputs]

set port_names [list]
foreach port [concat [all_inputs] $outputs] {
  lappend port_names [get_full_name $port]
}
set window_budgets [list]
if {"cancel_ready_o" in $port_names} {
  lappend window_budgets {cancel_ready_o} 0.45
}
if {[lsearch -glob $port_names {swap_cancel_o*}] >= 0} {
  lappend window_budgets {store_req_o* rbus_rsp_o*} 0.45 {swap_arm_o* swap_cancel_o* swap_target_o*} 0.60
}

proc window_class {port window_budgets} {
  set class 0
  foreach {patterns share} $window_budgets {
    foreach pattern $patterns {
      if {[string match $pattern $port]} {
        return $class
      }
    }
    incr class
  }
  return -1
}

set late_ports 0
set worst_arrival 0.0
set worst_port none
set window_count [lrepeat [expr {[llength $window_budgets] / 2}] 0]
set window_worst [lrepeat [expr {[llength $window_budgets] / 2}] 0.0]
set window_worst_port [lrepeat [expr {[llength $window_budgets] / 2}] none]
set window_late [lrepeat [expr {[llength $window_budgets] / 2}] 0]
set path_ends [find_timing_paths -path_delay max -corner $::env(CORNER) -to $outputs \
                 -group_path_count [llength $outputs] -endpoint_path_count 1]
foreach path_end $path_ends {
  set arrival [sta::format_time [[$path_end path] arrival] 6]
  set port [get_full_name [[$path_end path] pin]]
  set class [window_class $port $window_budgets]
  if {$class >= 0} {
    set port_budget [expr {[lindex $window_budgets [expr {2 * $class + 1}]] * $clock_period}]
    lset window_count $class [expr {[lindex $window_count $class] + 1}]
    if {$arrival > [lindex $window_worst $class]} {
      lset window_worst $class $arrival
      lset window_worst_port $class $port
    }
  } else {
    set port_budget $budget
    if {$arrival > $worst_arrival} {
      set worst_arrival $arrival
      set worst_port $port
    }
  }
  if {$arrival > $port_budget} {
    incr late_ports
    if {$class >= 0} {
      lset window_late $class [expr {[lindex $window_late $class] + 1}]
    }
    if {$late_ports <= 40} {
      puts [format "late_output %s arrival_ps %.2f budget_ps %.2f" $port $arrival $port_budget]
    }
  }
}
foreach {patterns share} $window_budgets count $window_count worst $window_worst worst_window_port $window_worst_port \
        late $window_late {
  puts [format "window_outputs budget_ps %.2f ports %d worst_ps %.2f late_ports %d worst_port %s" \
          [expr {$share * $clock_period}] $count $worst $late $worst_window_port]
}
puts [format "output_arrival ports %d timed %d budget_ps %.2f worst_ps %.2f late_ports %d worst_port %s" \
        [llength $outputs] [llength $path_ends] $budget $worst_arrival $late_ports $worst_port]

# ROUTING
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted_nets $unrouted"

# AREA
set cells 0
set area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
puts [format "cells %d area_um2 %.2f" $cells $area]
