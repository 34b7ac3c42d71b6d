// =============================================================================
// dtm_admission.sv : shared-pool admission and buffer accounting
// =============================================================================

module dtm_admission #(
    parameter  dtm_pkg::cfg_t CFG          = dtm_pkg::FULL_CFG,
    parameter  type           adm_req_t    = logic,
    parameter  type           adm_rsp_t    = logic,
    parameter  type           admit_t      = logic,
    parameter  type           release_t    = logic,
    parameter  type           rd_req_t     = logic,
    parameter  type           charge_ret_t = logic,
    parameter  type           adm_event_t  = logic,
    parameter  type           pg_usage_t   = logic,
    parameter  type           rt_cfg_t     = logic,
    localparam int unsigned   Ports        = CFG.ports,
    localparam int unsigned   Banks        = CFG.banks,
    localparam int unsigned   Queues       = dtm_pkg::queues(CFG),
    localparam int unsigned   CellCountW   = dtm_pkg::cell_count_w(CFG)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           adm_req_valid    [ Ports],
    input  adm_req_t                       adm_req          [ Ports],
    output logic                           adm_rsp_valid    [ Ports],
    output adm_rsp_t                       adm_rsp          [ Ports],
    input  release_t                       release_cell     [ Banks],
    input  logic                           wk_free_valid    [ Banks],
    input  rd_req_t                        wk_free          [ Banks],
    input  logic                           rel_free_valid   [ Banks],
    input  rd_req_t                        rel_free         [ Banks],
    input  charge_ret_t                    charge_ret       [ Ports],
    input  logic                           deq_valid        [ Ports],
    output adm_event_t                     adm_event        [ Ports],
    output logic        [  CellCountW-1:0] queue_cells      [Queues],
    output pg_usage_t                      pg_usage         [ Ports][dtm_pkg::PGS],
    output logic        [  CellCountW-1:0] shared_used_total,
    output logic        [dtm_pkg::PGS-1:0] xoff             [ Ports],
    input  rt_cfg_t                        cfg
);

  localparam int unsigned Slices = dtm_pkg::slices(CFG);
  localparam int unsigned PGS = dtm_pkg::PGS;
  localparam int unsigned Classes = dtm_pkg::CLASSES;
  localparam int unsigned WredW = dtm_pkg::WRED_W;

  // Registers read by admission
  typedef struct packed {
    logic [Ports-1:0][dtm_pkg::SPEED_W-1:0] port_speed;
    logic [Classes-1:0]                     class_lossless;
    logic [Classes-1:0]                     class_ecn;
    logic [Classes-1:0][2:0]                queue_dt_shift;
    logic [PGS-1:0][15:0]                   pg_min;
    logic [PGS-1:0][2:0]                    pg_dt_shift;
    logic [PGS-1:0][15:0]                   pg_xoff;
    logic [PGS-1:0][15:0]                   pg_headroom;
    logic [15:0]                            xon_hyst;
    logic [CellCountW-1:0]                  shared_size;
    logic [15:0]                            slice_desc_limit;
    logic [15:0]                            port_desc_limit;
    logic [15:0]                            desc_reserve;
  } adm_cfg_t;

  typedef struct packed {
    logic [Ports-1:0][dtm_pkg::SPEED_W-1:0] port_speed;
    logic [Classes-1:0]                     class_lossless;
    logic [Classes-1:0]                     class_ecn;
    logic [PGS-1:0][15:0]                   pg_min;
    logic [PGS-1:0][15:0]                   pg_headroom;
    logic [15:0]                            slice_desc_limit;
    logic [15:0]                            port_desc_limit;
  } decide_cfg_t;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // The thresholds registered in the counters and the WRED probabilities see
  // the configuration one and two cycles late. The deciders read the copy
  // delayed by two cycles, so every decision uses one configuration.

  adm_cfg_t    cfg_now;
  adm_cfg_t    cfg_late;
  decide_cfg_t cfg_decide;

  always_comb begin
    cfg_now.port_speed       = cfg.port_speed;
    cfg_now.class_lossless   = cfg.class_lossless;
    cfg_now.class_ecn        = cfg.class_ecn;
    cfg_now.queue_dt_shift   = cfg.queue_dt_shift;
    cfg_now.pg_min           = cfg.pg_min;
    cfg_now.pg_dt_shift      = cfg.pg_dt_shift;
    cfg_now.pg_xoff          = cfg.pg_xoff;
    cfg_now.pg_headroom      = cfg.pg_headroom;
    cfg_now.xon_hyst         = cfg.xon_hyst;
    cfg_now.shared_size      = cfg.shared_size;
    cfg_now.slice_desc_limit = cfg.slice_desc_limit;
    cfg_now.port_desc_limit  = cfg.port_desc_limit;
    cfg_now.desc_reserve     = cfg.desc_reserve;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_late   <= '0;
      cfg_decide <= '0;
    end else begin
      cfg_late   <= cfg_now;
      cfg_decide.port_speed       <= cfg_late.port_speed;
      cfg_decide.class_lossless   <= cfg_late.class_lossless;
      cfg_decide.class_ecn        <= cfg_late.class_ecn;
      cfg_decide.pg_min           <= cfg_late.pg_min;
      cfg_decide.pg_headroom      <= cfg_late.pg_headroom;
      cfg_decide.slice_desc_limit <= cfg_late.slice_desc_limit;
      cfg_decide.port_desc_limit  <= cfg_late.port_desc_limit;
    end
  end

  // ===========================================================================
  // Deciders
  // ===========================================================================

  admit_t                    admit        [Ports];
  logic   [CellCountW-1:0]   min_used     [Ports][PGS];
  logic   [CellCountW-1:0]   shared_used  [Ports][PGS];
  logic   [CellCountW-1:0]   headroom_used[Ports][PGS];
  logic   [CellCountW-1:0]   slice_descs  [Slices];
  logic   [CellCountW-1:0]   port_descs   [Ports];
  logic                      slice_open   [Slices];
  logic                      port_open    [Ports];
  logic                      desc_low;
  logic   [CellCountW-1:0]   shared_total;
  logic   [CellCountW-1:0]   pg_limit     [PGS];
  logic   [CellCountW-1:0]   class_limit  [Classes];
  logic                      wred_drop    [Queues];
  logic                      wred_random  [Queues];
  logic   [     WredW-1:0]   wred_prob    [Queues];

  for (genvar port = 0; port < Ports; port++) begin : g_decider
    dtm_admission_decider #(
        .CFG        (CFG),
        .PORT       (port),
        .adm_req_t  (adm_req_t),
        .adm_rsp_t  (adm_rsp_t),
        .adm_event_t(adm_event_t),
        .admit_t    (admit_t)
    ) u_decider (
        .clk           (clk),
        .rst_n         (rst_n),
        .req_valid     (adm_req_valid[port]),
        .req           (adm_req[port]),
        .rsp_valid     (adm_rsp_valid[port]),
        .rsp           (adm_rsp[port]),
        .event_out     (adm_event[port]),
        .admit         (admit[port]),
        .min_used      (min_used[port]),
        .shared_used   (shared_used[port]),
        .headroom_used (headroom_used[port]),
        .queue_cells   (queue_cells),
        .slice_open    (slice_open),
        .port_open     (port_open),
        .pg_limit      (pg_limit),
        .class_limit   (class_limit),
        .wred_drop     (wred_drop),
        .wred_random   (wred_random),
        .wred_prob     (wred_prob),
        .pg_min        (cfg_decide.pg_min),
        .pg_headroom   (cfg_decide.pg_headroom),
        .speed         (cfg_decide.port_speed[port]),
        .class_lossless(cfg_decide.class_lossless),
        .class_ecn     (cfg_decide.class_ecn)
    );
  end

  // ===========================================================================
  // Counters, WRED and XOFF
  // ===========================================================================

  dtm_admission_counters #(
      .CFG         (CFG),
      .admit_t     (admit_t),
      .release_t   (release_t),
      .rd_req_t    (rd_req_t),
      .charge_ret_t(charge_ret_t)
  ) u_counters (
      .clk             (clk),
      .rst_n           (rst_n),
      .admit           (admit),
      .release_cell    (release_cell),
      .wk_free_valid   (wk_free_valid),
      .wk_free         (wk_free),
      .rel_free_valid  (rel_free_valid),
      .rel_free        (rel_free),
      .charge_ret      (charge_ret),
      .deq_valid       (deq_valid),
      .shared_size     (cfg_late.shared_size),
      .pg_dt_shift     (cfg_late.pg_dt_shift),
      .queue_dt_shift  (cfg_late.queue_dt_shift),
      .slice_desc_limit(cfg_decide.slice_desc_limit),
      .port_desc_limit (cfg_decide.port_desc_limit),
      .desc_reserve    (cfg_late.desc_reserve),
      .min_used        (min_used),
      .shared_used     (shared_used),
      .headroom_used   (headroom_used),
      .queue_cells     (queue_cells),
      .slice_descs     (slice_descs),
      .port_descs      (port_descs),
      .slice_open      (slice_open),
      .port_open       (port_open),
      .desc_low        (desc_low),
      .shared_total    (shared_total),
      .pg_limit        (pg_limit),
      .class_limit     (class_limit)
  );

  dtm_admission_wred #(
      .CFG(CFG)
  ) u_wred (
      .clk        (clk),
      .rst_n      (rst_n),
      .queue_cells(queue_cells),
      .wred_min   (cfg.wred_min),
      .wred_max   (cfg.wred_max),
      .wred_slope (cfg.wred_slope),
      .wred_weight(cfg.wred_weight),
      .wred_drop  (wred_drop),
      .wred_random(wred_random),
      .wred_prob  (wred_prob)
  );

  logic [PGS-1:0] headroom_admit[Ports];

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      headroom_admit[port] = '0;
      headroom_admit[port][admit[port].pg] = admit[port].valid && admit[port].to_headroom;
    end
  end

  dtm_admission_xoff #(
      .CFG(CFG)
  ) u_xoff (
      .clk           (clk),
      .rst_n         (rst_n),
      .headroom_admit(headroom_admit),
      .shared_used   (shared_used),
      .headroom_used (headroom_used),
      .pg_limit      (pg_limit),
      .desc_low      (desc_low),
      .class_lossless(cfg_decide.class_lossless),
      .pg_xoff       (cfg_late.pg_xoff),
      .xon_hyst      (cfg_late.xon_hyst),
      .xoff          (xoff)
  );

  // ===========================================================================
  // Usage for the watermarks
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        for (int pg = 0; pg < PGS; pg++) begin
          pg_usage[port][pg] <= '0;
        end
      end
      shared_used_total <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        for (int pg = 0; pg < PGS; pg++) begin
          pg_usage[port][pg].used <= min_used[port][pg] + shared_used[port][pg] +
              headroom_used[port][pg];
          pg_usage[port][pg].headroom <= headroom_used[port][pg];
        end
      end
      shared_used_total <= shared_total;
    end
  end

  // The shaper, cut-through and scheduler registers are read by other units.
  // verilator lint_off UNUSEDSIGNAL
  rt_cfg_t cfg_unused;
  assign cfg_unused = cfg;
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The shadow counts are kept from the events alone. Events seen in cycle t
  // are in the counters from t+2, so the shadow is compared one cycle late.
  // Walker frees are counted a cycle later than the other events, as the
  // counter block does.

`ifndef SYNTHESIS
  longint cells_now;
  longint queue_now;
  longint descs_now;
  longint port_descs_now;
  longint cells_event;
  longint queue_event;
  longint descs_event;
  longint cells_shadow;
  longint queue_shadow;
  longint descs_shadow;
  longint cells_shadow_seen;
  longint queue_shadow_seen;
  longint descs_shadow_seen;
  longint walker_event;
  longint walker_event_late;

  always_comb begin
    cells_now = 0;
    for (int port = 0; port < Ports; port++) begin
      for (int pg = 0; pg < PGS; pg++) begin
        cells_now = cells_now + longint'(min_used[port][pg]) + longint'(shared_used[port][pg]) +
            longint'(headroom_used[port][pg]);
      end
    end

    queue_now = 0;
    for (int index = 0; index < Queues; index++) begin
      queue_now = queue_now + longint'(queue_cells[index]);
    end

    descs_now = 0;
    for (int slice = 0; slice < Slices; slice++) begin
      descs_now = descs_now + longint'(slice_descs[slice]);
    end

    port_descs_now = 0;
    for (int port = 0; port < Ports; port++) begin
      port_descs_now = port_descs_now + longint'(port_descs[port]);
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

    walker_event = 0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (release_cell[bank].valid && release_cell[bank].buf_cell) begin
        cells_event = cells_event - 1;
      end
      if (release_cell[bank].valid && release_cell[bank].queue_cell) begin
        queue_event = queue_event - 1;
      end
      if (wk_free_valid[bank]) begin
        walker_event = walker_event + 1;
      end
      if (rel_free_valid[bank]) begin
        walker_event = walker_event + 1;
      end
    end
    cells_event = cells_event - walker_event_late;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_shadow      <= 0;
      queue_shadow      <= 0;
      descs_shadow      <= 0;
      cells_shadow_seen <= 0;
      queue_shadow_seen <= 0;
      descs_shadow_seen <= 0;
      walker_event_late <= 0;
    end else begin
      cells_shadow      <= cells_shadow + cells_event;
      queue_shadow      <= queue_shadow + queue_event;
      descs_shadow      <= descs_shadow + descs_event;
      cells_shadow_seen <= cells_shadow;
      queue_shadow_seen <= queue_shadow;
      descs_shadow_seen <= descs_shadow;
      walker_event_late <= walker_event;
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

  a_port_descs_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) port_descs_now == descs_shadow_seen)
  else $error("port descriptors differ from descriptors charged less returned");

  // XOFF of a lossless group follows each trigger within 16 cycles: a
  // headroom admit, shared use at the XOFF point and above 0, or a slice
  // short of its descriptor reserve.
  localparam int unsigned RaiseLimit = 16;

  logic        reserve_short;
  logic        xoff_trigger[Ports][PGS];
  int unsigned xoff_wait   [Ports][PGS];
  logic        xoff_late;
  int          late_port;
  int          late_pg;

  always_comb begin
    reserve_short = 1'b0;
    for (int slice = 0; slice < Slices; slice++) begin
      if (longint'(dtm_pkg::slice_descs(CFG)) - longint'(slice_descs[slice]) <
          longint'(cfg_late.desc_reserve)) begin
        reserve_short = 1'b1;
      end
    end
    xoff_late = 1'b0;
    late_port = 0;
    late_pg   = 0;
    for (int port = 0; port < Ports; port++) begin
      for (int pg = 0; pg < PGS; pg++) begin
        xoff_trigger[port][pg] = reserve_short || headroom_admit[port][pg] ||
            (shared_used[port][pg] != '0 &&
            (longint'(shared_used[port][pg]) >= longint'(cfg_late.pg_xoff[pg]) ||
            longint'(shared_used[port][pg]) >= longint'(pg_limit[pg])));
        if (xoff_wait[port][pg] > RaiseLimit) begin
          xoff_late = 1'b1;
          late_port = port;
          late_pg   = pg;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        for (int pg = 0; pg < PGS; pg++) begin
          xoff_wait[port][pg] <= 0;
        end
      end
    end else begin
      for (int port = 0; port < Ports; port++) begin
        for (int pg = 0; pg < PGS; pg++) begin
          if (!u_xoff.lossless_q[pg] || xoff[port][pg]) begin
            xoff_wait[port][pg] <= 0;
          end else if (xoff_trigger[port][pg] || xoff_wait[port][pg] != 0) begin
            xoff_wait[port][pg] <= xoff_wait[port][pg] + 1;
          end
        end
      end
    end
  end

  a_xoff_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !xoff_late)
  else
    $error(
        "XOFF of port %0d group %0d not raised within %0d cycles of its trigger",
        late_port,
        late_pg,
        RaiseLimit
    );
`endif

endmodule
