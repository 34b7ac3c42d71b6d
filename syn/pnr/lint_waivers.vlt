// =============================================================================
// lint_waivers.vlt : extra lint waivers for the macro build
// =============================================================================

`verilator_config

// Large RAMs are built from macros in this build, which leaves the behavioral
// array declared for the testbench's hierarchical references but unused.
lint_off -rule UNUSEDSIGNAL -file "*/dtm_ram_1r1w.sv" -match "*'mem'*"

// A block's reset port feeds the unit's flops and the disable condition of
// its assertions, which is not a reset crossing.
lint_off -rule SYNCASYNCNET -file "*/dtm_pnr_*.sv"
