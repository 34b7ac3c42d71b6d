# =============================================================================
# macro_place.tcl : register-file macros in columns on the left
# =============================================================================

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

# The flow reads halo_x and halo_y after this script, so other names are used
lassign $::env(MACRO_PLACE_HALO) halo_width halo_height
set channel [expr { round(8.0 * $dbu) }]
set halo_x_dbu [expr { round($halo_width * $dbu) }]
set halo_y_dbu [expr { round($halo_height * $dbu) }]

set rows [$block getRows]
set row_height [[[lindex $rows 0] getSite] getHeight]
set site_width [[[lindex $rows 0] getSite] getWidth]

# -----------------------------------------------------------------------------
# Column placement
# -----------------------------------------------------------------------------
# The macro pins sit on the left edge, so every macro is mirrored to face the
# standard cells on its right. Each column leaves a routing channel for the
# pins of the column before it.

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getType] == "BLOCK" } {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

proc snap { value grid } {
  return [expr { (($value + $grid - 1) / $grid) * $grid }]
}

set x [snap [expr { [$core xMin] + $halo_x_dbu }] $site_width]
set y [snap [expr { [$core yMin] + $halo_y_dbu }] $row_height]
set column_width 0

foreach entry $macros {
  set inst [lindex $entry 1]
  set width [[$inst getMaster] getWidth]
  set height [[$inst getMaster] getHeight]

  if { $y + $height + $halo_y_dbu > [$core yMax] } {
    set x [snap [expr { $x + $column_width + 2 * $halo_x_dbu + $channel }] $site_width]
    set y [snap [expr { [$core yMin] + $halo_y_dbu }] $row_height]
    set column_width 0
  }
  if { $x + $width + $halo_x_dbu > [$core xMax] } {
    error "macro_place: [llength $macros] macros do not fit the core"
  }

  $inst setOrient MY
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM

  set y [snap [expr { $y + $height + 2 * $halo_y_dbu }] $row_height]
  set column_width [expr { max($column_width, $width) }]
}

puts "macro_place: [llength $macros] macros placed in columns"

# The flow calls the hierarchical macro placer after this script. Every macro
# is already placed and fixed, so the call is replaced to keep the columns.
proc rtl_macro_placer { args } {
  puts "macro_place: macros fixed by the floorplan script, placer not run"
}
