# =============================================================================
# macro_place.tcl : register-file macros in two rows along the core
# =============================================================================

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

# The flow reads halo_x and halo_y after this script, so other names are used
lassign $::env(MACRO_PLACE_HALO) halo_width halo_height
set min_channel [expr { round(4.0 * $dbu) }]
set halo_x_dbu [expr { round($halo_width * $dbu) }]
set halo_y_dbu [expr { round($halo_height * $dbu) }]

set rows [$block getRows]
set row_height [[[lindex $rows 0] getSite] getHeight]
set site_width [[[lindex $rows 0] getSite] getWidth]

proc snap { value grid } {
  return [expr { (($value + $grid - 1) / $grid) * $grid }]
}

proc snap_down { value grid } {
  return [expr { ($value / $grid) * $grid }]
}

# -----------------------------------------------------------------------------
# Macro list
# -----------------------------------------------------------------------------
# Sorted by name, the first half holds the lower tile rows of every RAM and the
# second half the upper ones, so each macro of the top row sits above its
# partner in the bottom row and both share the write data between them.

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getType] == "BLOCK" } {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
set count [llength $macros]
set per_row [expr { ($count + 1) / 2 }]

# -----------------------------------------------------------------------------
# Row pitch
# -----------------------------------------------------------------------------
# The pins sit on the left edge of every macro, so each macro leaves a channel
# on its left for the cells that drive and load them. The macros are spread
# over the core width, which gives every channel the same width.

set width 0
set height 0
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set width [expr { max($width, [$master getWidth]) }]
  set height [expr { max($height, [$master getHeight]) }]
}

set core_width [expr { [$core xMax] - [$core xMin] }]
set core_height [expr { [$core yMax] - [$core yMin] }]
set pitch [snap_down [expr { $core_width / $per_row }] $site_width]
set channel [expr { $pitch - $width - 2 * $halo_x_dbu }]

if { $channel < $min_channel } {
  error "macro_place: $count macros leave [expr { $channel / double($dbu) }] um channels"
}
if { 2 * ($height + 2 * $halo_y_dbu) + $row_height > $core_height } {
  error "macro_place: two macro rows do not fit the core height"
}

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
# The top row is flipped so that both rows keep their pins on the left.

set bottom_y [snap [expr { [$core yMin] + $halo_y_dbu }] $row_height]
set top_y [snap_down [expr { [$core yMax] - $halo_y_dbu - $height }] $row_height]

set index 0
foreach entry $macros {
  set inst [lindex $entry 1]
  set column [expr { $index % $per_row }]
  set x [snap [expr { [$core xMin] + $column * $pitch + $halo_x_dbu + $channel }] $site_width]

  if { $index < $per_row } {
    $inst setOrient R0
    $inst setLocation $x $bottom_y
  } else {
    $inst setOrient MX
    $inst setLocation $x $top_y
  }
  $inst setPlacementStatus FIRM
  incr index
}

puts [format "macro_place: %d macros in two rows, %.2f um channels" \
  $count [expr { $channel / double($dbu) }]]

# The flow calls the hierarchical macro placer after this script. Every macro
# is already placed and fixed, so the call is replaced to keep the rows.
proc rtl_macro_placer { args } {
  puts "macro_place: macros fixed by the floorplan script, placer not run"
}
