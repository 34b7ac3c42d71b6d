// =============================================================================
// dtm_pnr_distributor.sv : write distributor block for place and route
// =============================================================================

module dtm_pnr_distributor
  import dtm_pnr_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic     [     Ports-1:0] wr_req_valid,
    input  wr_req_t  [     Ports-1:0] wr_req,
    output logic     [     Ports-1:0] wr_gnt_valid,
    output cell_id_t [     Ports-1:0] wr_gnt_cell,
    output bank_wr_t [     Banks-1:0] bank_wr,
    output link_wr_t [     Banks-1:0] link_wr,
    input  bank_rd_t [     Banks-1:0] bank_rd,
    input  logic     [     Banks-1:0] wk_free_valid,
    input  rd_req_t  [     Banks-1:0] wk_free,
    input  logic     [     Banks-1:0] rel_free_valid,
    input  rd_req_t  [     Banks-1:0] rel_free,
    output logic     [CellCountW-1:0] free_cells
);

  // ---------------------------------------------------------------------------
  // Unpacked unit ports
  // ---------------------------------------------------------------------------

  logic     unit_wr_req_valid  [Ports];
  wr_req_t  unit_wr_req        [Ports];
  logic     unit_wr_gnt_valid  [Ports];
  cell_id_t unit_wr_gnt_cell   [Ports];
  bank_wr_t unit_bank_wr       [Banks];
  link_wr_t unit_link_wr       [Banks];
  bank_rd_t unit_bank_rd       [Banks];
  logic     unit_wk_free_valid [Banks];
  rd_req_t  unit_wk_free       [Banks];
  logic     unit_rel_free_valid[Banks];
  rd_req_t  unit_rel_free      [Banks];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign unit_wr_req_valid[port] = wr_req_valid[port];
    assign unit_wr_req[port]       = wr_req[port];
    assign wr_gnt_valid[port]      = unit_wr_gnt_valid[port];
    assign wr_gnt_cell[port]       = unit_wr_gnt_cell[port];
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign bank_wr[bank]             = unit_bank_wr[bank];
    assign link_wr[bank]             = unit_link_wr[bank];
    assign unit_bank_rd[bank]        = bank_rd[bank];
    assign unit_wk_free_valid[bank]  = wk_free_valid[bank];
    assign unit_wk_free[bank]        = wk_free[bank];
    assign unit_rel_free_valid[bank] = rel_free_valid[bank];
    assign unit_rel_free[bank]       = rel_free[bank];
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  dtm_distributor #(
      .CFG      (CFG),
      .wr_req_t (wr_req_t),
      .cell_id_t(cell_id_t),
      .bank_wr_t(bank_wr_t),
      .link_wr_t(link_wr_t),
      .bank_rd_t(bank_rd_t),
      .rd_req_t (rd_req_t)
  ) u_distributor (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_req_valid  (unit_wr_req_valid),
      .wr_req        (unit_wr_req),
      .wr_gnt_valid  (unit_wr_gnt_valid),
      .wr_gnt_cell   (unit_wr_gnt_cell),
      .bank_wr       (unit_bank_wr),
      .link_wr       (unit_link_wr),
      .bank_rd       (unit_bank_rd),
      .wk_free_valid (unit_wk_free_valid),
      .wk_free       (unit_wk_free),
      .rel_free_valid(unit_rel_free_valid),
      .rel_free      (unit_rel_free),
      .free_cells    (free_cells)
  );

endmodule
