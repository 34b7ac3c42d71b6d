# =============================================================================
# cut_ports.tcl : turn a cut submodule's ports into partition ports
# =============================================================================

# The instance is given by its path in the flattened partition top and must
# already be a black box. Kept ports become partition ports named
# <prefix>_<port>. Dropped ports are a clock, a reset or signals that reach
# the other partition directly, and are removed instead of fed through.
proc cut_ports {top instance kept dropped prefix} {
  # Brackets of generate names are escaped, because select reads them as a
  # character class
  set pattern [string map {[ \\[ ] \\]} $instance]
  select -assert-count 1 $top/c:$pattern
  expose -evert -sep __ $top/c:$pattern

  yosys cd $top
  foreach port $kept {
    yosys rename "${instance}__$port" ${prefix}_$port
  }
  yosys cd ..

  foreach port $dropped {
    select -assert-count 1 $top/x:${pattern}__$port
    delete -port $top/x:${pattern}__$port
  }
}
