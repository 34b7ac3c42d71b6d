# =============================================================================
# port_kinds.tcl : coarse netlist of one layout partition for port checks
# =============================================================================

yosys -import

set unit  $::env(PNR_UNIT)
set out   $::env(PORT_KINDS_OUT)
set dir   [file dirname [info script]]
set block [regsub {_main$} $unit ""]
if {$unit eq "ingress_intake"} {
  set block ingress
}
set ::env(DESIGN_NICKNAME) dtm_$unit

yosys read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  --unroll-limit=100000 -f rtl/dtm_full.f $dir/dtm_pnr_pkg.sv \
  $dir/dtm_pnr_$block.sv --top dtm_pnr_$block
yosys hierarchy -top dtm_pnr_$block
yosys proc

# Same cut as the layout's synthesis hook
set hooks {control_main control_cut.tcl qm_slice_main qm_slice_cut.tcl
           ingress_main ingress_cut.tcl ingress_intake ingress_cut.tcl
           admission_main admission_cut.tcl}
if {[dict exists $hooks $unit]} {
  source [file join $dir [dict get $hooks $unit]]
}

yosys flatten
yosys opt_clean
yosys write_json $out
