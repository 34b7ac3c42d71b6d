// =============================================================================
// dtm_pnr_control_shadow.sv : control shadow registers for place and route
// =============================================================================

module dtm_pnr_control_shadow
  import dtm_pnr_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              wr_valid,
    input  logic    [dtm_pkg::AXIL_ADDR_W-1:2] wr_addr,
    input  logic    [dtm_pkg::AXIL_DATA_W-1:0] wr_data,
    input  logic    [                     3:0] wr_strobe,
    input  logic                              commit,
    input  logic    [dtm_pkg::AXIL_ADDR_W-1:2] rd_addr,
    output logic    [dtm_pkg::AXIL_DATA_W-1:0] rd_word,
    output rt_cfg_t                           cfg,
    output logic                              cfg_commit
);

  dtm_control_shadow #(
      .CFG     (CFG),
      .rt_cfg_t(rt_cfg_t)
  ) u_shadow (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (wr_valid),
      .wr_addr   (wr_addr),
      .wr_data   (wr_data),
      .wr_strobe (wr_strobe),
      .commit    (commit),
      .rd_addr   (rd_addr),
      .rd_word   (rd_word),
      .cfg       (cfg),
      .cfg_commit(cfg_commit)
  );

endmodule
