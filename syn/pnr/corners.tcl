source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Text that a report command prints, as a string
proc report_text {args} {
  sta::redirect_string_begin
  set failed [catch {uplevel 1 $args} message]
  set text [sta::redirect_string_end]
  if {$failed} {
    error $message
  }
  return $text
}

# PARASITICS
# Each corner is timed on the wires that the router laid, so every driver with a load must carry
# the extracted parasitics of its net. A driver without them would be timed as if its net had no
# wire. Drivers with no load (unused macro outputs, say) have no wire to extract and are counted apart.
proc driver_loads {name} {
  set object [get_pins -quiet $name]
  if {$object eq ""} {
    set object [get_ports -quiet $name]
  }
  if {$object eq ""} {
    return -1
  }
  set net [get_nets -quiet -of_objects $object]
  if {$net eq ""} {
    return 0
  }
  set loads 0
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] in {input inout}} {
      incr loads
    }
  }
  foreach port [get_ports -quiet -of_objects $net] {
    if {[get_property $port direction] in {output inout}} {
      incr loads
    }
  }
  return $loads
}
set annotation [report_text report_parasitic_annotation -report_unannotated]
if {![regexp {Found (\d+) unannotated drivers} $annotation -> listed_unannotated]
    || ![regexp {Found (\d+) partially unannotated drivers} $annotation -> listed_partial]} {
  error "parasitic annotation report not understood: $annotation"
}
set unannotated 0
set partial 0
set dangling 0
set section none
set seen 0
foreach text [split $annotation "\n"] {
  if {[regexp {^Found \d+ unannotated drivers} $text]} {
    set section unannotated
  } elseif {[regexp {^Found \d+ partially unannotated drivers} $text]} {
    set section partial
  } elseif {[regexp {^\s+(\S+)\s*$} $text -> name] && $section ne "none"} {
    incr seen
    set loads [driver_loads $name]
    if {$loads == 0} {
      incr dangling
    } else {
      incr $section
      if {$unannotated + $partial <= 20} {
        puts "unannotated_driver $section $name loads $loads"
      }
    }
  }
}
# A driver that the report counts but does not list is counted as without parasitics
if {$seen != $listed_unannotated + $listed_partial} {
  incr unannotated [expr {abs($listed_unannotated + $listed_partial - $seen)}]
}
puts "parasitics unannotated_drivers $unannotated partial_drivers $partial dangling_drivers $dangling"

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts [format "corner %s setup_ws %.2f hold_ws %.2f" $corner $setup $hold]
}

# CLOCK
# The summary holds the clock against the stated period, so that a layout passes only at that clock
set clock_list [all_clocks]
set clock_source_ports {}
foreach clk $clock_list {
  foreach source [get_property $clk sources] {
    lappend clock_source_ports [get_full_name $source]
  }
}
set main_clock [lindex $clock_list 0]
puts [format "clock count %d name %s period_ps %.4f propagated %d sources %s" [llength $clock_list] \
        [get_full_name $main_clock] [get_property $main_clock period] [get_property $main_clock propagated] \
        [join [lsort $clock_source_ports] ,]]

# PORT DELAYS AND EXCEPTIONS
# The constraints as the timer holds them are written out and read back in a separate interpreter
# that only records them. Every port but a clock's source needs its own early (min) and late (max)
# delay for rising and for falling data, and the two differ; a port that the file names in a way
# that does not match is counted as missing. The timing exceptions are counted by kind, so that the
# summary can hold them against the reasons in the SDC.
set constraints_file [file join $::env(OBJECTS_DIR) corners_constraints.sdc]
write_sdc -digits 6 $constraints_file
set constraints [open $constraints_file]
set constraints_text [read $constraints]
close $constraints

set reader [interp create -safe]
interp eval $reader {
  set delays [dict create]
  set exceptions [dict create]
  set odd_delays 0
  set exception_lines {}
  proc objects {kind arguments} {
    set names {}
    foreach arg $arguments {
      if {[string index $arg 0] ne "-"} {
        lappend names {*}$arg
      }
    }
    return [list $kind $names]
  }
  foreach kind {ports pins cells clocks nets} {
    proc get_$kind {args} "objects $kind \$args"
  }
  proc port_delay {kind args} {
    global delays odd_delays
    set sides {min max}
    set edges {rise fall}
    set positional {}
    for {set i 0} {$i < [llength $args]} {incr i} {
      set arg [lindex $args $i]
      switch -- $arg {
        -min { set sides min }
        -max { set sides max }
        -rise { set edges rise }
        -fall { set edges fall }
        -clock - -reference_pin { incr i }
        -add_delay - -clock_fall - -source_latency_included - -network_latency_included {}
        default { lappend positional $arg }
      }
    }
    lassign $positional value objects
    if {[llength $positional] != 2 || [lindex $objects 0] ne "ports"} {
      incr odd_delays
      return
    }
    foreach name [lindex $objects 1] {
      foreach side $sides {
        foreach edge $edges {
          dict lappend delays [list $name $kind.$side.$edge] $value
        }
      }
    }
  }
  proc set_input_delay {args} {
    port_delay input {*}$args
  }
  proc set_output_delay {args} {
    port_delay output {*}$args
  }
  foreach command {set_false_path set_multicycle_path set_max_delay set_min_delay set_disable_timing
                   set_case_analysis set_clock_groups set_logic_zero set_logic_one set_logic_dc
                   set_data_check set_clock_sense set_sense set_clock_gating_check} {
    proc $command {args} "exception $command \$args"
  }
  # An exception is kept as its command and options, each list of objects as KIND:NAME,NAME
  proc exception {command arguments} {
    global exceptions exception_lines
    dict incr exceptions $command
    set words [list $command]
    foreach arg $arguments {
      if {[llength $arg] == 2 && [lindex $arg 0] in {ports pins cells clocks nets}} {
        lappend words "[lindex $arg 0]:[join [lsort [lindex $arg 1]] ,]"
      } else {
        lappend words $arg
      }
    }
    lappend exception_lines [join $words " "]
  }
  proc unknown {args} {
    return ""
  }
}
if {[catch {interp eval $reader $constraints_text} message]} {
  error "written constraints not read back: $message"
}
set delays [interp eval $reader {set delays}]
set exceptions [interp eval $reader {set exceptions}]
set odd_delays [interp eval $reader {set odd_delays}]
set exception_lines [interp eval $reader {set exception_lines}]
interp delete $reader

set checked_ports 0
set missing_ports 0
set same_ports 0
foreach {kind ports} [list input [all_inputs] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    if {$kind eq "input" && $name in $clock_source_ports} {
      continue
    }
    incr checked_ports
    set missing {}
    set same {}
    foreach edge {rise fall} {
      foreach side {min max} {
        if {![dict exists $delays [list $name $kind.$side.$edge]]} {
          lappend missing $side.$edge
        }
      }
      if {[dict exists $delays [list $name $kind.min.$edge]] && [dict exists $delays [list $name $kind.max.$edge]]
          && [lsort -real [dict get $delays [list $name $kind.min.$edge]]]
             eq [lsort -real [dict get $delays [list $name $kind.max.$edge]]]} {
        lappend same $edge
      }
    }
    if {$missing ne {}} {
      incr missing_ports
      if {$missing_ports <= 20} {
        puts "port_delay_missing $kind $name [join $missing ,]"
      }
    }
    if {$same ne {}} {
      incr same_ports
      if {$same_ports <= 20} {
        puts "port_delay_same_min_max $kind $name [join $same ,]"
      }
    }
  }
}
puts [format "port_delays ports %d clock_ports %d missing %d same_min_max %d unread %d" \
        $checked_ports [llength $clock_source_ports] $missing_ports $same_ports $odd_delays]
set exception_line "exceptions"
foreach command [lsort [dict keys $exceptions]] {
  append exception_line " $command [dict get $exceptions $command]"
}
if {[dict size $exceptions] == 0} {
  append exception_line " none"
}
puts $exception_line
foreach exception_text $exception_lines {
  puts "exception $exception_text"
}

# TIMING CHECKS
# The timer's own checks of the constraints: ports without delays, endpoints that no path times,
# register clocks that no clock reaches, loops, and the rest. Each kind runs alone, so that its
# count is known, and a warning that is not understood counts as a fault.
set check_line "timing_checks"
set check_faults 0
foreach check {no_input_delay no_output_delay unconstrained_endpoints no_clock loops multiple_clock
               generated_clocks clock_gating} {
  set check_file [file join $::env(OBJECTS_DIR) corners_check_$check.txt]
  check_setup -$check -verbose > $check_file
  set report [open $check_file]
  set found 0
  set listed 0
  while {[gets $report text] >= 0} {
    if {[regexp {^Warning: There (?:is|are) (\d+) } $text -> count]} {
      incr found $count
    } elseif {[regexp {^Warning} $text]} {
      incr found
      puts "timing_check_unread $check $text"
    } elseif {[regexp {^\s+(\S.*)$} $text -> item] && $listed < 20} {
      incr listed
      puts "timing_check_item $check $item"
    }
  }
  close $report
  append check_line " $check $found"
  incr check_faults $found
}
puts "$check_line faults $check_faults"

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
set timed_ports [dict create]
set path_ends [find_timing_paths -path_delay max -corner $::env(CORNER) -to $outputs \
                 -group_path_count [llength $outputs] -endpoint_path_count 1]
foreach path_end $path_ends {
  set arrival [sta::format_time [[$path_end path] arrival] 6]
  set port [get_full_name [[$path_end path] pin]]
  dict set timed_ports $port 1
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

# An output without a timed path passes only if it holds a constant, which cannot arrive late
set constant_outputs 0
set untimed_outputs 0
foreach port $outputs {
  set name [get_full_name $port]
  if {[dict exists $timed_ports $name]} {
    continue
  }
  set value [sta::pin_sim_logic_value [sta::get_port_pin $port]]
  if {$value in {0 1}} {
    incr constant_outputs
  } else {
    incr untimed_outputs
    if {$untimed_outputs <= 20} {
      puts "untimed_output $name value $value"
    }
  }
}
puts "output_untimed constant $constant_outputs other $untimed_outputs"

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

# ELECTRICAL LIMITS
# Slew, capacitance and fanout against the libraries' limits, counted at each corner for the
# summary line; they are figures, not a pass criterion.
set limit_line "limit_violations"
foreach corner $::env(CORNERS) {
  set limits [report_text report_check_types -max_slew -max_capacitance -max_fanout -violators -corner $corner]
  set kind none
  set counts [dict create slew 0 cap 0 fanout 0]
  foreach text [split $limits "\n"] {
    if {[regexp {^max slew} $text]} {
      set kind slew
    } elseif {[regexp {^max capacitance} $text]} {
      set kind cap
    } elseif {[regexp {^max fanout} $text]} {
      set kind fanout
    } elseif {[regexp {\(VIOLATED\)} $text] && $kind ne "none"} {
      dict incr counts $kind
    }
  }
  dict for {kind count} $counts {
    append limit_line " ${corner}_$kind $count"
  }
}
puts $limit_line

# COPY DISTANCE
source [file join [file dirname [file normalize [info script]]] copy_distance.tcl]

# The summary takes the report as whole only when this line closes it
puts "corner_report complete"
