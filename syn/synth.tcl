# =============================================================================
# synth.tcl : ASAP7 synthesis of the full build for timing
# =============================================================================
# RAMs over 4,096 bits stay as black boxes, because the flow maps them to
# macros. Paths into and out of them are not timed here.

set build $::env(SYN_BUILD)

set constr [open $build/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
set libs      [glob $build/lib/*.lib]
set lib_args  {}
set comb_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
  if {![string match *SEQ* $lib]} {
    lappend comb_args -liberty $lib
  }
}

yosys read_slang --best-effort-hierarchy --unroll-limit=100000 -DSYNTHESIS -f $::env(SYN_FILES) --top $::env(SYN_TOP)
yosys hierarchy -check -top $::env(SYN_TOP)
yosys synth -top $::env(SYN_TOP) -run begin:fine

# Split memories into macros and flops
yosys select -write $build/mems.txt t:\$mem_v2
set file [open $build/mems.txt]
set macros {}
foreach line [split [string trim [read $file]] "\n"] {
  set parts [split $line /]
  set module [lindex $parts 0]
  set cell [join [lrange $parts 1 end] /]
  set bits [expr {[rtlil::get_param -uint $module $cell SIZE] * [rtlil::get_param -uint $module $cell WIDTH]}]
  if {$bits > 4096} {
    lappend macros $line
  }
}
close $file
set index 0
foreach line $macros {
  yosys submod -name dtm_macro_$index $line
  yosys blackbox dtm_macro_$index
  incr index
}
yosys synth -top $::env(SYN_TOP) -run fine:check

foreach lib $libs {
  yosys read_liberty -lib $lib
}
yosys dfflibmap {*}$lib_args -dont_use *x1p*_ASAP7*
yosys abc -D 1876 -constr $build/abc.constr {*}$comb_args -dont_use *x1p*_ASAP7*
yosys setundef -zero
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge
yosys tee -o $build/area.rpt stat {*}$lib_args
yosys write_verilog -noattr -noexpr $build/netlist.v
