# gatesyn script: synthesis of one top with its timing reports, for make synth.
# Words: TOP FILE_LIST SDC NETLIST THREADS LIBERTY..
lassign $argv top file_list sdc netlist threads
set libs [lrange $argv 5 end]
if {[llength $libs] == 0} {
  error "synth.tcl: no Liberty file given"
}

set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}

# FILE LIST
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
# Modules named in SYNTH_KEEP keep the ports of the text and are built once for all their instances
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_KEEP)
}
read_rtl -top $top {*}$sources
link_design $top
read_sdc $sdc

# BUILD
# The netlist is written ahead of the reports, whose path searches on the whole block take minutes
synthesize
write_netlist $netlist

# REPORTS
puts "=== results"
report_results
puts "=== estimate"
report_estimate -path_count 4
puts "=== worst endpoints"
report_checks -path_count 300 -format end
puts "=== worst paths"
report_checks -path_count 12
puts "=== worst slack"
report_worst_slack -max
