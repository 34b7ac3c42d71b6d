// =============================================================================
// dtm_pnr_read_sched.sv : read scheduler block for place and route
// =============================================================================

module dtm_pnr_read_sched
  import dtm_pnr_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic     [Ports-1:0][1:0] rd_req_valid,
    input  rd_req_t  [Ports-1:0][1:0] rd_req,
    output logic     [Ports-1:0][1:0] rd_gnt,
    input  logic     [Banks-1:0]      wk_req_valid,
    input  rd_req_t  [Banks-1:0]      wk_req,
    output logic     [Banks-1:0]      wk_gnt,
    output bank_rd_t [Banks-1:0]      bank_rd,
    output release_t [Banks-1:0]      release_cell
);

  // ---------------------------------------------------------------------------
  // Unpacked unit ports
  // ---------------------------------------------------------------------------

  logic     unit_rd_req_valid[Ports] [2];
  rd_req_t  unit_rd_req      [Ports] [2];
  logic     unit_rd_gnt      [Ports] [2];
  logic     unit_wk_req_valid[Banks];
  rd_req_t  unit_wk_req      [Banks];
  logic     unit_wk_gnt      [Banks];
  bank_rd_t unit_bank_rd     [Banks];
  release_t unit_release_cell[Banks];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    for (genvar slot = 0; slot < 2; slot++) begin : g_slot
      assign unit_rd_req_valid[port][slot] = rd_req_valid[port][slot];
      assign unit_rd_req[port][slot]       = rd_req[port][slot];
      assign rd_gnt[port][slot]            = unit_rd_gnt[port][slot];
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign unit_wk_req_valid[bank] = wk_req_valid[bank];
    assign unit_wk_req[bank]       = wk_req[bank];
    assign wk_gnt[bank]            = unit_wk_gnt[bank];
    assign bank_rd[bank]           = unit_bank_rd[bank];
    assign release_cell[bank]      = unit_release_cell[bank];
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  dtm_read_sched #(
      .CFG      (CFG),
      .rd_req_t (rd_req_t),
      .bank_rd_t(bank_rd_t),
      .release_t(release_t)
  ) u_read_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_req_valid(unit_rd_req_valid),
      .rd_req      (unit_rd_req),
      .rd_gnt      (unit_rd_gnt),
      .wk_req_valid(unit_wk_req_valid),
      .wk_req      (unit_wk_req),
      .wk_gnt      (unit_wk_gnt),
      .bank_rd     (unit_bank_rd),
      .release_cell(unit_release_cell)
  );

endmodule
