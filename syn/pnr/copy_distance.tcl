# Smallest distance between two copies of one triplicated bit, sourced by corners.tcl. The flops of
# the copy arrays are matched by their names below the copy instance, and the distance is the gap
# between the two cells' outlines. A unit without COPY_PITCH_UM has no copies to measure.
if {![info exists ::env(COPY_PITCH_UM)] || $::env(COPY_PITCH_UM) eq ""} {
  puts "copy_distance none"
  return
}

set copy_pattern [format {(^|\.)%s\\?\[([0-2])\\?\]\.%s\.} $::env(COPY_SCOPE) $::env(COPY_INSTANCE)]
set bits [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isSequential]} {
    continue
  }
  set name [$inst getName]
  if {![regexp -indices $copy_pattern $name match lead copy_index]} {
    continue
  }
  set copy [string range $name {*}$copy_index]
  # The bit is named by the path around the copy instance, without the cell kind that synthesis adds
  set key "[string range $name 0 [lindex $lead 1]]$::env(COPY_SCOPE)\[*\].$::env(COPY_INSTANCE).[string range $name [expr {[lindex $match 1] + 1}] end]"
  regsub {\$_[A-Z0-9_]+_?$} $key {} key
  set box [$inst getBBox]
  dict set bits $key $copy [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
}

proc outline_gap {a b} {
  lassign $a ax0 ay0 ax1 ay1
  lassign $b bx0 by0 bx1 by1
  set dx [expr {max(0, max($ax0, $bx0) - min($ax1, $bx1))}]
  set dy [expr {max(0, max($ay0, $by0) - min($ay1, $by1))}]
  return [expr {hypot($dx, $dy)}]
}

set triples 0
set incomplete 0
set least -1
set least_bit none
foreach key [dict keys $bits] {
  set copies [dict get $bits $key]
  if {[dict size $copies] != 3} {
    incr incomplete
    if {$incomplete <= 20} {
      puts "copy_incomplete $key copies [lsort [dict keys $copies]]"
    }
    continue
  }
  incr triples
  foreach {first second} {0 1 0 2 1 2} {
    set gap [outline_gap [dict get $copies $first] [dict get $copies $second]]
    if {$least < 0 || $gap < $least} {
      set least $gap
      set least_bit "$key/copies_$first,$second"
    }
  }
}
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
set least_um [expr {$least < 0 ? -1.0 : double($least) / $dbu}]
# The least gap is held against the pitch in database units, so that no rounding of the printed
# figures lets a gap just under the pitch pass
set below_pitch [expr {$least < 0 || $least < $::env(COPY_PITCH_UM) * $dbu}]
puts [format "copy_distance pitch_um %.2f triples %d incomplete %d min_um %.3f below_pitch %d bit %s" \
        $::env(COPY_PITCH_UM) $triples $incomplete $least_um $below_pitch $least_bit]
