# =============================================================================
# elab_check.tcl : netlist checks after reading the design
# =============================================================================
# Fails on a latch, a combinational loop or a multiply driven net. The slang
# frontend ties an undriven net to x, so the netlist is written out for the
# Makefile to search for such ties.

yosys hierarchy -check
yosys proc
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys write_verilog -noattr $::env(ELAB_NETLIST)
yosys stat -width
