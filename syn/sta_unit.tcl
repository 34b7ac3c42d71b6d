# =============================================================================
# sta_unit.tcl : slow-corner timing of one synthesized unit
# =============================================================================

set build  $::env(SYN_BUILD)
set unit   $::env(SYN_UNIT)
set period      1876
set uncertainty 50

foreach lib [lsort [glob $::env(SYN_LIB)/*.lib]] {
  read_liberty $lib
}
read_liberty $build/macros.lib
read_verilog $build/netlist.v
link_design $unit

create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty $uncertainty [get_clocks clk]

# A reset synchronizer inside a unit drives its reset tree unbuffered, as
# rst_n does, so recovery and removal are left to the timing after placement.
# Paths from rst_n into data pins stay timed and are counted below.
set sta_recovery_removal_checks_enabled 0
set_load 2 [all_outputs]

# -----------------------------------------------------------------------------
# Port delays and reports
# -----------------------------------------------------------------------------

source $build/delays.sdc

# Arrival pass: every output is measured against the edge, and the arrivals
# become the input delays of the receiving units
if {$::env(SYN_PASS) eq "arrival"} {
  set_output_delay 0 -clock clk [all_outputs]
  set required [expr {$period - $uncertainty}]
  set file [open $build/arrivals.txt w]
  foreach port [all_outputs] {
    set slack [get_property $port slack_max]
    set arrival [expr {$slack > $period ? 0.0 : $required - $slack}]
    puts $file "[get_full_name $port] [format %.1f $arrival]"
  }
  close $file
  exit
}

set file [open $build/timing.rpt w]
puts $file "wns [format %.1f [sta::worst_slack -max]]"
puts $file "tns [format %.1f [sta::total_negative_slack -max]]"
puts $file "violations [sta::endpoint_violation_count max]"
set worst [find_timing_paths -path_delay max]
if {[llength $worst] == 0} {
  puts $file "startpoint none"
  puts $file "endpoint none"
} else {
  set path_end [lindex $worst 0]
  puts $file "startpoint [get_full_name [get_property $path_end startpoint]]"
  puts $file "endpoint [get_full_name [get_property $path_end endpoint]]"
}
set reset_paths [find_timing_paths -from [get_ports -quiet rst_n] -path_delay max \
  -group_path_count 1000 -endpoint_path_count 1]
puts $file "reset_data_paths [llength $reset_paths]"
close $file

report_checks -from [get_ports -quiet rst_n] -path_delay max -group_path_count 10 \
  -endpoint_path_count 1 -digits 1 > $build/reset_paths.rpt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $build/paths.rpt
