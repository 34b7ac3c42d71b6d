# =============================================================================
# gate_synth.tcl : ASAP7 netlist of the whole reduced build
# =============================================================================

set build  [file normalize $::env(GATE_BUILD)]
set top    dtm_top_reduced
set models [glob syn/pnr/models/*.v]

set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
set lib_args  {}
set comb_args {}
foreach lib [lsort [glob [file normalize $::env(GATE_LIB)]/*.lib]] {
  lappend lib_args -liberty $lib
  if {![string match *SEQ* $lib]} {
    lappend comb_args -liberty $lib
  }
}

# -----------------------------------------------------------------------------
# Design with register-file macros as black boxes
# -----------------------------------------------------------------------------

yosys read_verilog -lib {*}$models
yosys read_slang --unroll-limit=100000 -DSYNTHESIS -DDTM_RAM_MACROS \
  -f rtl/dtm_reduced.f rtl/dtm_ram_tiles.sv --top $top
yosys hierarchy -check -top $top

# -----------------------------------------------------------------------------
# Generic synthesis and mapping
# -----------------------------------------------------------------------------
# Every module is mapped on its own, so the shared instances are mapped once,
# and the hierarchy is flattened only at the end.

yosys synth -top $top -noabc
foreach lib [lsort [glob [file normalize $::env(GATE_LIB)]/*.lib]] {
  yosys read_liberty -lib $lib
}
yosys dfflibmap {*}$lib_args {*}$dont_use
yosys abc {*}$comb_args {*}$dont_use
yosys setundef -zero
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys flatten
yosys opt_clean -purge

# A generic cell left over would have no PDK model
yosys select -assert-none {t:$*}

# -----------------------------------------------------------------------------
# Reports and netlist
# -----------------------------------------------------------------------------

yosys tee -o $build/area.rpt stat -top $top {*}$lib_args
yosys write_verilog -noattr -noexpr $build/netlist.v
