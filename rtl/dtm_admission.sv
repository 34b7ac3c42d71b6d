// =============================================================================
// dtm_admission.sv : shared-pool admission and buffer accounting
// =============================================================================

module dtm_admission #(
    parameter  dtm_pkg::cfg_t CFG          = dtm_pkg::FULL_CFG,
    parameter  type           adm_req_t    = logic,
    parameter  type           adm_rsp_t    = logic,
    parameter  type           release_t    = logic,
    parameter  type           charge_ret_t = logic,
    parameter  type           drop_event_t = logic,
    parameter  type           rt_cfg_t     = logic,
    localparam int unsigned   Ports        = CFG.ports,
    localparam int unsigned   Banks        = CFG.banks,
    localparam int unsigned   Queues       = dtm_pkg::queues(CFG),
    localparam int unsigned   CellCountW   = dtm_pkg::cell_count_w(CFG)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           adm_req_valid[ Ports],
    input  adm_req_t                       adm_req      [ Ports],
    output logic                           adm_rsp_valid[ Ports],
    output adm_rsp_t                       adm_rsp      [ Ports],
    input  release_t                       release_cell [ Banks],
    input  charge_ret_t                    charge_ret   [ Ports],
    input  logic                           deq_valid    [ Ports],
    output drop_event_t                    drop_event   [ Ports],
    output logic        [  CellCountW-1:0] queue_cells  [Queues],
    output logic        [dtm_pkg::PGS-1:0] xoff         [ Ports],
    input  rt_cfg_t                        cfg
);

  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned Slices = dtm_pkg::slices(CFG);
  localparam int unsigned Groups = CFG.ports * dtm_pkg::PGS;

  typedef struct packed {
    logic                        valid;
    logic                        to_min;
    logic [PortW-1:0]            src;
    logic [dtm_pkg::PG_W-1:0]    pg;
    logic [dtm_pkg::CLASS_W-1:0] tc;
    logic [Ports-1:0]            targets;
    logic [dtm_pkg::CELLS_W-1:0] cells;
  } admit_t;

  // ===========================================================================
  // Deciders
  // ===========================================================================

  admit_t                  admit      [           Ports];
  logic   [CellCountW-1:0] min_used   [          Groups];
  logic   [CellCountW-1:0] shared_used[          Groups];
  logic   [CellCountW-1:0] slice_descs[          Slices];
  logic                    slice_open [          Slices];
  logic   [CellCountW-1:0] pg_limit   [    dtm_pkg::PGS];
  logic   [CellCountW-1:0] class_limit[dtm_pkg::CLASSES];

  for (genvar port = 0; port < Ports; port++) begin : g_decider
    dtm_admission_decider #(
        .CFG         (CFG),
        .adm_req_t   (adm_req_t),
        .adm_rsp_t   (adm_rsp_t),
        .drop_event_t(drop_event_t),
        .admit_t     (admit_t)
    ) u_decider (
        .clk           (clk),
        .rst_n         (rst_n),
        .req_valid     (adm_req_valid[port]),
        .req           (adm_req[port]),
        .rsp_valid     (adm_rsp_valid[port]),
        .rsp           (adm_rsp[port]),
        .drop_event    (drop_event[port]),
        .admit         (admit[port]),
        .min_used      (min_used),
        .shared_used   (shared_used),
        .queue_cells   (queue_cells),
        .slice_open    (slice_open),
        .pg_limit      (pg_limit),
        .class_limit   (class_limit),
        .pg_min        (cfg.pg_min),
        .class_lossless(cfg.class_lossless)
    );
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  dtm_admission_counters #(
      .CFG         (CFG),
      .admit_t     (admit_t),
      .release_t   (release_t),
      .charge_ret_t(charge_ret_t)
  ) u_counters (
      .clk             (clk),
      .rst_n           (rst_n),
      .admit           (admit),
      .release_cell    (release_cell),
      .charge_ret      (charge_ret),
      .deq_valid       (deq_valid),
      .shared_size     (cfg.shared_size),
      .pg_dt_shift     (cfg.pg_dt_shift),
      .queue_dt_shift  (cfg.queue_dt_shift),
      .slice_desc_limit(cfg.slice_desc_limit),
      .min_used        (min_used),
      .shared_used     (shared_used),
      .queue_cells     (queue_cells),
      .slice_descs     (slice_descs),
      .slice_open      (slice_open),
      .pg_limit        (pg_limit),
      .class_limit     (class_limit)
  );

  // Headroom, XOFF and ECN marking are not built, so their registers are
  // left unread.
  // verilator lint_off UNUSEDSIGNAL
  rt_cfg_t cfg_unused;
  assign cfg_unused = cfg;
  // verilator lint_on UNUSEDSIGNAL

  // XOFF held low
  for (genvar port = 0; port < Ports; port++) begin : g_xoff
    assign xoff[port] = '0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The shadow counts are kept from the events alone. Events seen in cycle t
  // are in the counters from t+2, so the shadow is compared one cycle late.

`ifndef SYNTHESIS
  longint cells_now;
  longint queue_now;
  longint descs_now;
  longint cells_event;
  longint queue_event;
  longint descs_event;
  longint cells_shadow;
  longint queue_shadow;
  longint descs_shadow;
  longint cells_shadow_seen;
  longint queue_shadow_seen;
  longint descs_shadow_seen;

  always_comb begin
    cells_now = 0;
    for (int group = 0; group < Groups; group++) begin
      cells_now = cells_now + longint'(min_used[group]) + longint'(shared_used[group]);
    end

    queue_now = 0;
    for (int index = 0; index < Queues; index++) begin
      queue_now = queue_now + longint'(queue_cells[index]);
    end

    descs_now = 0;
    for (int slice = 0; slice < Slices; slice++) begin
      descs_now = descs_now + longint'(slice_descs[slice]);
    end
  end

  always_comb begin
    cells_event = 0;
    queue_event = 0;
    descs_event = 0;

    for (int port = 0; port < Ports; port++) begin
      if (admit[port].valid) begin
        cells_event = cells_event + longint'(admit[port].cells);
        queue_event = queue_event + longint'(admit[port].cells) * $countones(admit[port].targets);
        descs_event = descs_event + longint'($countones(admit[port].targets));
      end
      if (charge_ret[port].valid) begin
        cells_event = cells_event - longint'(charge_ret[port].buf_cells);
        queue_event = queue_event -
            longint'(charge_ret[port].queue_cells) * $countones(charge_ret[port].targets);
        if (charge_ret[port].desc) begin
          descs_event = descs_event - longint'($countones(charge_ret[port].targets));
        end
      end
      if (deq_valid[port]) begin
        descs_event = descs_event - 1;
      end
    end

    for (int bank = 0; bank < Banks; bank++) begin
      if (release_cell[bank].valid && release_cell[bank].buf_cell) begin
        cells_event = cells_event - 1;
      end
      if (release_cell[bank].valid && release_cell[bank].queue_cell) begin
        queue_event = queue_event - 1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_shadow      <= 0;
      queue_shadow      <= 0;
      descs_shadow      <= 0;
      cells_shadow_seen <= 0;
      queue_shadow_seen <= 0;
      descs_shadow_seen <= 0;
    end else begin
      cells_shadow      <= cells_shadow + cells_event;
      queue_shadow      <= queue_shadow + queue_event;
      descs_shadow      <= descs_shadow + descs_event;
      cells_shadow_seen <= cells_shadow;
      queue_shadow_seen <= queue_shadow;
      descs_shadow_seen <= descs_shadow;
    end
  end

  a_cells_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) cells_now == cells_shadow_seen)
  else $error("min plus shared use differs from cells admitted less returned");

  a_queue_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) queue_now == queue_shadow_seen)
  else $error("queue cells differ from cells charged less returned");

  a_descs_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) descs_now == descs_shadow_seen)
  else $error("slice descriptors differ from descriptors charged less returned");
`endif

endmodule
