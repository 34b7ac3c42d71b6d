// =============================================================================
// dtm_pnr_mc_refcount.sv : multicast reference counts for place and route
// =============================================================================

module dtm_pnr_mc_refcount
  import dtm_pnr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  bank_wr_t  [Banks-1:0] bank_wr,
    input  logic      [Ports-1:0] mc_done_valid,
    input  walk_job_t [Ports-1:0] mc_done,
    output logic      [Ports-1:0] mc_done_ready,
    output logic      [Banks-1:0] rel_valid,
    output walk_job_t [Banks-1:0] rel_job,
    input  logic      [Banks-1:0] rel_ready
);

  // ---------------------------------------------------------------------------
  // Unpacked unit ports
  // ---------------------------------------------------------------------------

  bank_wr_t  unit_bank_wr      [Banks];
  logic      unit_mc_done_valid[Ports];
  walk_job_t unit_mc_done      [Ports];
  logic      unit_mc_done_ready[Ports];
  logic      unit_rel_valid    [Banks];
  walk_job_t unit_rel_job      [Banks];
  logic      unit_rel_ready    [Banks];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign unit_mc_done_valid[port] = mc_done_valid[port];
    assign unit_mc_done[port]       = mc_done[port];
    assign mc_done_ready[port]      = unit_mc_done_ready[port];
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign unit_bank_wr[bank]   = bank_wr[bank];
    assign rel_valid[bank]      = unit_rel_valid[bank];
    assign rel_job[bank]        = unit_rel_job[bank];
    assign unit_rel_ready[bank] = rel_ready[bank];
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  dtm_mc_refcount #(
      .CFG       (CFG),
      .bank_wr_t (bank_wr_t),
      .walk_job_t(walk_job_t)
  ) u_mc_refcount (
      .clk          (clk),
      .rst_n        (rst_n),
      .bank_wr      (unit_bank_wr),
      .mc_done_valid(unit_mc_done_valid),
      .mc_done      (unit_mc_done),
      .mc_done_ready(unit_mc_done_ready),
      .rel_valid    (unit_rel_valid),
      .rel_job      (unit_rel_job),
      .rel_ready    (unit_rel_ready)
  );

endmodule
