# =============================================================================
# gate_netlist.tcl : netlist in plain logic for Verilator
# =============================================================================
# Every ASAP7 cell is replaced by the function of its Liberty view, because
# the PDK's Verilog models use primitives that Verilator cannot read. The
# register-file macros stay instances of their simulation models.

yosys -import

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz
               OA_RVT_TT_nldm_211120.lib.gz SIMPLE_RVT_TT_nldm_211120.lib.gz
               SEQ_RVT_TT_nldm_220123.lib} {
  read_liberty -overwrite -ignore_miss_func $lib_dir/asap7sc7p5t_$group
}
read_verilog -lib {*}$::env(GATE_MODELS)
read_verilog $::env(GATE_NETLIST)

hierarchy -check -top $::env(GATE_TOP)
flatten
opt_clean

# A cell without a Liberty function stays an empty box, which must not happen
select -assert-none t:*_ASAP7_75t_*
yosys rename $::env(GATE_TOP) dtm_gate_$::env(GATE_UNIT)
write_verilog -noattr $::env(GATE_OUT)
