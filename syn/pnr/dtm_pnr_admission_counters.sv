// =============================================================================
// dtm_pnr_admission_counters.sv : admission usage counters for place and route
// =============================================================================

module dtm_pnr_admission_counters
  import dtm_pnr_pkg::*;
#(
    localparam int unsigned PGS     = dtm_pkg::PGS,
    localparam int unsigned Classes = dtm_pkg::CLASSES
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  admit_t      [     Ports-1:0]                                 admit,
    input  release_t    [     Banks-1:0]                                 release_cell,
    input  logic        [     Banks-1:0]                                 wk_free_valid,
    input  rd_req_t     [     Banks-1:0]                                 wk_free,
    input  logic        [     Banks-1:0]                                 rel_free_valid,
    input  rd_req_t     [     Banks-1:0]                                 rel_free,
    input  charge_ret_t [     Ports-1:0]                                 charge_ret,
    input  logic        [     Ports-1:0]                                 deq_valid,
    input  logic        [CellCountW-1:0]                                 shared_size,
    input  logic        [       PGS-1:0][           2:0]                 pg_dt_shift,
    input  logic        [   Classes-1:0][           2:0]                 queue_dt_shift,
    input  logic        [          15:0]                                 slice_desc_limit,
    input  logic        [          15:0]                                 port_desc_limit,
    input  logic        [          15:0]                                 desc_reserve,
    output logic        [     Ports-1:0][       PGS-1:0][CellCountW-1:0] min_used,
    output logic        [     Ports-1:0][       PGS-1:0][CellCountW-1:0] shared_used,
    output logic        [     Ports-1:0][       PGS-1:0][CellCountW-1:0] headroom_used,
    output logic        [    Queues-1:0][CellCountW-1:0]                 queue_cells,
    output logic        [    Slices-1:0]                                 slice_open,
    output logic        [     Ports-1:0]                                 port_open,
    output logic                                                         desc_low,
    output logic        [CellCountW-1:0]                                 shared_total,
    output logic        [       PGS-1:0][CellCountW-1:0]                 pg_limit,
    output logic        [   Classes-1:0][CellCountW-1:0]                 class_limit
);

  // ---------------------------------------------------------------------------
  // Unpacked unit ports
  // ---------------------------------------------------------------------------
  // The descriptor counts leave the counters only for the unit's assertions,
  // so they are no partition ports.

  admit_t                       unit_admit        [ Ports];
  release_t                     unit_release_cell [ Banks];
  logic                         unit_wk_free_valid[ Banks];
  rd_req_t                      unit_wk_free      [ Banks];
  logic                         unit_rel_free_valid [ Banks];
  rd_req_t                      unit_rel_free     [ Banks];
  charge_ret_t                  unit_charge_ret   [ Ports];
  logic                         unit_deq_valid    [ Ports];
  logic        [CellCountW-1:0] unit_min_used     [ Ports] [PGS];
  logic        [CellCountW-1:0] unit_shared_used  [ Ports] [PGS];
  logic        [CellCountW-1:0] unit_headroom_used[ Ports] [PGS];
  logic        [CellCountW-1:0] unit_queue_cells  [Queues];
  logic        [CellCountW-1:0] unit_slice_descs  [Slices];
  logic        [CellCountW-1:0] unit_port_descs   [ Ports];
  logic                         unit_slice_open   [Slices];
  logic                         unit_port_open    [ Ports];
  logic        [CellCountW-1:0] unit_pg_limit     [   PGS];
  logic        [CellCountW-1:0] unit_class_limit  [Classes];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign unit_admit[port]      = admit[port];
    assign unit_charge_ret[port] = charge_ret[port];
    assign unit_deq_valid[port]  = deq_valid[port];
    assign port_open[port]       = unit_port_open[port];

    for (genvar group = 0; group < PGS; group++) begin : g_group
      assign min_used[port][group]      = unit_min_used[port][group];
      assign shared_used[port][group]   = unit_shared_used[port][group];
      assign headroom_used[port][group] = unit_headroom_used[port][group];
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign unit_release_cell[bank]  = release_cell[bank];
    assign unit_wk_free_valid[bank] = wk_free_valid[bank];
    assign unit_wk_free[bank]       = wk_free[bank];
    assign unit_rel_free_valid[bank] = rel_free_valid[bank];
    assign unit_rel_free[bank]       = rel_free[bank];
  end

  for (genvar queue = 0; queue < Queues; queue++) begin : g_queue
    assign queue_cells[queue] = unit_queue_cells[queue];
  end

  for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
    assign slice_open[slice]  = unit_slice_open[slice];
  end

  for (genvar group = 0; group < PGS; group++) begin : g_limit
    assign pg_limit[group] = unit_pg_limit[group];
  end

  for (genvar tc = 0; tc < Classes; tc++) begin : g_class
    assign class_limit[tc] = unit_class_limit[tc];
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  dtm_admission_counters #(
      .CFG         (CFG),
      .admit_t     (admit_t),
      .release_t   (release_t),
      .rd_req_t    (rd_req_t),
      .charge_ret_t(charge_ret_t)
  ) u_counters (
      .clk             (clk),
      .rst_n           (rst_n),
      .admit           (unit_admit),
      .release_cell    (unit_release_cell),
      .wk_free_valid   (unit_wk_free_valid),
      .wk_free         (unit_wk_free),
      .rel_free_valid     (unit_rel_free_valid),
      .rel_free        (unit_rel_free),
      .charge_ret      (unit_charge_ret),
      .deq_valid       (unit_deq_valid),
      .shared_size     (shared_size),
      .pg_dt_shift     (pg_dt_shift),
      .queue_dt_shift  (queue_dt_shift),
      .slice_desc_limit(slice_desc_limit),
      .port_desc_limit (port_desc_limit),
      .desc_reserve    (desc_reserve),
      .min_used        (unit_min_used),
      .shared_used     (unit_shared_used),
      .headroom_used   (unit_headroom_used),
      .queue_cells     (unit_queue_cells),
      .slice_descs     (unit_slice_descs),
      .port_descs      (unit_port_descs),
      .slice_open      (unit_slice_open),
      .port_open       (unit_port_open),
      .desc_low        (desc_low),
      .shared_total    (shared_total),
      .pg_limit        (unit_pg_limit),
      .class_limit     (unit_class_limit)
  );

endmodule
