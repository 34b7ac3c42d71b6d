# =============================================================================
# synth_unit.tcl : ASAP7 synthesis of one unit of the full build
# =============================================================================

set build  [file normalize $::env(SYN_BUILD)]
set unit   $::env(SYN_UNIT)
set module $::env(SYN_MODULE)
set macro_bits 4096

set constr [open $build/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

set dont_use  {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
# ABC crashes on the merged library when INVBUF comes first, so the libraries
# are read in sorted order
set lib_args  {}
set comb_args {}
foreach lib [lsort [glob [file normalize $::env(SYN_LIB)]/*.lib]] {
  lappend lib_args -liberty $lib
  if {![string match *SEQ* $lib]} {
    lappend comb_args -liberty $lib
  }
}

# -----------------------------------------------------------------------------
# Unit and its hierarchy
# -----------------------------------------------------------------------------

yosys read_rtlil $::env(SYN_DESIGN)
yosys hierarchy -top $module
yosys rename $module $unit

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
# A RAM wrapper over the macro size becomes one black box per shape, named
# dtm_macro_<depth>x<width>, and its pins are given Liberty timing.

yosys memory_collect dtm_ram_1r1w*
yosys select -write $build/rams.txt {dtm_ram_1r1w*/t:$mem_v2}
set file [open $build/rams.txt]
set rams [split [string trim [read $file]] "\n"]
close $file
set shapes {}
foreach line $rams {
  if {$line eq ""} {
    continue
  }
  set slash [string first / $line]
  set ram   [string range $line 0 [expr {$slash - 1}]]
  set cell  [string range $line [expr {$slash + 1}] end]
  set depth [rtlil::get_param -uint $ram $cell SIZE]
  set width [rtlil::get_param -uint $ram $cell WIDTH]
  if {$depth * $width <= $macro_bits} {
    continue
  }
  set macro dtm_macro_${depth}x${width}
  if {[lsearch $shapes $macro] < 0} {
    lappend shapes $macro
    yosys copy $ram $macro
    yosys blackbox $macro
  }
  yosys chtype -map $ram $macro
}
yosys hierarchy -top $unit
source [file join [file dirname [info script]] macro_lib.tcl]
write_macro_lib $build/macros.lib $shapes

# -----------------------------------------------------------------------------
# Generic synthesis and mapping
# -----------------------------------------------------------------------------

yosys synth -top $unit -noabc
foreach lib [lsort [glob [file normalize $::env(SYN_LIB)]/*.lib]] {
  yosys read_liberty -lib $lib
}
yosys dfflibmap {*}$lib_args {*}$dont_use
yosys abc -D 1876 -constr $build/abc.constr {*}$comb_args {*}$dont_use
yosys setundef -zero
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

yosys tee -o $build/area.rpt stat -top $unit {*}$lib_args
yosys write_verilog -noattr -noexpr $build/netlist.v
yosys flatten
yosys write_json $build/flat.json
