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
# the slow corner.
set clock_period [get_property [get_clocks clk] period]
set budget [expr {0.30 * $clock_period}]
set outputs [all_outputs]

set late_ports 0
set worst_arrival 0.0
set worst_port none
set path_ends [find_timing_paths -path_delay max -corner $::env(CORNER) -to $outputs \
                 -group_path_count [llength $outputs] -endpoint_path_count 1]
foreach path_end $path_ends {
  set arrival [sta::format_time [[$path_end path] arrival] 6]
  set port [get_full_name [[$path_end path] pin]]
  if {$arrival > $worst_arrival} {
    set worst_arrival $arrival
    set worst_port $port
  }
  if {$arrival > $budget} {
    incr late_ports
    if {$late_ports <= 40} {
      puts [format "late_output %s arrival_ps %.2f budget_ps %.2f" $port $arrival $budget]
    }
  }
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

# COPY DISTANCE
source [file join [file dirname [file normalize [info script]]] copy_distance.tcl]
