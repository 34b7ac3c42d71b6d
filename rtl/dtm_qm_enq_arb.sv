// =============================================================================
// dtm_qm_enq_arb.sv : matches enqueue copies to queue-manager lanes
// =============================================================================

module dtm_qm_enq_arb #(
    parameter  dtm_pkg::cfg_t CFG         = dtm_pkg::FULL_CFG,
    localparam int unsigned   Ports       = CFG.ports,
    localparam int unsigned   Lanes       = CFG.slice_lanes,
    localparam int unsigned   LaneW       = dtm_pkg::lane_w(CFG),
    localparam int unsigned   PortW       = dtm_pkg::port_w(CFG),
    localparam int unsigned   SliceQueues = 2 * dtm_pkg::CLASSES,
    localparam int unsigned   SliceQueueW = dtm_pkg::CLASS_W + 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [                 1:0] cand          [      Ports],
    input  logic [dtm_pkg::CLASS_W-1:0] cand_tc       [      Ports],
    input  logic [           LaneW-1:0] enq_lane      [SliceQueues],
    input  logic [           Lanes-1:0] lane_open,
    output logic [                 1:0] accept        [      Ports],
    output logic [           Lanes-1:0] lane_valid,
    output logic [           PortW-1:0] lane_stream   [      Lanes],
    output logic [     SliceQueueW-1:0] lane_queue    [      Lanes],
    output logic [           LaneW-1:0] lane_rank     [      Lanes],
    output logic [             LaneW:0] queue_accepted[SliceQueues]
);

  localparam int unsigned RankW = (PortW > LaneW) ? PortW + 1 : LaneW + 1;

  // ---------------------------------------------------------------------------
  // Stream priority rotation
  // ---------------------------------------------------------------------------

  logic [PortW-1:0] prio_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prio_ptr <= '0;
    end else begin
      prio_ptr <= prio_ptr + 1'b1;
    end
  end

  // Position 0 holds the stream with the highest priority this cycle
  logic [                 1:0] rot_valid[Ports];
  logic [dtm_pkg::CLASS_W-1:0] rot_tc   [Ports];

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      rot_valid[i] = cand[PortW'(i)+prio_ptr];
      rot_tc[i]    = cand_tc[PortW'(i)+prio_ptr];
    end
  end

  // ---------------------------------------------------------------------------
  // Rank within each queue and wanted lane
  // ---------------------------------------------------------------------------

  logic [      RankW-1:0] rank      [Ports][2];
  logic                   want_valid[Ports][2];
  logic [      LaneW-1:0] want_lane [Ports][2];
  logic [SliceQueueW-1:0] want_queue[Ports][2];

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      for (int k = 0; k < 2; k++) begin
        rank[i][k] = '0;
        for (int j = 0; j < i; j++) begin
          rank[i][k] += RankW'(rot_valid[j][k] && rot_tc[j] == rot_tc[i]);
        end
        want_queue[i][k] = {k[0], rot_tc[i]};
        want_valid[i][k] = rot_valid[i][k] && rank[i][k] < RankW'(Lanes);
        want_lane[i][k]  = enq_lane[want_queue[i][k]] + rank[i][k][LaneW-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane winners
  // ---------------------------------------------------------------------------

  logic             won      [Ports] [2];
  logic [Lanes-1:0] lane_hit;
  logic [PortW-1:0] win_pos  [Lanes];
  logic             win_copy [Lanes];

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      won[i] = '{1'b0, 1'b0};
    end
    for (int l = 0; l < Lanes; l++) begin
      lane_hit[l] = 1'b0;
      win_pos[l]  = '0;
      win_copy[l] = 1'b0;
      for (int i = 0; i < Ports; i++) begin
        for (int k = 0; k < 2; k++) begin
          if (lane_open[l] && !lane_hit[l] && want_valid[i][k]
              && want_lane[i][k] == LaneW'(l)) begin
            lane_hit[l] = 1'b1;
            win_pos[l]  = PortW'(i);
            win_copy[l] = k[0];
            won[i][k]   = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accepted prefix per queue
  // ---------------------------------------------------------------------------

  // A copy is taken only if every copy of its queue ranked ahead of it won its
  // lane too. The copies of a queue then fill consecutive lanes.
  logic [Lanes-1:0] won_rank   [SliceQueues];
  logic             accept_rot [      Ports] [2];
  logic             prefix_won;

  always_comb begin
    for (int q = 0; q < SliceQueues; q++) begin
      won_rank[q] = '0;
    end
    for (int i = 0; i < Ports; i++) begin
      for (int k = 0; k < 2; k++) begin
        if (want_valid[i][k] && won[i][k]) begin
          won_rank[want_queue[i][k]][rank[i][k][LaneW-1:0]] = 1'b1;
        end
      end
    end
    for (int q = 0; q < SliceQueues; q++) begin
      queue_accepted[q] = '0;
      prefix_won        = 1'b1;
      for (int r = 0; r < Lanes; r++) begin
        prefix_won &= won_rank[q][r];
        if (prefix_won) begin
          queue_accepted[q] = (LaneW + 1)'(r + 1);
        end
      end
    end
    for (int i = 0; i < Ports; i++) begin
      for (int k = 0; k < 2; k++) begin
        accept_rot[i][k] = want_valid[i][k]
            && rank[i][k] < RankW'(queue_accepted[want_queue[i][k]]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs in stream order
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int s = 0; s < Ports; s++) begin
      accept[s] = {accept_rot[PortW'(s)-prio_ptr][1], accept_rot[PortW'(s)-prio_ptr][0]};
    end
    for (int l = 0; l < Lanes; l++) begin
      lane_valid[l]  = lane_hit[l] && accept_rot[win_pos[l]][win_copy[l]];
      lane_stream[l] = win_pos[l] + prio_ptr;
      lane_queue[l]  = {win_copy[l], rot_tc[win_pos[l]]};
      lane_rank[l]   = rank[win_pos[l]][win_copy[l]][LaneW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [LaneW:0] accepted_total;
  logic [LaneW:0] lanes_taken;

  always_comb begin
    accepted_total = '0;
    for (int q = 0; q < SliceQueues; q++) begin
      accepted_total += queue_accepted[q];
    end
    lanes_taken = (LaneW + 1)'($countones(lane_valid));
  end

  a_lane_count :
  assert property (@(posedge clk) disable iff (!rst_n) accepted_total == lanes_taken)
  else $error("accepted copies and lanes taken differ");

  a_lane_open :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_valid & ~lane_open) == '0)
  else $error("copy placed in a lane without a free descriptor");

  for (genvar s = 0; s < Ports; s++) begin : g_stream_checks
    a_accept_cand :
    assert property (@(posedge clk) disable iff (!rst_n) (accept[s] & ~cand[s]) == 2'b00)
    else $error("stream %0d accepted a copy it did not offer", s);
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane_checks
    a_lane_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[l] |-> enq_lane[lane_queue[l]] + lane_rank[l] == LaneW'(l))
    else $error("lane %0d taken out of queue order", l);
  end

  initial begin
    a_lanes_pow2 :
    assert (Lanes == (1 << LaneW))
    else $fatal(1, "slice_lanes must be a power of two");
    a_ports_pow2 :
    assert (Ports == (1 << PortW))
    else $fatal(1, "ports must be a power of two");
  end
`endif

endmodule
