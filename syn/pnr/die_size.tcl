# =============================================================================
# die_size.tcl : lower the utilization until the ports fit
# =============================================================================

if { ![env_var_exists_and_non_empty CORE_UTILIZATION] } {
  return
}

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$block getDbUnitsPerMicron]

# -----------------------------------------------------------------------------
# Port positions
# -----------------------------------------------------------------------------
# Ports stand one track apart (PLACE_PINS_ARGS), on M4 along the side edges and
# M5 along the top and bottom of this platform. The layer variables are not
# kept for the floorplan stage. A tenth is added for the corners.

set port_count [llength [$block getBTerms]]
set pitch_h [expr { [[$tech findLayer M4] getPitch] / double($dbu) }]
set pitch_v [expr { [[$tech findLayer M5] getPitch] / double($dbu) }]
set port_spacing [expr { max($pitch_h, $pitch_v) }]
set perimeter_needed [expr { 1.1 * $port_count * $port_spacing }]

# -----------------------------------------------------------------------------
# Core from utilization
# -----------------------------------------------------------------------------
# The core is sized as initialize_floorplan does: instance area over the
# utilization, width from the aspect ratio.

set design_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set design_area [expr { $design_area + [$master getWidth] * double([$master getHeight]) }]
}
set design_area [expr { $design_area / ($dbu * $dbu) }]

set utilization [expr { $::env(CORE_UTILIZATION) / 100.0 }]
set aspect $::env(CORE_ASPECT_RATIO)
set margin [lindex $::env(CORE_MARGIN) 0]

proc die_perimeter { area aspect margin } {
  set width [expr { sqrt($area / $aspect) }]
  set height [expr { $area / $width }]
  return [expr { 2 * ($width + $height) + 8 * $margin }]
}

set perimeter [die_perimeter [expr { $design_area / $utilization }] $aspect $margin]

# -----------------------------------------------------------------------------
# Port-limited die
# -----------------------------------------------------------------------------

if { $perimeter < $perimeter_needed } {
  set width [expr { ($perimeter_needed - 8 * $margin) / (2 * (1 + $aspect)) }]
  set core_area [expr { $aspect * $width * $width }]
  set percent [expr { floor(1000.0 * $design_area / $core_area) / 10.0 }]
  puts [format "die_size: %d ports need a %.1f um perimeter, utilization %s%% instead of %s%%" \
    $port_count $perimeter_needed $percent $::env(CORE_UTILIZATION)]
  set ::env(CORE_UTILIZATION) $percent
} else {
  puts [format "die_size: %d ports fit the %.1f um perimeter at %s%% utilization" \
    $port_count $perimeter $::env(CORE_UTILIZATION)]
}
