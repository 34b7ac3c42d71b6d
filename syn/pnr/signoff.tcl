# =============================================================================
# signoff.tcl : routed nets and worst slack per corner
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set report $::env(REPORTS_DIR)/dtm_signoff.rpt
set out [open $report w]

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted. Power, ground
# and single-pin nets are skipped.

set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] } {
    continue
  }
  if { [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0 } {
    continue
  }
  set pins [expr { [$net getITermCount] + [$net getBTermCount] }]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $out "nets $signal_nets"
puts $out "unrouted $unrouted"

# -----------------------------------------------------------------------------
# Area
# -----------------------------------------------------------------------------
# Utilization counts standard cells and macros over the core, without fill,
# tap and other physical-only cells.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] == "BLOCK" } {
    incr macros
  } elseif { [$master isFiller] || [$master isEndCap] || [string match *TAPCELL* [$master getName]] } {
    continue
  }
  set cell_area [expr { $cell_area + [$master getWidth] * double([$master getHeight]) }]
}
set die [$block getDieArea]
set core [$block getCoreArea]
set die_area [expr { [$die dx] * double([$die dy]) / ($dbu * $dbu) }]
set core_area [expr { [$core dx] * double([$core dy]) / ($dbu * $dbu) }]

puts $out "macros $macros"
puts $out [format "die area %.1f um2 %.2f x %.2f um" $die_area \
  [expr { [$die dx] / double($dbu) }] [expr { [$die dy] / double($dbu) }]]
puts $out [format "utilization %.3f" [expr { $cell_area / ($dbu * $dbu) / $core_area }]]
close $out

# -----------------------------------------------------------------------------
# Worst slack
# -----------------------------------------------------------------------------

set out [open $report a]
foreach corner $::env(CORNERS) {
  foreach {check path_delay} {setup max hold min} {
    set slack [sta::worst_slack -$path_delay -corner $corner]
    puts $out [format "%s %s worst slack %.1f" $check $corner $slack]
  }
}
close $out
