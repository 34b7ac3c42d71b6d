# =============================================================================
# macro_lib.tcl : Liberty timing of the RAM macro black boxes
# =============================================================================
# The figures are those of the ASAP7 fakeram7 macros (fakeram7_2048x39 and
# fakeram7_256x256 give the same ones). Those libraries have a single corner,
# so their figures stand for the slow corner here.

set macro_clk_to_q    218
set macro_setup       50
set macro_pin_cap     5
set macro_clk_cap     25

proc macro_timing_in {file} {
  global macro_setup
  puts $file "      timing () \{"
  puts $file "        related_pin : \"clk\";"
  puts $file "        timing_type : setup_rising;"
  puts $file "        rise_constraint (scalar) \{ values (\"$macro_setup\"); \}"
  puts $file "        fall_constraint (scalar) \{ values (\"$macro_setup\"); \}"
  puts $file "      \}"
}

proc macro_pin {file kind name width} {
  global macro_clk_to_q macro_pin_cap
  if {$width > 1} {
    puts $file "    bus ($name) \{"
    puts $file "      bus_type : bus_$width;"
  } else {
    puts $file "    pin ($name) \{"
  }
  if {$kind eq "in"} {
    puts $file "      direction : input;"
    puts $file "      capacitance : $macro_pin_cap;"
    macro_timing_in $file
  } else {
    puts $file "      direction : output;"
    puts $file "      max_capacitance : 500;"
    puts $file "      timing () \{"
    puts $file "        related_pin : \"clk\";"
    puts $file "        timing_type : rising_edge;"
    puts $file "        timing_sense : non_unate;"
    puts $file "        cell_rise (scalar) \{ values (\"$macro_clk_to_q\"); \}"
    puts $file "        cell_fall (scalar) \{ values (\"$macro_clk_to_q\"); \}"
    puts $file "        rise_transition (macro_slew) \{ index_1 (\"5, 500\"); values (\"9, 227\"); \}"
    puts $file "        fall_transition (macro_slew) \{ index_1 (\"5, 500\"); values (\"9, 227\"); \}"
    puts $file "      \}"
  }
  puts $file "    \}"
}

proc address_width {depth} {
  set bits 1
  while {(1 << $bits) < $depth} {
    incr bits
  }
  return $bits
}

# Shapes are named dtm_macro_<depth>x<width>
proc write_macro_lib {path shapes} {
  global macro_clk_cap
  set widths {}
  foreach macro $shapes {
    regexp {dtm_macro_([0-9]+)x([0-9]+)} $macro -> depth width
    set addr [address_width $depth]
    lappend widths $addr $width
  }
  set file [open $path w]
  puts $file "library (dtm_macros) \{"
  puts $file "  delay_model : table_lookup;"
  puts $file "  time_unit : \"1ps\";"
  puts $file "  voltage_unit : \"1V\";"
  puts $file "  current_unit : \"1mA\";"
  puts $file "  pulling_resistance_unit : \"1kohm\";"
  puts $file "  leakage_power_unit : \"1nW\";"
  puts $file "  capacitive_load_unit (1, ff);"
  puts $file "  nom_process : 1;"
  puts $file "  nom_voltage : 0.63;"
  puts $file "  nom_temperature : 100;"
  puts $file "  lu_table_template (macro_slew) \{"
  puts $file "    variable_1 : total_output_net_capacitance;"
  puts $file "    index_1 (\"5, 500\");"
  puts $file "  \}"
  foreach width [lsort -unique -integer $widths] {
    if {$width > 1} {
      puts $file "  type (bus_$width) \{"
      puts $file "    base_type : array;"
      puts $file "    data_type : bit;"
      puts $file "    bit_width : $width;"
      puts $file "    bit_from : [expr {$width - 1}];"
      puts $file "    bit_to : 0;"
      puts $file "    downto : true;"
      puts $file "  \}"
    }
  }
  foreach macro $shapes {
    regexp {dtm_macro_([0-9]+)x([0-9]+)} $macro -> depth width
    set addr [address_width $depth]
    puts $file "  cell ($macro) \{"
    puts $file "    area : 0;"
    puts $file "    is_macro_cell : true;"
    puts $file "    pin (clk) \{"
    puts $file "      direction : input;"
    puts $file "      capacitance : $macro_clk_cap;"
    puts $file "      clock : true;"
    puts $file "    \}"
    macro_pin $file in wr_en 1
    macro_pin $file in wr_addr $addr
    macro_pin $file in wr_data $width
    macro_pin $file in rd_en 1
    macro_pin $file in rd_addr $addr
    macro_pin $file out rd_data $width
    puts $file "  \}"
  }
  puts $file "\}"
  close $file
}
