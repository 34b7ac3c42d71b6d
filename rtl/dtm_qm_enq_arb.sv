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
    output logic [             LaneW:0] queue_accepted[SliceQueues],
    output logic [           LaneW-1:0] next_lane     [SliceQueues]
);

  // Count of ones as a one-hot vector, summed in a tree of one-hot
  // convolutions, because the carries of an adder tree were too slow. A count
  // of Lanes or more gives zero.
  function automatic logic [Lanes-1:0] count_hot(logic [Ports-1:0] bits);
    logic        [Lanes-1:0] node [2*Ports];
    int unsigned             span;
    for (int n = 0; n < Ports; n++) begin
      node[Ports+n] = bits[n] ? Lanes'(2) : Lanes'(1);
    end
    span = 1;
    for (int first = Ports >> 1; first >= 1; first = first >> 1) begin
      for (int n = first; n < 2 * first; n++) begin
        node[n] = '0;
        for (int a = 0; a <= span && a < Lanes; a++) begin
          for (int b = 0; b <= span && a + b < Lanes; b++) begin
            node[n][a+b] |= node[2*n][a] && node[2*n+1][b];
          end
        end
      end
      span = 2 * span;
    end
    return node[1];
  endfunction

  function automatic logic [LaneW-1:0] encode(logic [Lanes-1:0] hot);
    logic [LaneW-1:0] index;
    index = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (hot[l]) begin
        index |= LaneW'(l);
      end
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Stream priority rotation
  // ---------------------------------------------------------------------------

  // ahead[i][j] is set when stream j comes before stream i this cycle. The
  // order rotates by one stream per cycle, and is kept as a matrix so that no
  // copy waits on a rotation of the inputs.
  logic [Ports-1:0] ahead[Ports];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Ports; i++) begin
        for (int j = 0; j < Ports; j++) begin
          ahead[i][j] <= j < i;
        end
      end
    end else begin
      for (int i = 0; i < Ports; i++) begin
        for (int j = 0; j < Ports; j++) begin
          ahead[i][j] <= ahead[PortW'(i)-1'b1][PortW'(j)-1'b1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rank within each queue and wanted lane
  // ---------------------------------------------------------------------------

  // queue_ahead[i][k] marks the copies of the same queue that come before copy
  // k of stream i, and their number is its rank. A copy wants the lane that
  // its rank places it in after the queue's enqueue lane.
  logic [Ports-1:0] queue_ahead[      Ports] [2];
  logic [Lanes-1:0] rank_hot   [      Ports] [2];
  logic [Lanes-1:0] want       [      Ports] [2];
  logic [Lanes-1:0] enq_hot    [SliceQueues];

  always_comb begin
    for (int q = 0; q < SliceQueues; q++) begin
      enq_hot[q] = Lanes'(1) << enq_lane[q];
    end
    for (int i = 0; i < Ports; i++) begin
      for (int k = 0; k < 2; k++) begin
        for (int j = 0; j < Ports; j++) begin
          queue_ahead[i][k][j] = cand[j][k] && cand_tc[j] == cand_tc[i] && ahead[i][j];
        end
        rank_hot[i][k] = count_hot(queue_ahead[i][k]);
        want[i][k]     = '0;
        for (int l = 0; l < Lanes; l++) begin
          for (int r = 0; r < Lanes; r++) begin
            want[i][k][l] |= cand[i][k] && rank_hot[i][k][r]
                && enq_hot[{k[0], cand_tc[i]}][LaneW'(l-r)];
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
  logic [Ports-1:0] won          [    2];

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      for (int k = 0; k < 2; k++) begin
        wanted_before[i][k] = (k == 1) ? want[i][0] : '0;
        for (int j = 0; j < Ports; j++) begin
          if (ahead[i][j]) begin
            wanted_before[i][k] |= want[j][0] | want[j][1];
          end
        end
        take[i][k] = want[i][k] & lane_open & ~wanted_before[i][k];
        won[k][i]  = take[i][k] != '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accepted prefix per queue
  // ---------------------------------------------------------------------------

  // A copy is taken only if every copy of its queue before it won its lane
  // too. The copies of a queue then fill consecutive lanes, and their number
  // and the next enqueue lane are chosen by the highest rank taken, with the
  // sums prepared from the enqueue lane alone.
  logic [      1:0] accepted   [      Ports];
  logic [Lanes-1:0] rank_taken [SliceQueues];
  logic [  Lanes:0] rank_above;

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      for (int k = 0; k < 2; k++) begin
        accepted[i][k] = won[k][i] && (queue_ahead[i][k] & ~won[k]) == '0;
      end
    end
    for (int q = 0; q < SliceQueues; q++) begin
      rank_taken[q] = '0;
      for (int i = 0; i < Ports; i++) begin
        if (accepted[i][q/dtm_pkg::CLASSES]
            && cand_tc[i] == dtm_pkg::CLASS_W'(q % dtm_pkg::CLASSES)) begin
          rank_taken[q] |= rank_hot[i][q/dtm_pkg::CLASSES];
        end
      end
      queue_accepted[q] = '0;
      next_lane[q]      = rank_taken[q][0] ? '0 : enq_lane[q];
      rank_above        = {1'b0, rank_taken[q]};
      for (int r = 0; r < Lanes; r++) begin
        if (rank_taken[q][r] && !rank_above[r+1]) begin
          queue_accepted[q] |= (LaneW + 1)'(r + 1);
          next_lane[q] |= enq_lane[q] + LaneW'(r + 1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int s = 0; s < Ports; s++) begin
      accept[s] = accepted[s];
    end
    lane_valid = '0;
    for (int l = 0; l < Lanes; l++) begin
      lane_stream[l] = '0;
      lane_queue[l]  = '0;
      lane_rank[l]   = '0;
      for (int i = 0; i < Ports; i++) begin
        for (int k = 0; k < 2; k++) begin
          lane_valid[l] |= accepted[i][k] && want[i][k][l];
          if (take[i][k][l]) begin
            lane_stream[l] |= PortW'(i);
            lane_queue[l] |= {k[0], cand_tc[i]};
            lane_rank[l] |= encode(rank_hot[i][k]);
          end
        end
      end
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
    logic [2*Ports-1:0] lane_takers;

    always_comb begin
      for (int i = 0; i < Ports; i++) begin
        for (int k = 0; k < 2; k++) begin
          lane_takers[2*i+k] = take[i][k][l];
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

  // The order is a rotation, so exactly one stream leads and each comes
  // before its own successor unless the successor leads
  for (genvar i = 0; i < Ports; i++) begin : g_order_checks
    a_order_strict :
    assert property (@(posedge clk) disable iff (!rst_n) !ahead[i][i])
    else $error("stream %0d placed before itself", i);

    a_order_total :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        ahead[i]
    ) == $countones(
        ahead[PortW'(i)+1'b1]
    ) - 1 || ahead[PortW'(i)+1'b1] == '0)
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
