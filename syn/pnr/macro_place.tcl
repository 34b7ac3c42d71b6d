# =============================================================================
# macro_place.tcl : register-file macros in two facing rows
# =============================================================================

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

proc to_dbu { microns } {
  return [expr { round($microns * [[ord::get_db_block] getDbUnitsPerMicron]) }]
}

proc to_um { value } {
  return [expr { $value / double([[ord::get_db_block] getDbUnitsPerMicron]) }]
}

# The flow reads halo_x and halo_y after this script, so other names are used
lassign $::env(MACRO_PLACE_HALO) halo_width halo_height
set halo_x [to_dbu $halo_width]
set halo_y [to_dbu $halo_height]
set rows_halo [to_dbu $::env(MACRO_ROWS_HALO_X)]

set core_x [$core xMin]
set core_y [$core yMin]
set core_width [expr { [$core xMax] - $core_x }]
set core_height [expr { [$core yMax] - $core_y }]

set first_row [lindex [$block getRows] 0]
set site_width [[$first_row getSite] getWidth]
set row_height [[$first_row getSite] getHeight]

# -----------------------------------------------------------------------------
# Grids
# -----------------------------------------------------------------------------
# Every macro pin is a short M4 stub on the left edge. A pin is reached only
# when its centre lies on an M4 track and, for a via from above, on an M5
# track, so the origin of every macro is chosen on those grids as well as on
# the placement sites and rows.

proc track_pattern { layer_name axis } {
  set block [ord::get_db_block]
  set layer [[[ord::get_db] getTech] findLayer $layer_name]
  set grid [$block findTrackGrid $layer]
  lassign [$grid getGridPattern$axis 0] origin count step
  return [list $origin $step]
}

lassign [track_pattern M4 Y] m4_origin m4_step
lassign [track_pattern M5 X] m5_origin m5_step

proc on_grid { value origin step } {
  return [expr { (($value - $origin) % $step + $step) % $step == 0 }]
}

# Centre of the first signal pin relative to the lower-left corner of the
# macro in the given orientation
proc pin_offset { inst orient } {
  $inst setOrient $orient
  $inst setLocation 0 0
  set box [$inst getBBox]
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getSigType] == "SIGNAL" } {
      set pin [$iterm getBBox]
      return [list [expr { ([$pin xMin] + [$pin xMax]) / 2 - [$box xMin] }] \
                   [expr { ([$pin yMin] + [$pin yMax]) / 2 - [$box yMin] }]]
    }
  }
  error "macro_place: [$inst getName] has no signal pin"
}

# Largest x at or below the given one on the site grid with the pin on an M5
# track, and the same for y on the rows and M4 tracks
proc grid_x { x pin_x } {
  global core_x site_width m5_origin m5_step
  set x [expr { $core_x + (($x - $core_x) / $site_width) * $site_width }]
  for { set step 0 } { $step < $m5_step } { incr step } {
    if { [on_grid [expr { $x + $pin_x }] $m5_origin $m5_step] } {
      return $x
    }
    incr x -$site_width
  }
  error "macro_place: no site column puts the pins on M5 tracks"
}

# Rows are searched upwards from the given y, or downwards with a step of -1
proc grid_y { y pin_y direction } {
  global core_y row_height m4_origin m4_step
  set y [expr { $core_y + (($y - $core_y) / $row_height) * $row_height }]
  if { $direction > 0 && $y < $core_y } {
    incr y $row_height
  }
  for { set step 0 } { $step < $m4_step } { incr step } {
    if { [on_grid [expr { $y + $pin_y }] $m4_origin $m4_step] } {
      return $y
    }
    incr y [expr { $direction * $row_height }]
  }
  error "macro_place: no row puts the pins on M4 tracks"
}

# -----------------------------------------------------------------------------
# Power straps
# -----------------------------------------------------------------------------
# M5 straps of the platform grid, a VDD and VSS pair every 5.4 um from 0.3 um
# over the core. A pair must not cover the pin edge, and every channel wide
# enough to keep standard-cell rows must hold a whole pair, or the grid cannot
# reach the rows there.

set strap_offset [to_dbu 0.300]
set strap_pitch [to_dbu 5.4]
set strap_pair [to_dbu [expr { 0.12 + 0.072 + 0.12 }]]
set pin_keepout [to_dbu 0.2]

proc strap_covers { low high } {
  global core_x strap_offset strap_pitch strap_pair
  set first [expr { ($low - $core_x - $strap_offset - $strap_pair) / $strap_pitch }]
  for { set index [expr { max(0, $first) }] } { 1 } { incr index } {
    set left [expr { $core_x + $strap_offset + $index * $strap_pitch }]
    if { $left > $high } {
      return 0
    }
    if { $left + $strap_pair > $low } {
      return 1
    }
  }
}

proc strap_inside { low high } {
  global core_x strap_offset strap_pitch strap_pair
  set index [expr { max(0, ($low - $core_x - $strap_offset + $strap_pitch - 1) / $strap_pitch) }]
  set left [expr { $core_x + $strap_offset + $index * $strap_pitch }]
  return [expr { $left + $strap_pair <= $high }]
}

# -----------------------------------------------------------------------------
# Macro list
# -----------------------------------------------------------------------------
# Sorted by name, the first half holds the lower tile rows of every RAM and the
# second half the upper ones, so each macro of the top row sits above its
# partner in the bottom row. They share the write data, and the read select
# between them sits in the middle of the core.

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getType] == "BLOCK" } {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
set count [llength $macros]
set per_row [expr { ($count + 1) / 2 }]

set width 0
set height 0
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set width [expr { max($width, [$master getWidth]) }]
  set height [expr { max($height, [$master getHeight]) }]
}

# -----------------------------------------------------------------------------
# Orientation
# -----------------------------------------------------------------------------
# Read data, write data and addresses lie on the lower half of the pin edge in
# R0. The bottom row is mirrored about the x axis (MX) and the top row kept
# in R0, so both rows turn their read data towards the logic in the middle.
# Both keep the pin edge on the left.

set reference [lindex [lindex $macros 0] 1]
lassign [pin_offset $reference MX] bottom_pin_x bottom_pin_y
lassign [pin_offset $reference R0] top_pin_x top_pin_y

# -----------------------------------------------------------------------------
# Columns
# -----------------------------------------------------------------------------
# Each macro stands at the right of its column with half the halo behind it,
# too little for a row, and the channel for the cells that drive and load its
# pins is on its left.

set pitch [expr { $core_width / $per_row }]
set slot_x [expr { $pitch - $width - $halo_x / 2 }]

# Rows in a channel start the rows' halo away from each macro
proc rows_powered { low high } {
  global rows_halo
  set low [expr { $low + $rows_halo }]
  set high [expr { $high - $rows_halo }]
  return [expr { $high <= $low || [strap_inside $low $high] }]
}

# A column moves left by sites until its pin edge is clear of the straps and
# the channel on its left is either empty or strapped.
set columns {}
set left_edge $core_x
set row_edge [expr { $core_x - $rows_halo }]
set narrowest $core_width
for { set column 0 } { $column < $per_row } { incr column } {
  set x [grid_x [expr { $core_x + $column * $pitch + $slot_x }] $bottom_pin_x]
  set tries 0
  while { [strap_covers [expr { $x - $pin_keepout }] [expr { $x + $pin_keepout }]] ||
          ![rows_powered $row_edge $x] } {
    set x [grid_x [expr { $x - 1 }] $bottom_pin_x]
    if { [incr tries] > 256 || $x < $left_edge } {
      error [format "macro_place: no place for column %d near %.3f um" $column [to_um $x]]
    }
  }
  lappend columns $x
  set narrowest [expr { min($narrowest, $x - $left_edge) }]
  set left_edge [expr { $x + $width }]
  set row_edge $left_edge
}

if { ![rows_powered $left_edge [expr { [$core xMax] + $rows_halo }]] } {
  error "macro_place: rows right of the last column hold no power strap"
}
if { $narrowest < $halo_x + [to_dbu 4.0] } {
  error [format "macro_place: %d macros leave %.2f um channels" $count [to_um $narrowest]]
}

# -----------------------------------------------------------------------------
# Rows
# -----------------------------------------------------------------------------

set bottom_y [grid_y [expr { $core_y + $halo_y + $row_height - 1 }] $bottom_pin_y 1]
set top_y [grid_y [expr { [$core yMax] - $halo_y - $height }] $top_pin_y -1]
if { $top_y - $bottom_y - $height < 2 * $halo_y + $row_height } {
  error "macro_place: two macro rows do not fit the core height"
}

set index 0
foreach entry $macros {
  set inst [lindex $entry 1]
  set x [lindex $columns [expr { $index % $per_row }]]
  if { $index < $per_row } {
    $inst setOrient MX
    $inst setLocation $x $bottom_y
  } else {
    $inst setOrient R0
    $inst setLocation $x $top_y
  }
  $inst setPlacementStatus FIRM
  incr index
}

puts [format "macro_place: %d macros in two rows, pitch %.3f um, narrowest channel %.3f um" \
  $count [to_um $pitch] [to_um $narrowest]]
puts [format "macro_place: rows at %.3f and %.3f um" [to_um $bottom_y] [to_um $top_y]]

# The flow calls the hierarchical macro placer after this script. Every macro
# is already placed and fixed, so the call is replaced to keep the rows.
proc rtl_macro_placer { args } {
  puts "macro_place: macros fixed by the floorplan script, placer not run"
}
