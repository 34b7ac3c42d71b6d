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
