// =============================================================================
// dtm_qm_enq_arb.sv : two-stage match of enqueue copies to lanes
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
    input  logic [                 1:0] cand       [      Ports],
    input  logic [dtm_pkg::CLASS_W-1:0] cand_tc    [      Ports],
    input  logic [           LaneW-1:0] enq_lane   [SliceQueues],
    input  logic [           Lanes-1:0] lane_open,
    output logic [           Ports-1:0] busy,
    output logic [                 1:0] ack        [      Ports],
    output logic [           Lanes-1:0] push_valid,
    output logic [           PortW-1:0] push_stream[      Lanes],
    output logic [     SliceQueueW-1:0] push_queue [      Lanes],
    output logic [           LaneW-1:0] push_rank  [      Lanes],
    output logic [             LaneW:0] push_count [SliceQueues]
);

  localparam int unsigned Classes = dtm_pkg::CLASSES;
  localparam int unsigned ClassW = dtm_pkg::CLASS_W;
  localparam int unsigned CountW = (PortW > LaneW) ? PortW + 1 : LaneW + 1;

  // Stream j comes before stream i when its distance from the leading stream
  // is smaller
  function automatic logic [Ports-1:0] order_row(logic [PortW-1:0] lead, logic [PortW-1:0] i);
    logic [Ports-1:0] row;
    logic [PortW-1:0] dist_i;
    logic [PortW-1:0] dist_j;
    logic [PortW-1:0] j_idx;
    dist_i = i - lead;
    for (int j = 0; j < Ports; j++) begin
      j_idx  = j[PortW-1:0];
      dist_j = j_idx - lead;
      row[j] = dist_j < dist_i;
    end
    return row;
  endfunction

  // ===========================================================================
  // Leading stream
  // ===========================================================================

  // The lead moves on every other cycle. A stream that is turned away offers
  // again two cycles later, so it still meets every position of the order.
  logic             lead_hold;
  logic [PortW-1:0] lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_hold <= 1'b0;
      lead      <= '0;
    end else begin
      lead_hold <= !lead_hold;
      if (lead_hold) begin
        lead <= lead + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Rank stage
  // ===========================================================================

  // A stream whose copies are in the lane stage offers nothing until its
  // answer has come back
  logic [       1:0] offer      [Ports];
  logic [ Ports-1:0] ahead_rank [Ports];
  logic [ Ports-1:0] queue_ahead[Ports] [2];
  logic [CountW-1:0] rank_count [Ports] [2];

  always_comb begin
    for (int s = 0; s < Ports; s++) begin
      offer[s]      = busy[s] ? 2'b00 : cand[s];
      ahead_rank[s] = order_row(lead, s[PortW-1:0]);
    end
    for (int s = 0; s < Ports; s++) begin
      for (int k = 0; k < 2; k++) begin
        for (int j = 0; j < Ports; j++) begin
          queue_ahead[s][k][j] = offer[j][k] && cand_tc[j] == cand_tc[s] && ahead_rank[s][j];
        end
        rank_count[s][k] = CountW'($countones(queue_ahead[s][k]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rank registers
  // ---------------------------------------------------------------------------

  // Ranks and classes are also kept one-hot, so the lane stage selects with
  // AND-OR terms instead of multiplexers and adders
  logic [        1:0] ranked    [Ports];
  logic [  LaneW-1:0] rank      [Ports] [2];
  logic [  Lanes-1:0] rank_hot  [Ports] [2];
  logic [ ClassW-1:0] rank_tc   [Ports];
  logic [Classes-1:0] tc_hot    [Ports];
  logic [  PortW-1:0] rank_lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
      for (int s = 0; s < Ports; s++) begin
        ranked[s] <= '0;
        for (int k = 0; k < 2; k++) begin
          rank_hot[s][k] <= '0;
        end
      end
    end else begin
      for (int s = 0; s < Ports; s++) begin
        busy[s] <= offer[s] != 2'b00;
        for (int k = 0; k < 2; k++) begin
          ranked[s][k] <= offer[s][k] && rank_count[s][k] < CountW'(Lanes);
          for (int r = 0; r < Lanes; r++) begin
            rank_hot[s][k][r] <= offer[s][k] && rank_count[s][k] == CountW'(r);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    rank_lead <= lead;
    for (int s = 0; s < Ports; s++) begin
      rank_tc[s] <= cand_tc[s];
      for (int c = 0; c < Classes; c++) begin
        tc_hot[s][c] <= cand_tc[s] == c[ClassW-1:0];
      end
      for (int k = 0; k < 2; k++) begin
        rank[s][k] <= rank_count[s][k][LaneW-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Enqueue lanes, one-hot
  // ---------------------------------------------------------------------------

  // A copy of the slice's enqueue lanes, moved on by the same accepted counts
  logic [Lanes-1:0] enq_hot     [SliceQueues];
  logic [Lanes-1:0] prefix      [SliceQueues];
  logic [  Lanes:0] count_hot   [SliceQueues];
  logic [Lanes-1:0] enq_hot_next[SliceQueues];

  always_comb begin
    for (int q = 0; q < SliceQueues; q++) begin
      count_hot[q][0] = !prefix[q][0];
      for (int c = 1; c < Lanes; c++) begin
        count_hot[q][c] = prefix[q][c-1] && !prefix[q][c];
      end
      count_hot[q][Lanes] = prefix[q][Lanes-1];
      enq_hot_next[q] = '0;
      for (int l = 0; l < Lanes; l++) begin
        for (int c = 0; c <= Lanes; c++) begin
          logic [LaneW-1:0] from;
          from = l[LaneW-1:0] - c[LaneW-1:0];
          enq_hot_next[q][l] |= count_hot[q][c] && enq_hot[q][from];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < SliceQueues; q++) begin
        enq_hot[q] <= Lanes'(1);
      end
    end else begin
      for (int q = 0; q < SliceQueues; q++) begin
        enq_hot[q] <= enq_hot_next[q];
      end
    end
  end

  // ===========================================================================
  // Lane stage
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Wanted lane
  // ---------------------------------------------------------------------------

  // A copy wants the lane that its rank places it in after its queue's
  // enqueue lane
  logic [SliceQueueW-1:0] queue_of[Ports] [2];
  logic [      Lanes-1:0] first   [Ports] [2];
  logic [      Lanes-1:0] want    [Ports] [2];
  logic [      Ports-1:0] ahead   [Ports];

  always_comb begin
    for (int s = 0; s < Ports; s++) begin
      ahead[s] = order_row(rank_lead, s[PortW-1:0]);
      for (int k = 0; k < 2; k++) begin
        queue_of[s][k] = {k[0], rank_tc[s]};
        first[s][k]    = '0;
        for (int c = 0; c < Classes; c++) begin
          first[s][k] |= tc_hot[s][c] ? enq_hot[{k[0], c[ClassW-1:0]}] : '0;
        end
        want[s][k] = '0;
        for (int l = 0; l < Lanes; l++) begin
          for (int r = 0; r < Lanes; r++) begin
            logic [LaneW-1:0] from;
            from = l[LaneW-1:0] - r[LaneW-1:0];
            want[s][k][l] |= rank_hot[s][k][r] && first[s][k][from];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane winners
  // ---------------------------------------------------------------------------

  // A copy wins its lane when no copy before it wants that lane. Copy 0 of a
  // stream comes before its copy 1.
  logic [Lanes-1:0] wanted_before[Ports] [2];
  logic [Lanes-1:0] take         [Ports] [2];
  logic [      1:0] won          [Ports];

  always_comb begin
    for (int s = 0; s < Ports; s++) begin
      for (int k = 0; k < 2; k++) begin
        wanted_before[s][k] = (k == 1) ? want[s][0] : '0;
        for (int j = 0; j < Ports; j++) begin
          if (ahead[s][j]) begin
            wanted_before[s][k] |= want[j][0] | want[j][1];
          end
        end
        take[s][k] = want[s][k] & lane_open & ~wanted_before[s][k];
        won[s][k]  = take[s][k] != '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accepted prefix per queue
  // ---------------------------------------------------------------------------

  // A copy is taken only if every copy of its queue ranked before it won its
  // lane too, so the copies of a queue fill consecutive lanes
  logic [Lanes-1:0] won_rank      [SliceQueues];
  logic [  LaneW:0] queue_accepted[SliceQueues];
  logic [      1:0] accept        [      Ports];

  always_comb begin
    for (int q = 0; q < SliceQueues; q++) begin
      won_rank[q] = '0;
      for (int s = 0; s < Ports; s++) begin
        won_rank[q] |= (won[s][q[ClassW]] && tc_hot[s][q[ClassW-1:0]]) ? rank_hot[s][q[ClassW]] : '0;
      end
      for (int r = 0; r < Lanes; r++) begin
        prefix[q][r] = (~won_rank[q] & Lanes'((1 << (r + 1)) - 1)) == '0;
      end
      queue_accepted[q] = (LaneW + 1)'($countones(prefix[q]));
    end
    for (int s = 0; s < Ports; s++) begin
      for (int k = 0; k < 2; k++) begin
        accept[s][k] = 1'b0;
        for (int c = 0; c < Classes; c++) begin
          accept[s][k] |= tc_hot[s][c] && (rank_hot[s][k] & prefix[{k[0], c[ClassW-1:0]}]) != '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane outputs
  // ---------------------------------------------------------------------------

  // The accepted ranks of a queue, turned by its enqueue lane, are the lanes
  // it takes
  logic [      Lanes-1:0] lane_valid;
  logic [      PortW-1:0] lane_stream[Lanes];
  logic [SliceQueueW-1:0] lane_queue [Lanes];
  logic [      LaneW-1:0] lane_rank  [Lanes];

  always_comb begin
    lane_valid = '0;
    for (int l = 0; l < Lanes; l++) begin
      for (int q = 0; q < SliceQueues; q++) begin
        for (int r = 0; r < Lanes; r++) begin
          logic [LaneW-1:0] from;
          from = l[LaneW-1:0] - r[LaneW-1:0];
          lane_valid[l] |= prefix[q][r] && enq_hot[q][from];
        end
      end
    end
    for (int l = 0; l < Lanes; l++) begin
      lane_stream[l] = '0;
      lane_queue[l]  = '0;
      lane_rank[l]   = '0;
      for (int s = 0; s < Ports; s++) begin
        for (int k = 0; k < 2; k++) begin
          if (take[s][k][l]) begin
            lane_stream[l] |= s[PortW-1:0];
            lane_queue[l] |= queue_of[s][k];
            lane_rank[l] |= rank[s][k];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result registers
  // ---------------------------------------------------------------------------

  // Every output leaves from a flop. The match ends late in the cycle, and the
  // lane pools take their descriptors one cycle after the match.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid <= '0;
      for (int s = 0; s < Ports; s++) begin
        ack[s] <= '0;
      end
      for (int q = 0; q < SliceQueues; q++) begin
        push_count[q] <= '0;
      end
    end else begin
      push_valid <= lane_valid;
      for (int s = 0; s < Ports; s++) begin
        ack[s] <= accept[s];
      end
      for (int q = 0; q < SliceQueues; q++) begin
        push_count[q] <= queue_accepted[q];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      push_stream[l] <= lane_stream[l];
      push_queue[l]  <= lane_queue[l];
      push_rank[l]   <= lane_rank[l];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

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

  for (genvar q = 0; q < SliceQueues; q++) begin : g_queue_checks
    a_enq_hot :
    assert property (@(posedge clk) disable iff (!rst_n) enq_hot[q] == Lanes'(1) << enq_lane[q])
    else $error("one-hot enqueue lane of queue %0d out of step", q);
  end

  a_lane_open :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_valid & ~lane_open) == '0)
  else $error("copy placed in a lane without a free descriptor");

  for (genvar s = 0; s < Ports; s++) begin : g_stream_checks
    a_accept_ranked :
    assert property (@(posedge clk) disable iff (!rst_n) (accept[s] & ~ranked[s]) == 2'b00)
    else $error("stream %0d accepted a copy it did not offer", s);

    a_busy_ranked :
    assert property (@(posedge clk) disable iff (!rst_n) ranked[s] != 2'b00 |-> busy[s])
    else $error("stream %0d has a ranked copy but is not held", s);

    a_busy_silent :
    assert property (@(posedge clk) disable iff (!rst_n) busy[s] |-> offer[s] == 2'b00)
    else $error("stream %0d offers while its copy is in the lane stage", s);
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane_checks
    logic [2*Ports-1:0] lane_takers;

    always_comb begin
      for (int s = 0; s < Ports; s++) begin
        for (int k = 0; k < 2; k++) begin
          lane_takers[2*s+k] = take[s][k][l];
        end
      end
    end

    a_lane_single :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_takers))
    else $error("lane %0d won by two copies", l);

    a_lane_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[l] |-> enq_lane[lane_queue[l]] + lane_rank[l] == LaneW'(l))
    else $error("lane %0d taken out of queue order", l);
  end

  // Every stream is placed exactly once in the order
  for (genvar i = 0; i < Ports; i++) begin : g_order_checks
    logic [PortW-1:0] place;

    assign place = PortW'(i) - rank_lead;

    a_order_strict :
    assert property (@(posedge clk) disable iff (!rst_n) !ahead[i][i])
    else $error("stream %0d placed before itself", i);

    a_order_total :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(ahead[i]) == int'(place))
    else $error("stream order is not a rotation at stream %0d", i);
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
