// =============================================================================
// dtm_admission_decider.sv : admission decision for one ingress port
// =============================================================================

module dtm_admission_decider #(
    parameter  dtm_pkg::cfg_t CFG          = dtm_pkg::FULL_CFG,
    parameter  type           adm_req_t    = logic,
    parameter  type           adm_rsp_t    = logic,
    parameter  type           drop_event_t = logic,
    parameter  type           admit_t      = logic,
    localparam int unsigned   Ports        = CFG.ports,
    localparam int unsigned   Slices       = dtm_pkg::slices(CFG),
    localparam int unsigned   Queues       = dtm_pkg::queues(CFG),
    localparam int unsigned   Groups       = CFG.ports * dtm_pkg::PGS,
    localparam int unsigned   CellCountW   = dtm_pkg::cell_count_w(CFG)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     req_valid,
    input  adm_req_t                                 req,
    output logic                                     rsp_valid,
    output adm_rsp_t                                 rsp,
    output drop_event_t                              drop_event,
    output admit_t                                   admit,
    input  logic        [      CellCountW-1:0]       min_used      [          Groups],
    input  logic        [      CellCountW-1:0]       shared_used   [          Groups],
    input  logic        [      CellCountW-1:0]       queue_cells   [          Queues],
    input  logic                                     slice_open    [          Slices],
    input  logic        [      CellCountW-1:0]       pg_limit      [    dtm_pkg::PGS],
    input  logic        [      CellCountW-1:0]       class_limit   [dtm_pkg::CLASSES],
    input  logic        [    dtm_pkg::PGS-1:0][15:0] pg_min,
    input  logic        [dtm_pkg::CLASSES-1:0]       class_lossless
);

  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned GroupW = PortW + dtm_pkg::PG_W;
  localparam int unsigned Stages = 3;
  localparam int unsigned CmpW = ((CellCountW > 16) ? CellCountW : 16) + 2;

  typedef struct packed {
    logic [PortW-1:0]            src;
    logic [dtm_pkg::PG_W-1:0]    pg;
    logic [dtm_pkg::CLASS_W-1:0] tc;
    logic [Ports-1:0]            targets;
    logic [dtm_pkg::CELLS_W-1:0] cells;
    dtm_pkg::drop_e              early;
  } pending_t;

  // limit - used - cells >= 0, one carry chain after a carry-save stage
  function automatic logic fits(logic [CmpW-1:0] limit, logic [CmpW-1:0] used,
                                logic [CmpW-1:0] cells);
    logic [CmpW-1:0] margin;
    margin = limit - used - cells;
    return !margin[CmpW-1];
  endfunction

  // ===========================================================================
  // Request pipeline
  // ===========================================================================
  // The request waits three cycles and is decided in the fourth, so the
  // decision uses the newest counters the latency allows.

  logic           stage_valid  [Stages];
  pending_t       stage        [Stages];
  pending_t       incoming;
  dtm_pkg::drop_e early_reason;

  always_comb begin
    if (req.bad_len) begin
      early_reason = dtm_pkg::DROP_LENGTH;
    end else if (req.mcast) begin
      early_reason = dtm_pkg::DROP_MCAST;
    end else if (req.targets == '0) begin
      early_reason = dtm_pkg::DROP_EMPTY;
    end else begin
      early_reason = dtm_pkg::DROP_NONE;
    end

    incoming.src     = req.src;
    incoming.pg      = req.pg;
    incoming.tc      = req.tc;
    incoming.targets = req.targets;
    incoming.cells   = req.cells;
    incoming.early   = early_reason;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Stages; i++) begin
        stage_valid[i] <= 1'b0;
      end
    end else begin
      stage_valid[0] <= req_valid;
      for (int i = 1; i < Stages; i++) begin
        stage_valid[i] <= stage_valid[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      stage[0] <= incoming;
    end
    for (int i = 1; i < Stages; i++) begin
      if (stage_valid[i-1]) begin
        stage[i] <= stage[i-1];
      end
    end
  end

  // ===========================================================================
  // Decision
  // ===========================================================================

  pending_t                    head;
  logic           [GroupW-1:0] group;
  logic                        lossless;
  logic                        min_fit;
  logic                        shared_fit;
  logic                        queue_fit;
  logic                        desc_fit;
  dtm_pkg::drop_e              reason;
  logic           [ PortW-1:0] first_target;

  assign head     = stage[Stages-1];
  assign group    = {head.src, head.pg};
  assign lossless = class_lossless[head.tc];

  // Group rules
  always_comb begin
    min_fit    = fits(CmpW'(pg_min[head.pg]), CmpW'(min_used[group]), CmpW'(head.cells));
    shared_fit = fits(CmpW'(pg_limit[head.pg]), CmpW'(shared_used[group]), CmpW'(head.cells));
  end

  // Target queues and slices
  always_comb begin
    queue_fit = 1'b1;
    for (int port = 0; port < Ports; port++) begin
      if (head.targets[port] && !fits(
              CmpW'(class_limit[head.tc]),
              CmpW'(queue_cells[{port[PortW-1:0], head.tc}]),
              CmpW'(head.cells)
          )) begin
        queue_fit = 1'b0;
      end
    end

    desc_fit = 1'b1;
    for (int slice = 0; slice < Slices; slice++) begin
      if ((head.targets[2*slice] || head.targets[2*slice+1]) && !slice_open[slice]) begin
        desc_fit = 1'b0;
      end
    end
  end

  // Reason by first failing check
  always_comb begin
    if (head.early != dtm_pkg::DROP_NONE) begin
      reason = head.early;
    end else if (min_fit) begin
      reason = dtm_pkg::DROP_NONE;
    end else if (!shared_fit) begin
      reason = lossless ? dtm_pkg::DROP_LOSSLESS : dtm_pkg::DROP_SHARED;
    end else if (lossless) begin
      reason = dtm_pkg::DROP_NONE;
    end else if (!queue_fit) begin
      reason = dtm_pkg::DROP_QUEUE;
    end else if (!desc_fit) begin
      reason = dtm_pkg::DROP_DESC;
    end else begin
      reason = dtm_pkg::DROP_NONE;
    end
  end

  // Lowest target port
  always_comb begin
    first_target = '0;
    for (int port = Ports - 1; port >= 0; port--) begin
      if (head.targets[port]) begin
        first_target = port[PortW-1:0];
      end
    end
  end

  // ===========================================================================
  // Response, drop event and charge
  // ===========================================================================

  logic accept;

  assign accept = (reason == dtm_pkg::DROP_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid  <= 1'b0;
      rsp        <= '0;
      drop_event <= '0;
      admit      <= '0;
    end else begin
      rsp_valid         <= stage_valid[Stages-1];

      rsp.accept        <= accept;
      rsp.targets       <= accept ? head.targets : '0;
      rsp.ecn           <= 1'b0;
      rsp.reason        <= reason;

      drop_event.valid  <= stage_valid[Stages-1] && !accept;
      drop_event.dst    <= first_target;
      drop_event.tc     <= head.tc;
      drop_event.reason <= reason;

      admit.valid       <= stage_valid[Stages-1] && accept;
      admit.to_min      <= min_fit;
      admit.src         <= head.src;
      admit.pg          <= head.pg;
      admit.tc          <= head.tc;
      admit.targets     <= head.targets;
      admit.cells       <= head.cells;
    end
  end

  // The charge is taken from cells, so the length is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_request_bits;
  assign unused_request_bits = ^req.len;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> ##4 rsp_valid)
  else $error("response not exactly 4 cycles after request");

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(req_valid, 4))
  else $error("response without request");

  a_accept_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp.accept |-> rsp.targets != '0)
  else $error("frame accepted with no targets");

  a_drop_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_event.valid == (rsp_valid && !rsp.accept))
  else $error("drop event without a dropped frame");

  a_admit_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit.valid |-> admit.cells != '0 && admit.cells <= dtm_pkg::CELLS_W'(dtm_pkg::MAX_CELLS))
  else $error("accepted frame with an impossible cell count");
`endif

endmodule
