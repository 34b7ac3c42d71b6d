// =============================================================================
// dtm_pnr_admission_main.sv : admission deciders, WRED and XOFF
// =============================================================================

module dtm_pnr_admission_main
  import dtm_pnr_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic       [     Ports-1:0]                   adm_req_valid,
    input  adm_req_t   [     Ports-1:0]                   adm_req,
    output logic       [     Ports-1:0]                   adm_rsp_valid,
    output adm_rsp_t   [     Ports-1:0]                   adm_rsp,
    output adm_event_t [     Ports-1:0]                   adm_event,
    output pg_usage_t  [     Ports-1:0][dtm_pkg::PGS-1:0] pg_usage,
    output logic       [CellCountW-1:0]                   shared_used_total,
    output logic       [     Ports-1:0][dtm_pkg::PGS-1:0] xoff,
    input  rt_cfg_t                                        cfg
);

  // ---------------------------------------------------------------------------
  // Unpacked unit ports
  // ---------------------------------------------------------------------------

  logic                           unit_adm_req_valid[ Ports];
  adm_req_t                       unit_adm_req      [ Ports];
  logic                           unit_adm_rsp_valid[ Ports];
  adm_rsp_t                       unit_adm_rsp      [ Ports];
  adm_event_t                     unit_adm_event    [ Ports];
  pg_usage_t                      unit_pg_usage     [ Ports] [dtm_pkg::PGS];
  logic        [dtm_pkg::PGS-1:0] unit_xoff         [ Ports];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign unit_adm_req_valid[port] = adm_req_valid[port];
    assign unit_adm_req[port]       = adm_req[port];
    assign adm_rsp_valid[port]      = unit_adm_rsp_valid[port];
    assign adm_rsp[port]            = unit_adm_rsp[port];
    assign adm_event[port]          = unit_adm_event[port];
    assign xoff[port]               = unit_xoff[port];

    for (genvar group = 0; group < dtm_pkg::PGS; group++) begin : g_group
      assign pg_usage[port][group] = unit_pg_usage[port][group];
    end
  end

  // ---------------------------------------------------------------------------
  // Ports of the counters partition
  // ---------------------------------------------------------------------------
  // Releases, returns, dequeues and walker frees reach only the counters, and
  // the queue counts leave the unit from there. They are tied off or left
  // open here. The counters are cut out by admission_cut.tcl before
  // synthesis, which also drops these nets from the partition ports.

  release_t                     idle_release_cell [ Banks];
  logic                         idle_wk_free_valid[ Banks];
  rd_req_t                      idle_wk_free      [ Banks];
  charge_ret_t                  idle_charge_ret   [ Ports];
  logic                         idle_deq_valid    [ Ports];
  logic        [CellCountW-1:0] unused_queue_cells[Queues];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_idle_bank
    assign idle_release_cell[bank]  = '0;
    assign idle_wk_free_valid[bank] = 1'b0;
    assign idle_wk_free[bank]       = '0;
  end

  for (genvar port = 0; port < Ports; port++) begin : g_idle_port
    assign idle_charge_ret[port] = '0;
    assign idle_deq_valid[port]  = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  dtm_admission #(
      .CFG         (CFG),
      .adm_req_t   (adm_req_t),
      .adm_rsp_t   (adm_rsp_t),
      .release_t   (release_t),
      .rd_req_t    (rd_req_t),
      .charge_ret_t(charge_ret_t),
      .adm_event_t (adm_event_t),
      .pg_usage_t  (pg_usage_t),
      .rt_cfg_t    (rt_cfg_t)
  ) u_admission (
      .clk              (clk),
      .rst_n            (rst_n),
      .adm_req_valid    (unit_adm_req_valid),
      .adm_req          (unit_adm_req),
      .adm_rsp_valid    (unit_adm_rsp_valid),
      .adm_rsp          (unit_adm_rsp),
      .release_cell     (idle_release_cell),
      .wk_free_valid    (idle_wk_free_valid),
      .wk_free          (idle_wk_free),
      .charge_ret       (idle_charge_ret),
      .deq_valid        (idle_deq_valid),
      .adm_event        (unit_adm_event),
      .queue_cells      (unused_queue_cells),
      .pg_usage         (unit_pg_usage),
      .shared_used_total(shared_used_total),
      .xoff             (unit_xoff),
      .cfg              (cfg)
  );

endmodule
