// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// The shared type include declares every derived size; each top level uses
// only some of them.
lint_off -rule UNUSEDPARAM -file "*/dtm_types.svh"

// Package functions take the whole configuration struct and read one field of
// it, and the package declares constants that only some builds or testbenches
// use.
lint_off -rule UNUSEDSIGNAL -file "*/dtm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/dtm_pkg.sv"

// The synchronizer chain is reset asynchronously and its last stage drives
// the asynchronous resets of the block, which is its purpose.
lint_off -rule SYNCASYNCNET -file "*/dtm_reset_sync.sv"

// The shadow's own synchronizer needs no copies of its last stage.
lint_off -rule PINCONNECTEMPTY -file "*/dtm_control_shadow.sv" -match "*rst_copy_n*"
