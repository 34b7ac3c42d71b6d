// =============================================================================
// dtm_pnr_pkg.sv : unit interface types of the reduced build
// =============================================================================

package dtm_pnr_pkg;

  import dtm_pkg::*;

  localparam dtm_pkg::cfg_t CFG = dtm_pkg::REDUCED_CFG;

  // Every block takes some of the derived sizes
  /* verilator lint_off UNUSEDPARAM */
  `include "dtm_types.svh"
  /* verilator lint_on UNUSEDPARAM */

endpackage
