# =============================================================================
# reset_timing.tcl : time the buffered reset from clock tree synthesis on
# =============================================================================

reset_path -from [get_ports rst_n]
puts "reset_timing: recovery and removal from rst_n timed from here on"
