// =============================================================================
// dtm_pnr_admission.sv : admission block for place and route
// =============================================================================

module dtm_pnr_admission
  import dtm_pnr_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic        [     Ports-1:0]                   adm_req_valid,
    input  adm_req_t    [     Ports-1:0]                   adm_req,
    output logic        [     Ports-1:0]                   adm_rsp_valid,
    output adm_rsp_t    [     Ports-1:0]                   adm_rsp,
    input  release_t    [     Banks-1:0]                   release_cell,
    input  logic        [     Banks-1:0]                   wk_free_valid,
    input  rd_req_t     [     Banks-1:0]                   wk_free,
    input  logic        [     Banks-1:0]                   rel_free_valid,
    input  rd_req_t     [     Banks-1:0]                   rel_free,
    input  charge_ret_t [     Ports-1:0]                   charge_ret,
    input  logic        [     Ports-1:0]                   deq_valid,
    output adm_event_t  [     Ports-1:0]                   adm_event,
    output logic        [    Queues-1:0][  CellCountW-1:0] queue_cells,
    output pg_usage_t   [     Ports-1:0][dtm_pkg::PGS-1:0] pg_usage,
    output logic        [CellCountW-1:0]                   shared_used_total,
    output logic        [     Ports-1:0][dtm_pkg::PGS-1:0] xoff,
    input  rt_cfg_t                                        cfg
);

  // ---------------------------------------------------------------------------
  // Unpacked unit ports
  // ---------------------------------------------------------------------------

  logic                           unit_adm_req_valid [ Ports];
  adm_req_t                       unit_adm_req       [ Ports];
  logic                           unit_adm_rsp_valid [ Ports];
  adm_rsp_t                       unit_adm_rsp       [ Ports];
  release_t                       unit_release_cell  [ Banks];
  logic                           unit_wk_free_valid [ Banks];
  rd_req_t                        unit_wk_free       [ Banks];
  logic                           unit_rel_free_valid[ Banks];
  rd_req_t                        unit_rel_free      [ Banks];
  charge_ret_t                    unit_charge_ret    [ Ports];
  logic                           unit_deq_valid     [ Ports];
  adm_event_t                     unit_adm_event     [ Ports];
  logic        [  CellCountW-1:0] unit_queue_cells   [Queues];
  pg_usage_t                      unit_pg_usage      [ Ports] [dtm_pkg::PGS];
  logic        [dtm_pkg::PGS-1:0] unit_xoff          [ Ports];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign unit_adm_req_valid[port] = adm_req_valid[port];
    assign unit_adm_req[port]       = adm_req[port];
    assign adm_rsp_valid[port]      = unit_adm_rsp_valid[port];
    assign adm_rsp[port]            = unit_adm_rsp[port];
    assign unit_charge_ret[port]    = charge_ret[port];
    assign unit_deq_valid[port]     = deq_valid[port];
    assign adm_event[port]          = unit_adm_event[port];
    assign xoff[port]               = unit_xoff[port];

    for (genvar group = 0; group < dtm_pkg::PGS; group++) begin : g_group
      assign pg_usage[port][group] = unit_pg_usage[port][group];
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign unit_release_cell[bank]   = release_cell[bank];
    assign unit_wk_free_valid[bank]  = wk_free_valid[bank];
    assign unit_wk_free[bank]        = wk_free[bank];
    assign unit_rel_free_valid[bank] = rel_free_valid[bank];
    assign unit_rel_free[bank]       = rel_free[bank];
  end

  for (genvar queue = 0; queue < Queues; queue++) begin : g_queue
    assign queue_cells[queue] = unit_queue_cells[queue];
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  dtm_admission #(
      .CFG         (CFG),
      .adm_req_t   (adm_req_t),
      .adm_rsp_t   (adm_rsp_t),
      .admit_t     (admit_t),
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
      .release_cell     (unit_release_cell),
      .wk_free_valid    (unit_wk_free_valid),
      .wk_free          (unit_wk_free),
      .rel_free_valid   (unit_rel_free_valid),
      .rel_free         (unit_rel_free),
      .charge_ret       (unit_charge_ret),
      .deq_valid        (unit_deq_valid),
      .adm_event        (unit_adm_event),
      .queue_cells      (unit_queue_cells),
      .pg_usage         (unit_pg_usage),
      .shared_used_total(shared_used_total),
      .xoff             (unit_xoff),
      .cfg              (cfg)
  );

endmodule
