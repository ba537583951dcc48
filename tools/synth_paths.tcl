# gatesyn script: synthesis of one top and the paths into named endpoints, with and without wires.
# Words: TOP FILE_LIST SDC NETLIST THREADS LIBERTY..; SYNTH_PATHS lists the endpoint pins.
lassign $argv top file_list sdc netlist threads
set libs [lrange $argv 5 end]
if {[llength $libs] == 0} {
  error "synth_paths.tcl: no Liberty file given"
}
if {![info exists ::env(SYNTH_PATHS)] || $::env(SYNTH_PATHS) eq ""} {
  error "synth_paths.tcl: SYNTH_PATHS names no endpoint"
}

set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}

set sources [list]
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "//*" $line] && ![string match "#*" $line]} {
    lappend sources $line
  }
}
close $list_file
set_design_rules -same_polarity
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_KEEP)
}
read_rtl -top $top {*}$sources
link_design $top
read_sdc $sdc
synthesize
write_netlist $netlist

puts "=== results"
report_results
puts "=== estimate"
report_estimate -path_count 1

# An endpoint that is not found ends the run, so a figure never comes from another path
foreach endpoint $::env(SYNTH_PATHS) {
  puts "=== path to $endpoint"
  report_checks -to $endpoint
  puts "=== path to $endpoint without wires"
  report_checks -to $endpoint -no_wires
}
