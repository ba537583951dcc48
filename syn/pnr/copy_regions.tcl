# Regions of the store's three copy arrays, sourced after the floorplan (POST_FLOORPLAN_TCL).
# Each copy gets COPY_STRIPES full-height stripes, in the order copy 0, 1, 2, 0, 1, 2 across the
# core, and the gaps between stripes are at least COPY_PITCH_UM wide. The regions are inclusive:
# a copy's cells must stay in its stripes, and other cells may sit there too. Synthesis names
# only the copies' flops after their instance, so the next-value logic of a copy is free to sit
# beside its flops instead of in the gaps.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set pitch_um $::env(COPY_PITCH_UM)
set stripes $::env(COPY_STRIPES)
set fill $::env(COPY_REGION_FILL)
set copy_pattern [format {(^|\.)%s\\?\[([0-2])\\?\]\.%s\.} $::env(COPY_SCOPE) $::env(COPY_INSTANCE)]

# COPY MEMBERS
set members [dict create 0 {} 1 {} 2 {}]
set copy_area [dict create 0 0.0 1 0.0 2 0.0]
foreach inst [$block getInsts] {
  if {![regexp $copy_pattern [$inst getName] -> prefix copy]} {
    continue
  }
  set master [$inst getMaster]
  dict lappend members $copy $inst
  dict set copy_area $copy [expr {[dict get $copy_area $copy] + \
    [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
foreach copy {0 1 2} {
  if {[llength [dict get $members $copy]] == 0} {
    error "copy regions: no cell of copy $copy matches $copy_pattern"
  }
}

# STRIPE WIDTH
set core [$block getCoreArea]
set core_left [$core xMin]
set core_right [$core xMax]
set core_bottom [$core yMin]
set core_top [$core yMax]
set core_height_um [ord::dbu_to_microns [expr {$core_top - $core_bottom}]]
set core_width_um [ord::dbu_to_microns [expr {$core_right - $core_left}]]
set site_width [[[lindex [$block getRows] 0] getSite] getWidth]

set largest_area 0.0
foreach copy {0 1 2} {
  set largest_area [expr {max($largest_area, [dict get $copy_area $copy])}]
}
set stripe_um [expr {$largest_area / $stripes / $fill / $core_height_um}]
set stripe_count [expr {3 * $stripes}]
# Equal gaps, also before the first and after the last stripe
set gap_um [expr {($core_width_um - $stripe_count * $stripe_um) / ($stripe_count + 1)}]
if {$gap_um < $pitch_um} {
  error [format "copy regions: gaps of %.2f um are below the pitch of %.2f um; the core is too narrow" \
           $gap_um $pitch_um]
}
set stripe [expr {int(ceil($stripe_um * $dbu / $site_width)) * $site_width}]
set gap [expr {int(floor($gap_um * $dbu / $site_width)) * $site_width}]

# REGIONS
foreach copy {0 1 2} {
  set region [odb::dbRegion_create $block "copy_$copy"]
  $region setRegionType INCLUSIVE
  dict set regions $copy $region
}
for {set index 0} {$index < $stripe_count} {incr index} {
  set copy [expr {$index % 3}]
  set left [expr {$core_left + $gap + $index * ($stripe + $gap)}]
  odb::dbBox_create [dict get $regions $copy] $left $core_bottom [expr {$left + $stripe}] $core_top
}
foreach copy {0 1 2} {
  set region [dict get $regions $copy]
  foreach inst [dict get $members $copy] {
    $region addInst $inst
  }
  puts [format "copy_region %d cells %d area_um2 %.1f stripes %d stripe_um %.2f gap_um %.2f" $copy \
          [llength [dict get $members $copy]] [dict get $copy_area $copy] $stripes \
          [ord::dbu_to_microns $stripe] [ord::dbu_to_microns $gap]]
}
