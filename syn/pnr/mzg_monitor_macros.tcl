# Eleven slot memories of the monitoring block in one row along the top of the core, in pairs
# placed back to back, with slot 10 alone at the right end. The left memory of a pair is
# unmirrored and the right one mirrored, so every pin edge faces a channel of standard-cell
# rows. The channels are 20 um wide, which leaves row segments long enough for tap cells once
# the row halos are cut.
set macro_master fakeram7_2048x39
set macro_width 20.33
set pair_gap 0.54
set channel 20.0
set core_left 2.0
set row_bottom 60.0

set slots [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getName] ne $macro_master} {
    continue
  }
  if {![regexp {g_slot\\?\[(\d+)\\?\]} [$inst getName] -> slot]} {
    error "monitor macros: no slot number in [$inst getName]"
  }
  dict set slots $slot [$inst getName]
}
if {[dict size $slots] != 11} {
  error "monitor macros: found [dict size $slots] memories, expected 11"
}

# PAIRS
set pair_pitch [expr {2 * $macro_width + $pair_gap + $channel}]
foreach slot [lsort -integer [dict keys $slots]] {
  set pair [expr {$slot / 2}]
  set x [expr {$core_left + $channel + $pair * $pair_pitch}]
  if {$slot % 2 == 0} {
    set orient R0
  } else {
    set x [expr {$x + $macro_width + $pair_gap}]
    set orient MY
  }
  place_macro -macro_name [dict get $slots $slot] -location [list $x $row_bottom] -orientation $orient
}
