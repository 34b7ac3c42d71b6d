// =============================================================================
// dtm_admission_decider.sv : admission decision for one ingress port
// =============================================================================

module dtm_admission_decider #(
    parameter  dtm_pkg::cfg_t CFG         = dtm_pkg::FULL_CFG,
    parameter  int unsigned   PORT        = 0,
    parameter  type           adm_req_t   = logic,
    parameter  type           adm_rsp_t   = logic,
    parameter  type           adm_event_t = logic,
    parameter  type           admit_t     = logic,
    localparam int unsigned   Ports       = CFG.ports,
    localparam int unsigned   Slices      = dtm_pkg::slices(CFG),
    localparam int unsigned   Queues      = dtm_pkg::queues(CFG),
    localparam int unsigned   PGS         = dtm_pkg::PGS,
    localparam int unsigned   Classes     = dtm_pkg::CLASSES,
    localparam int unsigned   WredW       = dtm_pkg::WRED_W,
    localparam int unsigned   CellCountW  = dtm_pkg::cell_count_w(CFG)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     req_valid,
    input  adm_req_t                                 req,
    output logic                                     rsp_valid,
    output adm_rsp_t                                 rsp,
    output adm_event_t                               event_out,
    output admit_t                                   admit,
    input  logic        [   CellCountW-1:0]          min_used     [    PGS],
    input  logic        [   CellCountW-1:0]          shared_used  [    PGS],
    input  logic        [   CellCountW-1:0]          headroom_used[    PGS],
    input  logic        [   CellCountW-1:0]          queue_cells  [ Queues],
    input  logic                                     slice_open   [ Slices],
    input  logic                                     port_open    [  Ports],
    input  logic        [   CellCountW-1:0]          pg_limit     [    PGS],
    input  logic        [   CellCountW-1:0]          class_limit  [Classes],
    input  logic                                     wred_drop    [ Queues],
    input  logic                                     wred_random  [ Queues],
    input  logic        [        WredW-1:0]          wred_prob    [ Queues],
    input  logic        [          PGS-1:0][   15:0] pg_min,
    input  logic        [          PGS-1:0][   15:0] pg_headroom,
    input  logic        [dtm_pkg::SPEED_W-1:0]       speed,
    input  logic        [      Classes-1:0]          class_lossless,
    input  logic        [      Classes-1:0]          class_ecn
);

  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned QueueW = dtm_pkg::queue_w(CFG);
  localparam int unsigned Stages = 3;
  localparam int unsigned CmpW = ((CellCountW > 16) ? CellCountW : 16) + 2;
  localparam int unsigned LfsrW = 32;
  localparam logic [LfsrW-1:0] LfsrTaps = 32'h8020_0003;
  localparam logic [LfsrW-1:0] LfsrSeed = 32'h1D87_2B41 ^ (LfsrW'(PORT + 1) * 32'h9E37_79B9);

  typedef struct packed {
    logic [dtm_pkg::PG_W-1:0]    pg;
    logic [dtm_pkg::CLASS_W-1:0] tc;
    logic [Ports-1:0]            targets;
    logic [dtm_pkg::CELLS_W-1:0] cells;
    logic                        ct;
    dtm_pkg::drop_e              early;
  } pending_t;

  // limit - used - cells >= 0, one carry chain after a carry-save stage
  function automatic logic fits(logic [CmpW-1:0] limit, logic [CmpW-1:0] used,
                                logic [CmpW-1:0] cells);
    logic [CmpW-1:0] margin;
    margin = limit - used - cells;
    return !margin[CmpW-1];
  endfunction

  // Sixteen steps of the Galois register per cycle
  function automatic logic [LfsrW-1:0] lfsr_advance(logic [LfsrW-1:0] state);
    logic [LfsrW-1:0] next;
    next = state;
    for (int step = 0; step < 16; step++) begin
      next = next[0] ? ((next >> 1) ^ LfsrTaps) : (next >> 1);
    end
    return next;
  endfunction

  // ===========================================================================
  // Request pipeline
  // ===========================================================================
  // The request waits three cycles and is decided in the fourth, so the
  // decision uses the newest counters the latency allows.

  logic           stage_valid[Stages];
  pending_t       stage      [Stages];
  pending_t       incoming;

  always_comb begin
    incoming.pg      = req.pg;
    incoming.tc      = req.tc;
    incoming.targets = req.targets;
    incoming.cells   = req.cells;
    incoming.ct      = req.ct;
    if (req.bad_len) begin
      incoming.early = dtm_pkg::DROP_LENGTH;
    end else if (req.targets == '0) begin
      incoming.early = dtm_pkg::DROP_EMPTY;
    end else begin
      incoming.early = dtm_pkg::DROP_NONE;
    end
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

  // Random numbers
  logic [LfsrW-1:0] lfsr;
  logic [WredW-1:0] draw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr <= LfsrSeed;
    end else begin
      lfsr <= lfsr_advance(lfsr);
    end
  end

  assign draw = lfsr[WredW-1:0];

  // ===========================================================================
  // Group rules
  // ===========================================================================

  pending_t head;
  logic     lossless;
  logic     ecn_enabled;
  logic     min_fit;
  logic     shared_fit;
  logic     headroom_fit;

  assign head        = stage[Stages-1];
  assign lossless    = class_lossless[head.tc];
  assign ecn_enabled = class_ecn[head.tc];

  always_comb begin
    logic [15:0] headroom_limit;
    headroom_limit = pg_headroom[head.pg] >> speed;
    min_fit = fits(CmpW'(pg_min[head.pg]), CmpW'(min_used[head.pg]), CmpW'(head.cells));
    shared_fit = fits(CmpW'(pg_limit[head.pg]), CmpW'(shared_used[head.pg]), CmpW'(head.cells));
    headroom_fit = fits(CmpW'(headroom_limit), CmpW'(headroom_used[head.pg]), CmpW'(head.cells));
  end

  // ===========================================================================
  // Target rules, lossy frames in the shared pool
  // ===========================================================================

  logic [Ports-1:0] queue_fail;
  logic [Ports-1:0] desc_fail;
  logic [Ports-1:0] wred_fail;
  logic [Ports-1:0] wred_mark;
  logic [Ports-1:0] target_pass;

  always_comb begin
    logic [QueueW-1:0] queue;
    logic              hit;
    for (int port = 0; port < Ports; port++) begin
      queue = {PortW'(port), head.tc};
      hit   = wred_random[queue] && draw < wred_prob[queue];

      queue_fail[port] = !fits(CmpW'(class_limit[head.tc]), CmpW'(queue_cells[queue]),
                               CmpW'(head.cells));
      desc_fail[port]  = !slice_open[port/2] || !port_open[port];
      wred_fail[port]  = wred_drop[queue] || (hit && !ecn_enabled);
      wred_mark[port]  = hit && ecn_enabled;
    end
    target_pass = head.targets & ~queue_fail & ~desc_fail & ~wred_fail;
  end

  // ===========================================================================
  // Decision
  // ===========================================================================

  logic [Ports-1:0] admitted;
  logic [Ports-1:0] refused;
  logic [Ports-1:0] refused_desc;
  logic [Ports-1:0] refused_wred;
  logic             to_min;
  logic             to_headroom;
  logic             marked;
  dtm_pkg::drop_e   reason;

  always_comb begin
    logic [Ports-1:0] pruned;
    admitted     = '0;
    refused      = '0;
    refused_desc = '0;
    refused_wred = '0;
    to_min       = 1'b0;
    to_headroom  = 1'b0;
    marked       = 1'b0;
    reason       = dtm_pkg::DROP_NONE;
    pruned       = head.targets & ~target_pass;

    if (head.early != dtm_pkg::DROP_NONE) begin
      reason = head.early;
    end else if (min_fit) begin
      admitted = head.targets;
      to_min   = 1'b1;
    end else if (shared_fit && lossless) begin
      admitted = head.targets;
    end else if (shared_fit) begin
      admitted     = target_pass;
      refused      = pruned;
      refused_desc = pruned & ~queue_fail & desc_fail;
      refused_wred = pruned & ~queue_fail & ~desc_fail;
      marked       = (target_pass & wred_mark) != '0;
      if ((pruned & queue_fail) != '0) begin
        reason = dtm_pkg::DROP_QUEUE;
      end else if ((pruned & desc_fail) != '0) begin
        reason = dtm_pkg::DROP_DESC;
      end else if (pruned != '0) begin
        reason = dtm_pkg::DROP_WRED;
      end
    end else if (lossless && headroom_fit) begin
      admitted    = head.targets;
      to_headroom = 1'b1;
    end else begin
      refused = head.targets;
      reason  = lossless ? dtm_pkg::DROP_LOSSLESS : dtm_pkg::DROP_SHARED;
    end
  end

  // ===========================================================================
  // Response, event and charge
  // ===========================================================================

  logic accept;

  assign accept = admitted != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp       <= '0;
      event_out <= '0;
      admit     <= '0;
    end else begin
      rsp_valid            <= stage_valid[Stages-1];
      rsp.accept           <= accept;
      rsp.targets          <= admitted;
      rsp.ecn              <= marked;
      rsp.ct               <= head.ct;
      rsp.reason           <= accept ? dtm_pkg::DROP_NONE : reason;

      event_out.valid        <= stage_valid[Stages-1];
      event_out.frame_drop   <= !accept;
      event_out.refused      <= refused;
      event_out.refused_desc <= refused_desc;
      event_out.refused_wred <= refused_wred;
      event_out.admitted     <= admitted;
      event_out.ecn          <= marked;
      event_out.tc           <= head.tc;
      event_out.pg           <= head.pg;
      event_out.reason       <= reason;

      admit.valid          <= stage_valid[Stages-1] && accept;
      admit.to_min         <= to_min;
      admit.to_headroom    <= to_headroom;
      admit.pg             <= head.pg;
      admit.tc             <= head.tc;
      admit.targets        <= admitted;
      admit.cells          <= head.cells;
    end
  end

  // The charge is taken from cells, and the source is the port itself.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_request_bits;
  assign unused_request_bits = ^{req.len, req.src, req.mcast, lfsr[LfsrW-1:WredW]};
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

  a_own_port :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req.src == PortW'(PORT))
  else $error("request from another port");

  a_accept_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp.accept |-> rsp.targets != '0)
  else $error("frame accepted with no targets");

  a_event_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_out.valid == rsp_valid &&
      (!rsp_valid || event_out.frame_drop == !rsp.accept))
  else $error("admission event does not match the response");

  a_targets_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_out.valid |-> (event_out.refused & event_out.admitted) == '0)
  else $error("target both admitted and refused");

  a_late_reasons :
  assert property (@(posedge clk) disable iff (!rst_n)
      (event_out.refused_desc & event_out.refused_wred) == '0 &&
      ((event_out.refused_desc | event_out.refused_wred) & ~event_out.refused) == '0)
  else $error("target with two reasons, or a reason without a refusal");

  a_mark_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp.ecn |-> rsp.accept)
  else $error("ECN mark on a dropped frame");

  a_lfsr_alive :
  assert property (@(posedge clk) disable iff (!rst_n) lfsr != '0)
  else $error("random generator stuck at zero");

  a_admit_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit.valid |-> admit.cells != '0 && admit.cells <= dtm_pkg::CELLS_W'(dtm_pkg::MAX_CELLS))
  else $error("accepted frame with an impossible cell count");
`endif

endmodule
