# =============================================================================
# gate_synth.tcl : ASAP7 netlist of the reduced build or a unit
# =============================================================================

set build  [file normalize $::env(GATE_BUILD)]
set models [glob syn/pnr/models/*.v]

# A unit is cut as the layout flow cuts it, from its block for place and route.
# A unit that the flow lays out as its RTL module, with integer parameters
# given in GATE_PARAMS, is read from that module instead.
set params {}
if {[info exists ::env(GATE_PARAMS)]} {
  set params $::env(GATE_PARAMS)
}
if {[info exists ::env(GATE_UNIT)] && $::env(GATE_UNIT) ne ""} {
  set unit $::env(GATE_UNIT)
  if {[llength $params]} {
    set top dtm_$unit
  } else {
    set top dtm_pnr_$unit
  }
} else {
  set unit ""
  set top  dtm_top_reduced
}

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
# The flat netlist of over a million cells is more than Verilator can compile
# in the memory of a shared machine. The hierarchy is kept instead, and the
# identical instances share one module, so each is mapped and compiled once.

yosys read_verilog -lib {*}$models

if {$unit eq ""} {
  yosys read_slang --best-effort-hierarchy --unroll-limit=100000 -DSYNTHESIS -DDTM_RAM_MACROS \
    -f rtl/dtm_reduced.f rtl/dtm_ram_tiles.sv --top $top
  yosys write_rtlil $build/instances.il
  exec syn/share_modules.py $build/instances.il $build/design.il
  file delete $build/instances.il

  yosys design -reset
  yosys read_rtlil $build/design.il
} elseif {[llength $params]} {
  set overrides {}
  foreach param $params {
    lappend overrides -G $param
  }
  yosys read_slang --unroll-limit=100000 -DSYNTHESIS -DDTM_RAM_MACROS -f rtl/dtm_full.f \
    rtl/dtm_ram_tiles.sv {*}$overrides --top $top
} else {
  set block syn/pnr/$top.sv

  # A unit with one instance per port or slice has its block written again
  # for the index asked, because the layout block fixes the index at 0
  if {[info exists ::env(GATE_INDEX)] && $::env(GATE_INDEX) ne ""} {
    set index $::env(GATE_INDEX)
    set handle [open $block]
    set text [read $handle]
    close $handle
    set found [regsub -all {(\.(?:PORT|SLICE)\s*)\(0\)} $text "\\1($index)" text]
    if {$found != 1} {
      error "$block: expected one PORT or SLICE of 0, found $found"
    }
    regsub "module $top\\M" $text "module ${top}_$index" text
    set top   ${top}_$index
    set block $build/$top.sv
    set handle [open $block w]
    puts -nonewline $handle $text
    close $handle
  }

  yosys read_slang --unroll-limit=100000 -DSYNTHESIS -DDTM_RAM_MACROS -f rtl/dtm_full.f \
    rtl/dtm_ram_tiles.sv syn/pnr/dtm_pnr_pkg.sv $block --top $top
}
yosys hierarchy -check -top $top

# -----------------------------------------------------------------------------
# Generic synthesis and mapping
# -----------------------------------------------------------------------------

if {$unit eq ""} {
  yosys synth -top $top -noabc
} else {
  yosys synth -top $top -flatten -noabc
}
foreach lib [lsort [glob [file normalize $::env(GATE_LIB)]/*.lib]] {
  yosys read_liberty -lib $lib
}
yosys dfflibmap {*}$lib_args {*}$dont_use
yosys abc {*}$comb_args {*}$dont_use
yosys setundef -zero
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge

# A generic cell left over would have no PDK model
yosys select -assert-none {t:$*}

# -----------------------------------------------------------------------------
# Reports and netlist
# -----------------------------------------------------------------------------

yosys tee -o $build/area.rpt stat -top $top {*}$lib_args
yosys write_verilog -noattr -noexpr $build/netlist.v

# -----------------------------------------------------------------------------
# Plain netlist for Verilator
# -----------------------------------------------------------------------------
# The PDK's cell models are built from primitives that Verilator cannot read,
# so every cell is replaced by the function of its Liberty view. The cells are
# flattened into the units, and the units keep their hierarchy.

# The plain netlist of an RTL module is renamed, so it can stand beside the
# RTL in one simulation. The ASAP7 netlist keeps the RTL name for Icarus.
if {[llength $params]} {
  yosys rename $top dtm_gate_$unit
}

foreach lib [lsort [glob [file normalize $::env(GATE_LIB)]/*.lib]] {
  yosys read_liberty -overwrite -ignore_miss_func $lib
}
if {$unit eq ""} {
  yosys setattr -mod -set keep_hierarchy 1 dtm_*
}
yosys flatten
yosys opt_clean
yosys select -assert-none t:*_ASAP7_75t_*
yosys write_verilog -noattr $build/plain.v
