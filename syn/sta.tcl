# =============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# =============================================================================

set build $::env(SYN_BUILD)

foreach lib [glob $build/lib/*.lib] {
  read_liberty $lib
}
read_verilog $build/netlist.v
link_design $::env(SYN_TOP)

create_clock -name clk -period 1876 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max 400 -clock clk $inputs
set_input_delay -min 50 -clock clk $inputs
set_output_delay -max 400 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]
set_load 2 [all_outputs]
set_false_path -from [get_ports rst_n]

report_tns > $build/timing.rpt
report_wns >> $build/timing.rpt
report_checks -path_delay max -group_path_count 2000 -endpoint_path_count 1 -format end >> $build/timing.rpt
report_checks -path_delay max -group_path_count 20 -fields {fanout} -digits 1 > $build/paths.rpt
