# Routed paths into the cells whose names contain the words of PNR_PATH_CELLS, at the slow corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Cell names carry brackets, so they are matched as plain text
foreach key $::env(PNR_PATH_CELLS) {
  set found {}
  foreach cell [get_cells *] {
    if {[string first $key [get_full_name $cell]] >= 0} {
      set found $cell
      break
    }
  }
  if {$found eq {}} {
    error "no cell named like $key"
  }
  puts "=== path to $key"
  report_checks -to $found -fields {fanout capacitance slew} -digits 1 -corner WC -format full
}
