// =============================================================================
// dtm_qm_enq_arb.sv : match of enqueue copies to lanes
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
    input  logic [           Lanes-1:0] lane_open,
    output logic [                 1:0] ack        [      Ports],
    output logic [           Lanes-1:0] push_valid,
    output logic [           PortW-1:0] push_stream[      Lanes],
    output logic [     SliceQueueW-1:0] push_queue [      Lanes],
    output logic [           LaneW-1:0] push_rank  [      Lanes],
    output logic [             LaneW:0] push_count [SliceQueues]
);

  localparam int unsigned Classes = dtm_pkg::CLASSES;
  localparam int unsigned ClassW = dtm_pkg::CLASS_W;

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
  // Stream order
  // ===========================================================================

  // The order matrix is kept in flops, so the match starts from it at once
  logic [PortW-1:0] lead;
  logic [Ports-1:0] ahead[Ports];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead <= '0;
      for (int s = 0; s < Ports; s++) begin
        ahead[s] <= order_row('0, s[PortW-1:0]);
      end
    end else begin
      lead <= lead + 1'b1;
      for (int s = 0; s < Ports; s++) begin
        ahead[s] <= order_row(lead + 1'b1, s[PortW-1:0]);
      end
    end
  end

  // ===========================================================================
  // Rank within the queue
  // ===========================================================================

  // Largest count a node of the level can hold
  function automatic int unsigned node_max(int unsigned level);
    return ((Ports >> (level + 1)) < Lanes) ? (Ports >> (level + 1)) : Lanes;
  endfunction

  // The copies ahead are counted in a tree of one-hot counts, which is
  // shallower than a binary adder followed by a compare. Position Lanes of a
  // count stands for Lanes or more. The loops of the rank are marked for
  // unrolling in simulation, where they would otherwise run in every cycle.
  //
  // Simulation builds the match from whole words instead (the VERILATOR
  // branches below), because the bit-wise form dominated the full-build
  // simulation time. Synthesis reads the bit-wise form. The two forms are the
  // same function for every input, proven with Yosys equiv_simple and
  // equiv_induct on both build configurations.
  function automatic logic [Lanes:0] count_hot(logic [Ports-1:0] bits);
`ifdef VERILATOR
    int unsigned count;
    count = $countones(bits);
    return (Lanes + 1)'(1) << ((count < Lanes) ? count : Lanes);
`else
    logic [Lanes:0] node[2*Ports];
    /*verilator unroll_full*/
    for (int i = 0; i < Ports; i++) begin
      node[Ports+i] = bits[i] ? (Lanes + 1)'(2) : (Lanes + 1)'(1);
    end
    /*verilator unroll_full*/
    for (int level = PortW - 1; level >= 0; level--) begin
      /*verilator unroll_full*/
      for (int n = 1 << level; n < 2 << level; n++) begin
        node[n] = '0;
        /*verilator unroll_full*/
        for (int i = 0; i <= node_max(level); i++) begin
          /*verilator unroll_full*/
          for (int j = 0; j <= node_max(level); j++) begin
            node[n][(i+j<Lanes)?i+j : Lanes] |= node[2*n][i] & node[2*n+1][j];
          end
        end
      end
    end
    return node[1];
`endif
  endfunction

`ifdef VERILATOR
  // Lane l of the result takes lane l - shift (up) or l + shift (down)
  function automatic logic [Lanes-1:0] rotate_up(logic [Lanes-1:0] lanes, int unsigned shift);
    return Lanes'({lanes, lanes} >> (Lanes - shift));
  endfunction

  function automatic logic [Lanes-1:0] rotate_down(logic [Lanes-1:0] lanes, int unsigned shift);
    return Lanes'({lanes, lanes} >> shift);
  endfunction
`endif

  logic [Classes-1:0] tc_hot     [Ports];
  logic [  Ports-1:0] queue_ahead[Ports] [2];
  logic [    Lanes:0] ahead_hot  [Ports] [2];
  logic [  Lanes-1:0] rank_hot   [Ports] [2];
  logic [  LaneW-1:0] rank       [Ports] [2];

`ifdef VERILATOR
  logic [Ports-1:0] class_streams[Classes];
  logic [Ports-1:0] copy_streams[2];
`endif

  always_comb begin
    /*verilator unroll_full*/
    for (int s = 0; s < Ports; s++) begin
      /*verilator unroll_full*/
      for (int c = 0; c < Classes; c++) begin
        tc_hot[s][c] = cand_tc[s] == c[ClassW-1:0];
      end
    end
`ifdef VERILATOR
    for (int c = 0; c < Classes; c++) begin
      for (int j = 0; j < Ports; j++) begin
        class_streams[c][j] = tc_hot[j][c];
      end
    end
    for (int k = 0; k < 2; k++) begin
      for (int j = 0; j < Ports; j++) begin
        copy_streams[k][j] = cand[j][k];
      end
    end
`endif
    /*verilator unroll_full*/
    for (int s = 0; s < Ports; s++) begin
      /*verilator unroll_full*/
      for (int k = 0; k < 2; k++) begin
`ifdef VERILATOR
        queue_ahead[s][k] = copy_streams[k] & class_streams[cand_tc[s]] & ahead[s];
`else
        /*verilator unroll_full*/
        for (int j = 0; j < Ports; j++) begin
          queue_ahead[s][k][j] = cand[j][k] && cand_tc[j] == cand_tc[s] && ahead[s][j];
        end
`endif
        ahead_hot[s][k] = count_hot(queue_ahead[s][k]);
        rank_hot[s][k]  = cand[s][k] ? ahead_hot[s][k][Lanes-1:0] : '0;
        rank[s][k]      = '0;
        /*verilator unroll_full*/
        for (int r = 0; r < Lanes; r++) begin
          rank[s][k] |= ahead_hot[s][k][r] ? r[LaneW-1:0] : '0;
        end
      end
    end
  end

  // ===========================================================================
  // Lane choice
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Enqueue lanes, one-hot
  // ---------------------------------------------------------------------------

  logic [Lanes-1:0] enq_hot     [SliceQueues];
  logic [Lanes-1:0] enq_hot_next[SliceQueues];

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

  // ---------------------------------------------------------------------------
  // Wanted lane
  // ---------------------------------------------------------------------------

  // A copy wants the lane that its rank places it in after its queue's
  // enqueue lane
  logic [Lanes-1:0] first[Ports][2];
  logic [Lanes-1:0] want [Ports][2];

  always_comb begin
    for (int s = 0; s < Ports; s++) begin
      for (int k = 0; k < 2; k++) begin
        first[s][k] = '0;
        for (int c = 0; c < Classes; c++) begin
          first[s][k] |= tc_hot[s][c] ? enq_hot[{k[0], c[ClassW-1:0]}] : '0;
        end
        want[s][k] = '0;
`ifdef VERILATOR
        for (int r = 0; r < Lanes; r++) begin
          if (rank_hot[s][k][r]) want[s][k] |= rotate_up(first[s][k], r);
        end
`else
        for (int l = 0; l < Lanes; l++) begin
          for (int r = 0; r < Lanes; r++) begin
            logic [LaneW-1:0] from;
            from = l[LaneW-1:0] - r[LaneW-1:0];
            want[s][k][l] |= rank_hot[s][k][r] && first[s][k][from];
          end
        end
`endif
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
  // Accepted copies
  // ---------------------------------------------------------------------------

  // A copy is accepted when it and every copy of its queue before it won
  // their lanes, so the copies of a queue fill consecutive lanes. The accepts
  // leave unregistered and clear the slice's stream holds.
  logic [1:0] accept[Ports];

  always_comb begin
    for (int s = 0; s < Ports; s++) begin
      for (int k = 0; k < 2; k++) begin
        logic [Ports-1:0] lost_ahead;
        for (int j = 0; j < Ports; j++) begin
          lost_ahead[j] = queue_ahead[s][k][j] && !won[j][k];
        end
        accept[s][k] = won[s][k] && lost_ahead == '0;
      end
      ack[s] = accept[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Next enqueue lane
  // ---------------------------------------------------------------------------

  // A queue takes the run of lanes it won from its enqueue lane on, and its
  // next enqueue lane is the first lane it did not win. The lane is found from
  // the won lanes rather than from the accepted copies, which come later.
  logic [Lanes-1:0] won_lane[SliceQueues];

  always_comb begin
    for (int q = 0; q < SliceQueues; q++) begin
      won_lane[q] = '0;
      for (int s = 0; s < Ports; s++) begin
        won_lane[q] |= tc_hot[s][q[ClassW-1:0]] ? take[s][q[ClassW]] : '0;
      end
      enq_hot_next[q] = (&won_lane[q]) ? enq_hot[q] : '0;
`ifdef VERILATOR
      begin
        logic [Lanes-1:0] run;
        run = '1;
        for (int d = 0; d < Lanes; d++) begin
          enq_hot_next[q] |= rotate_up(enq_hot[q] & run, d) & ~won_lane[q];
          run &= rotate_down(won_lane[q], d);
        end
      end
`else
      for (int l = 0; l < Lanes; l++) begin
        for (int d = 0; d < Lanes; d++) begin
          logic [LaneW-1:0] start;
          logic             held;
          start = l[LaneW-1:0] - d[LaneW-1:0];
          held  = enq_hot[q][start];
          for (int i = 0; i < d; i++) begin
            held &= won_lane[q][start+i[LaneW-1:0]];
          end
          enq_hot_next[q][l] |= held && !won_lane[q][l];
        end
      end
`endif
    end
  end

  // ---------------------------------------------------------------------------
  // Lane outputs
  // ---------------------------------------------------------------------------

  logic [      PortW-1:0] lane_stream[Lanes];
  logic [SliceQueueW-1:0] lane_queue [Lanes];
  logic [      LaneW-1:0] lane_rank  [Lanes];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_stream[l] = '0;
      lane_queue[l]  = '0;
      lane_rank[l]   = '0;
      for (int s = 0; s < Ports; s++) begin
        for (int k = 0; k < 2; k++) begin
          if (take[s][k][l]) begin
            lane_stream[l] |= s[PortW-1:0];
            lane_queue[l] |= {k[0], cand_tc[s]};
            lane_rank[l] |= rank[s][k];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Result registers
  // ===========================================================================

  // The lane pools take their descriptors one cycle after the match. The
  // lanes taken per queue are formed then from the enqueue lanes before and
  // after the match, to keep them out of the match cycle.
  logic [      Lanes-1:0] enq_last [SliceQueues];
  logic [SliceQueues-1:0] run_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_full <= '0;
      for (int q = 0; q < SliceQueues; q++) begin
        enq_last[q] <= Lanes'(1);
      end
    end else begin
      for (int q = 0; q < SliceQueues; q++) begin
        run_full[q] <= &won_lane[q];
        enq_last[q] <= enq_hot[q];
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

  // ---------------------------------------------------------------------------
  // Pushes
  // ---------------------------------------------------------------------------

  logic [LaneW-1:0] last_lane[SliceQueues];
  logic [LaneW-1:0] next_lane[SliceQueues];
  logic [Lanes-1:0] push_run [SliceQueues];

  always_comb begin
    push_valid = '0;
    for (int q = 0; q < SliceQueues; q++) begin
      last_lane[q] = '0;
      next_lane[q] = '0;
      for (int l = 0; l < Lanes; l++) begin
        last_lane[q] |= enq_last[q][l] ? l[LaneW-1:0] : '0;
        next_lane[q] |= enq_hot[q][l] ? l[LaneW-1:0] : '0;
      end
      push_count[q] = run_full[q] ? (LaneW + 1)'(Lanes) : {1'b0, next_lane[q] - last_lane[q]};
      for (int l = 0; l < Lanes; l++) begin
        logic [LaneW-1:0] offset;
        offset         = l[LaneW-1:0] - last_lane[q];
        push_run[q][l] = {1'b0, offset} < push_count[q];
      end
      push_valid |= push_run[q];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Binary enqueue lane, advanced by the push counts that the lane lists are
  // given, for the checks of the one-hot lanes below. The slice reads it by
  // name for its lane pointer check, so it keeps this name.
  logic [LaneW-1:0] enq_lane_base[SliceQueues];
  logic [LaneW-1:0] enq_lane     [SliceQueues];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < SliceQueues; q++) begin
        enq_lane_base[q] <= '0;
      end
    end else begin
      for (int q = 0; q < SliceQueues; q++) begin
        enq_lane_base[q] <= enq_lane[q];
      end
    end
  end

  always_comb begin
    for (int q = 0; q < SliceQueues; q++) begin
      enq_lane[q] = enq_lane_base[q] + push_count[q][LaneW-1:0];
    end
  end

  // Lanes taken by accepted copies, and the pushes they must give one cycle
  // later
  logic        [Lanes-1:0] lane_accepted;
  logic        [Lanes-1:0] lane_accepted_q;
  int unsigned             accepted_total;

  always_comb begin
    lane_accepted  = '0;
    accepted_total = 0;
    for (int s = 0; s < Ports; s++) begin
      for (int k = 0; k < 2; k++) begin
        lane_accepted |= accept[s][k] ? take[s][k] : '0;
        accepted_total += int'(accept[s][k]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_accepted_q <= '0;
    end else begin
      lane_accepted_q <= lane_accepted;
    end
  end

  a_lane_count :
  assert property (@(posedge clk) disable iff (!rst_n) accepted_total == $countones(lane_accepted))
  else $error("accepted copies and lanes taken differ");

  a_push_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid == lane_accepted_q)
  else $error("pushes differ from the lanes of the accepted copies");

  for (genvar q = 0; q < SliceQueues; q++) begin : g_queue_checks
    a_enq_hot :
    assert property (@(posedge clk) disable iff (!rst_n) enq_hot[q] == Lanes'(1) << enq_lane[q])
    else $error("one-hot enqueue lane of queue %0d out of step", q);
  end

  a_lane_open :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_accepted & ~lane_open) == '0)
  else $error("copy placed in a lane without a free descriptor");

  for (genvar s = 0; s < Ports; s++) begin : g_stream_checks
    a_accept_cand :
    assert property (@(posedge clk) disable iff (!rst_n) (accept[s] & ~cand[s]) == 2'b00)
    else $error("stream %0d accepted a copy it did not offer", s);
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
        lane_accepted[l] |-> enq_lane[lane_queue[l]] + lane_rank[l] == LaneW'(l))
    else $error("lane %0d taken out of queue order", l);
  end

  // Every stream is placed exactly once in the order
  for (genvar i = 0; i < Ports; i++) begin : g_order_checks
    logic [PortW-1:0] place;

    assign place = PortW'(i) - lead;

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
