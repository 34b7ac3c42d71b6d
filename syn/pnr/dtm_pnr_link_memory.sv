// =============================================================================
// dtm_pnr_link_memory.sv : link memory block for place and route
// =============================================================================

module dtm_pnr_link_memory
  import dtm_pnr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  link_wr_t  [Banks-1:0] link_wr,
    input  bank_wr_t  [Banks-1:0] bank_wr,
    input  bank_rd_t  [Banks-1:0] bank_rd,
    output ptr_ret_t  [Ports-1:0] ptr_ret,
    input  logic      [Ports-1:0] walk_valid,
    input  walk_job_t [Ports-1:0] walk_job,
    output logic      [Ports-1:0] walk_ready,
    input  logic      [Ports-1:0] single_valid,
    input  walk_job_t [Ports-1:0] single_job,
    input  logic      [Banks-1:0] rel_valid,
    input  walk_job_t [Banks-1:0] rel_job,
    output logic      [Banks-1:0] rel_ready,
    output logic      [Banks-1:0] wk_req_valid,
    output rd_req_t   [Banks-1:0] wk_req,
    input  logic      [Banks-1:0] wk_gnt,
    output logic      [Banks-1:0] wk_free_valid,
    output rd_req_t   [Banks-1:0] wk_free,
    output logic      [Banks-1:0] rel_free_valid,
    output rd_req_t   [Banks-1:0] rel_free
);

  // ---------------------------------------------------------------------------
  // Unpacked unit ports
  // ---------------------------------------------------------------------------

  link_wr_t  unit_link_wr       [Banks];
  bank_wr_t  unit_bank_wr       [Banks];
  bank_rd_t  unit_bank_rd       [Banks];
  ptr_ret_t  unit_ptr_ret       [Ports];
  logic      unit_walk_valid    [Ports];
  walk_job_t unit_walk_job      [Ports];
  logic      unit_walk_ready    [Ports];
  logic      unit_single_valid  [Ports];
  walk_job_t unit_single_job    [Ports];
  logic      unit_rel_valid     [Banks];
  walk_job_t unit_rel_job       [Banks];
  logic      unit_rel_ready     [Banks];
  logic      unit_wk_req_valid  [Banks];
  rd_req_t   unit_wk_req        [Banks];
  logic      unit_wk_gnt        [Banks];
  logic      unit_wk_free_valid [Banks];
  rd_req_t   unit_wk_free       [Banks];
  logic      unit_rel_free_valid[Banks];
  rd_req_t   unit_rel_free      [Banks];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign ptr_ret[port]           = unit_ptr_ret[port];
    assign unit_walk_valid[port]   = walk_valid[port];
    assign unit_walk_job[port]     = walk_job[port];
    assign walk_ready[port]        = unit_walk_ready[port];
    assign unit_single_valid[port] = single_valid[port];
    assign unit_single_job[port]   = single_job[port];
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign unit_link_wr[bank]   = link_wr[bank];
    assign unit_bank_wr[bank]   = bank_wr[bank];
    assign unit_bank_rd[bank]   = bank_rd[bank];
    assign unit_rel_valid[bank] = rel_valid[bank];
    assign unit_rel_job[bank]   = rel_job[bank];
    assign rel_ready[bank]      = unit_rel_ready[bank];
    assign wk_req_valid[bank]   = unit_wk_req_valid[bank];
    assign wk_req[bank]         = unit_wk_req[bank];
    assign unit_wk_gnt[bank]    = wk_gnt[bank];
    assign wk_free_valid[bank]  = unit_wk_free_valid[bank];
    assign wk_free[bank]        = unit_wk_free[bank];
    assign rel_free_valid[bank] = unit_rel_free_valid[bank];
    assign rel_free[bank]       = unit_rel_free[bank];
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  dtm_link_memory #(
      .CFG       (CFG),
      .cell_id_t (cell_id_t),
      .link_wr_t (link_wr_t),
      .bank_rd_t (bank_rd_t),
      .bank_wr_t (bank_wr_t),
      .ptr_ret_t (ptr_ret_t),
      .walk_job_t(walk_job_t),
      .rd_req_t  (rd_req_t)
  ) u_link_memory (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_wr       (unit_link_wr),
      .bank_wr       (unit_bank_wr),
      .bank_rd       (unit_bank_rd),
      .ptr_ret       (unit_ptr_ret),
      .walk_valid    (unit_walk_valid),
      .walk_job      (unit_walk_job),
      .walk_ready    (unit_walk_ready),
      .single_valid  (unit_single_valid),
      .single_job    (unit_single_job),
      .rel_valid     (unit_rel_valid),
      .rel_job       (unit_rel_job),
      .rel_ready     (unit_rel_ready),
      .wk_req_valid  (unit_wk_req_valid),
      .wk_req        (unit_wk_req),
      .wk_gnt        (unit_wk_gnt),
      .wk_free_valid (unit_wk_free_valid),
      .wk_free       (unit_wk_free),
      .rel_free_valid(unit_rel_free_valid),
      .rel_free      (unit_rel_free)
  );

endmodule
