# =============================================================================
# reset_timing.tcl : time the buffered reset from clock tree synthesis on
# =============================================================================

unset_path_exceptions -from [get_ports rst_n]
puts "reset_timing: recovery and removal from rst_n timed from here on"
