# gatesyn script: synthesis of one top with its timing reports, for make synth.
# Words: TOP FILE_LIST SDC NETLIST THREADS LIBERTY..; SYNTH_THROUGH may list pin patterns, SYNTH_CACHE
# names a build cache and SYNTH_BUILD_OPTIONS holds options of synthesize.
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
# A line "-f LIST" reads another list, as the layout's list of stand-ins does
proc read_file_list {file_list} {
  set sources [list]
  set list_file [open $file_list]
  foreach line [split [read $list_file] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend sources {*}[read_file_list [string trim [string range $line 3 end]]]
    } else {
      lappend sources $line
    }
  }
  close $list_file
  return $sources
}
set sources [read_file_list $file_list]
set_design_rules -same_polarity
if {[info exists ::env(SYNTH_CACHE)] && $::env(SYNTH_CACHE) ne ""} {
  file mkdir $::env(SYNTH_CACHE)
  set_build_cache $::env(SYNTH_CACHE)
}
# Modules named in SYNTH_KEEP keep the ports of the text and are built once for all their instances
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_KEEP)
}
read_rtl -top $top {*}$sources
link_design $top
read_sdc $sdc

# BUILD
# The netlist is written ahead of the reports, whose path searches on the whole block take minutes.
# SYNTH_BUILD_OPTIONS adds options of synthesize, such as an effort or a goal.
set build_options [list]
if {[info exists ::env(SYNTH_BUILD_OPTIONS)]} {
  set build_options $::env(SYNTH_BUILD_OPTIONS)
}
puts "build options: [expr {[llength $build_options] ? $build_options : {none}}]"
synthesize {*}$build_options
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
puts "=== cells by module"
report_cell_usage

# Paths through named pins, such as the model outputs of a store into the engines. Each word of
# SYNTH_THROUGH is one report, its patterns joined by commas, and gives the four worst endpoints in
# full. A report that names no pin prints no endpoint, which the make target takes as a failure.
if {[info exists ::env(SYNTH_THROUGH)]} {
  foreach pins $::env(SYNTH_THROUGH) {
    puts "=== paths through $pins"
    report_checks -through [split $pins ","] -path_count 4
  }
}
