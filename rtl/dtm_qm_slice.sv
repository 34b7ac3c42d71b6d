// =============================================================================
// dtm_qm_slice.sv : queue manager slice for one egress port pair
// =============================================================================

module dtm_qm_slice #(
    parameter  dtm_pkg::cfg_t CFG       = dtm_pkg::FULL_CFG,
    parameter  int unsigned   SLICE     = 0,
    parameter  type           enq_req_t = logic,
    parameter  type           desc_t    = logic,
    localparam int unsigned   Ports     = CFG.ports
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                stream_valid  [Ports],
    input  enq_req_t                                            stream_head   [Ports],
    output logic     [                 1:0]                     stream_ack    [Ports],
    output logic     [dtm_pkg::CLASSES-1:0]                     q_ready       [    2],
    output logic     [dtm_pkg::CLASSES-1:0][dtm_pkg::LEN_W-1:0] q_len         [    2],
    output logic     [dtm_pkg::CLASSES-1:0]                     q_backlog     [    2],
    input  logic                                                deq_valid     [    2],
    input  logic     [dtm_pkg::CLASS_W-1:0]                     deq_tc        [    2],
    output logic                                                deq_desc_valid[    2],
    output desc_t                                               deq_desc      [    2]
);

  localparam int unsigned Lanes = CFG.slice_lanes;
  localparam int unsigned LaneW = dtm_pkg::lane_w(CFG);
  localparam int unsigned Descs = CFG.lane_descs;
  localparam int unsigned IdxW = dtm_pkg::desc_idx_w(CFG);
  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned Classes = dtm_pkg::CLASSES;
  localparam int unsigned ClassW = dtm_pkg::CLASS_W;
  localparam int unsigned SliceQueues = 2 * Classes;
  localparam int unsigned SliceQueueW = ClassW + 1;
  localparam int unsigned ListCountW = $clog2(Lanes * Descs + 1);
  localparam int unsigned PoolCountW = $clog2(Descs + 1);
  localparam int unsigned PfDepth = 3;
  localparam int unsigned PfCountW = $clog2(PfDepth + 1);

  // ===========================================================================
  // Enqueue choice
  // ===========================================================================

  // A stream's copies for this slice are taken from its head at once and
  // acknowledged, and those that find no lane are held here and offered
  // again. The head is read only while nothing is held, which keeps the
  // order per stream.
  logic  [       1:0] hold     [Ports];
  desc_t              hold_desc[Ports];
  logic  [ Ports-1:0] held;
  desc_t              offer_desc[Ports];
  logic  [       1:0] cand     [Ports];
  logic  [ClassW-1:0] cand_tc  [Ports];
  logic  [       1:0] accept   [Ports];

  always_comb begin
    for (int s = 0; s < Ports; s++) begin
      logic [1:0] own;
      own           = {stream_head[s].targets[2*SLICE+1], stream_head[s].targets[2*SLICE]};
      held[s]       = hold[s] != 2'b00;
      stream_ack[s] = (stream_valid[s] && !held[s]) ? own : 2'b00;
      cand[s]       = held[s] ? hold[s] : stream_ack[s];
      offer_desc[s] = held[s] ? hold_desc[s] : stream_head[s].desc;
      cand_tc[s]    = offer_desc[s].tc;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Ports; s++) begin
        hold[s] <= '0;
      end
    end else begin
      for (int s = 0; s < Ports; s++) begin
        hold[s] <= cand[s] & ~accept[s];
      end
    end
  end

  // The held descriptor is also the one pushed a cycle after the match
  always_ff @(posedge clk) begin
    for (int s = 0; s < Ports; s++) begin
      if (!held[s]) begin
        hold_desc[s] <= stream_head[s].desc;
      end
    end
  end

  logic                   pool_alloc_valid[      Lanes];
  logic [       IdxW-1:0] pool_alloc_idx  [      Lanes];
  logic [      Lanes-1:0] lane_open;
  logic [      Lanes-1:0] push_valid;
  logic [      PortW-1:0] push_stream     [      Lanes];
  logic [SliceQueueW-1:0] push_queue      [      Lanes];
  logic [      LaneW-1:0] push_rank       [      Lanes];
  logic [       IdxW-1:0] push_idx        [      Lanes];
  logic [        LaneW:0] push_count      [SliceQueues];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_open[l] = pool_alloc_valid[l];
    end
  end

  dtm_qm_enq_arb #(
      .CFG(CFG)
  ) u_enq_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .cand       (cand),
      .cand_tc    (cand_tc),
      .lane_open  (lane_open),
      .ack        (accept),
      .push_valid (push_valid),
      .push_stream(push_stream),
      .push_queue (push_queue),
      .push_rank  (push_rank),
      .push_count (push_count)
  );

  // ---------------------------------------------------------------------------
  // Choice registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      push_idx[l] <= pool_alloc_idx[l];
    end
  end

  // ===========================================================================
  // Lane lists
  // ===========================================================================

  // A queue's entries fill consecutive lanes from ref_lane on. The length of
  // every lane list follows from list_count and ref_lane alone.
  logic  [ListCountW-1:0] list_count  [SliceQueues];
  logic  [     LaneW-1:0] ref_lane    [SliceQueues];
  logic  [      IdxW-1:0] list_head   [SliceQueues] [Lanes];
  logic  [      IdxW-1:0] list_tail   [SliceQueues] [Lanes];

  // ---------------------------------------------------------------------------
  // Push into the lists
  // ---------------------------------------------------------------------------

  // The k-th push of a queue in one cycle lands behind an older entry of its
  // lane when list_count + k >= Lanes, counted before this cycle's refill.
  logic  [     Lanes-1:0] push_linked;
  desc_t                  push_desc   [      Lanes];
  logic  [     Lanes-1:0] link_en;
  logic  [      IdxW-1:0] link_idx    [      Lanes];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      push_linked[l] = list_count[push_queue[l]] + ListCountW'(push_rank[l]) >= ListCountW'(Lanes);
      push_desc[l]   = hold_desc[push_stream[l]];
      link_en[l]     = push_valid[l] && push_linked[l];
      link_idx[l]    = list_tail[push_queue[l]][l];
    end
  end

  // ---------------------------------------------------------------------------
  // Refill choice, one queue per lane and cycle
  // ---------------------------------------------------------------------------

  logic [   PfCountW-1:0] credit      [SliceQueues];
  logic [SliceQueues-1:0] refill_req  [      Lanes];
  logic [SliceQueues-1:0] refill_grant[      Lanes];
  logic [SliceQueueW-1:0] refill_queue[      Lanes];
  logic                   refill_any  [      Lanes];
  logic [SliceQueues-1:0] refill_take;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      for (int q = 0; q < SliceQueues; q++) begin
        refill_req[l][q] = ref_lane[q] == LaneW'(l) && list_count[q] != '0
            && credit[q] < PfCountW'(PfDepth);
      end
    end
  end

  always_comb begin
    refill_take = '0;
    for (int l = 0; l < Lanes; l++) begin
      refill_take |= refill_grant[l];
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_refill_arb
    dtm_rr_arb #(
        .N(SliceQueues)
    ) u_refill_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (refill_req[l]),
        .advance    (1'b1),
        .grant      (refill_grant[l]),
        .grant_idx  (refill_queue[l]),
        .grant_valid(refill_any[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Refill pipeline: read, then return
  // ---------------------------------------------------------------------------

  // rd_more marks a lane list that keeps an entry after the read. Only then
  // is the head taken from the next-descriptor RAM, because an entry pushed
  // into an emptied list has already set the head itself.
  logic  [      Lanes-1:0] rd_valid;
  logic  [SliceQueueW-1:0] rd_queue  [Lanes];
  logic  [       IdxW-1:0] rd_idx    [Lanes];
  logic  [      Lanes-1:0] rd_more;
  logic  [      Lanes-1:0] ret_valid;
  logic  [SliceQueueW-1:0] ret_queue [Lanes];
  logic  [      Lanes-1:0] ret_more;
  desc_t                   ret_desc  [Lanes];
  logic  [       IdxW-1:0] ret_next  [Lanes];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid  <= '0;
      ret_valid <= '0;
    end else begin
      for (int l = 0; l < Lanes; l++) begin
        rd_valid[l]  <= refill_any[l];
        ret_valid[l] <= rd_valid[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      rd_queue[l] <= refill_queue[l];
      rd_idx[l] <= list_head[refill_queue[l]][l];
      rd_more[l]   <= list_count[refill_queue[l]] + ListCountW'(push_count[refill_queue[l]])
          > ListCountW'(Lanes);
      ret_queue[l] <= rd_queue[l];
      ret_more[l] <= rd_more[l];
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor pools
  // ---------------------------------------------------------------------------

  // Free counts and prefetch counts are read only by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PoolCountW-1:0] pool_free_count[Lanes];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    dtm_desc_pool #(
        .CFG   (CFG),
        .desc_t(desc_t)
    ) u_pool (
        .clk         (clk),
        .rst_n       (rst_n),
        .alloc_valid (pool_alloc_valid[l]),
        .alloc_idx   (pool_alloc_idx[l]),
        .alloc_taken (push_valid[l]),
        .desc_wr_en  (push_valid[l]),
        .desc_wr_idx (push_idx[l]),
        .desc_wr_data(push_desc[l]),
        .link_wr_en  (link_en[l]),
        .link_wr_idx (link_idx[l]),
        .link_wr_next(push_idx[l]),
        .read_en     (rd_valid[l]),
        .read_idx    (rd_idx[l]),
        .read_desc   (ret_desc[l]),
        .read_next   (ret_next[l]),
        .free_en     (rd_valid[l]),
        .free_idx    (rd_idx[l]),
        .free_count  (pool_free_count[l])
    );
  end

  // ---------------------------------------------------------------------------
  // List state
  // ---------------------------------------------------------------------------

  logic [SliceQueues-1:0] deq_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < SliceQueues; q++) begin
        list_count[q] <= '0;
        ref_lane[q]   <= '0;
        credit[q]     <= '0;
      end
    end else begin
      for (int q = 0; q < SliceQueues; q++) begin
        list_count[q] <= list_count[q] + ListCountW'(push_count[q]) - ListCountW'(refill_take[q]);
        ref_lane[q]   <= ref_lane[q] + LaneW'(refill_take[q]);
        credit[q]     <= credit[q] + PfCountW'(refill_take[q]) - PfCountW'(deq_take[q]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      if (push_valid[l]) begin
        list_tail[push_queue[l]][l] <= push_idx[l];
        if (!push_linked[l]) begin
          list_head[push_queue[l]][l] <= push_idx[l];
        end
      end
      if (ret_valid[l] && ret_more[l]) begin
        list_head[ret_queue[l]][l] <= ret_next[l];
      end
    end
  end

  // ===========================================================================
  // Prefetch and dequeue
  // ===========================================================================

  logic  [SliceQueues-1:0] pf_push;
  desc_t                   pf_push_desc  [SliceQueues];
  logic  [SliceQueues-1:0] pf_head_valid;
  desc_t                   pf_head_desc  [SliceQueues];
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [   PfCountW-1:0] pf_count      [SliceQueues];
  /* verilator lint_on UNUSEDSIGNAL */

  // At most one lane returns to a queue per cycle
  always_comb begin
    for (int q = 0; q < SliceQueues; q++) begin
      pf_push[q]      = 1'b0;
      pf_push_desc[q] = ret_desc[0];
      for (int l = 0; l < Lanes; l++) begin
        if (ret_valid[l] && ret_queue[l] == SliceQueueW'(q)) begin
          pf_push[q]      = 1'b1;
          pf_push_desc[q] = ret_desc[l];
        end
      end
    end
  end

  for (genvar q = 0; q < SliceQueues; q++) begin : g_queue
    dtm_qm_prefetch #(
        .desc_t(desc_t),
        .DEPTH (PfDepth)
    ) u_prefetch (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (pf_push[q]),
        .push_desc (pf_push_desc[q]),
        .pop       (deq_take[q]),
        .head_valid(pf_head_valid[q]),
        .head_desc (pf_head_desc[q]),
        .count     (pf_count[q])
    );
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int c = 0; c < Classes; c++) begin
        q_ready[k][c]   = pf_head_valid[k*Classes+c];
        q_len[k][c]     = pf_head_desc[k*Classes+c].len;
        q_backlog[k][c] = list_count[k*Classes+c] != '0 || credit[k*Classes+c] != '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dequeue
  // ---------------------------------------------------------------------------

  logic [SliceQueueW-1:0] deq_queue[2];

  always_comb begin
    deq_take = '0;
    for (int k = 0; k < 2; k++) begin
      deq_queue[k] = {k[0], deq_tc[k]};
      if (deq_valid[k]) begin
        deq_take[deq_queue[k]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < 2; k++) begin
        deq_desc_valid[k] <= 1'b0;
      end
    end else begin
      for (int k = 0; k < 2; k++) begin
        deq_desc_valid[k] <= deq_valid[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      deq_desc[k] <= pf_head_desc[deq_queue[k]];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Descriptor conservation per lane
  // ---------------------------------------------------------------------------

  function automatic int unsigned lane_entries(int unsigned count, int unsigned first,
                                               int unsigned lane);
    int unsigned offset;
    offset = (lane + Lanes - first) & (Lanes - 1);
    return (count > offset) ? ((count - 1 - offset) >> LaneW) + 1 : 0;
  endfunction

  int unsigned lane_used[Lanes];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_used[l] = int'(push_valid[l]) + int'(rd_valid[l]);
      for (int q = 0; q < SliceQueues; q++) begin
        lane_used[l] += lane_entries(int'(list_count[q]), int'(ref_lane[q]), l);
      end
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane_checks
    a_desc_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(pool_free_count[l]) + lane_used[l] == int'(Descs))
    else
      $error(
          "lane %0d: free %0d plus used %0d differ from %0d",
          l,
          pool_free_count[l],
          lane_used[l],
          Descs
      );

    a_refill_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(refill_grant[l]))
    else $error("lane %0d refills two queues", l);
  end

  // ---------------------------------------------------------------------------
  // List integrity and lane order
  // ---------------------------------------------------------------------------

  // Every pushed descriptor is tagged with its queue and enqueue number. The
  // refill must find the tag of the queue's next packet, in the expected lane.
  logic        [SliceQueueW-1:0] shadow_queue [      Lanes] [Descs];
  int unsigned                   shadow_seq   [      Lanes] [Descs];
  int unsigned                   enq_seq      [SliceQueues];
  int unsigned                   refill_seq   [SliceQueues];
  logic        [      Lanes-1:0] push_lane_ok;
  logic        [      Lanes-1:0] refill_ok;

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      if (push_valid[l]) begin
        shadow_queue[l][push_idx[l]] <= push_queue[l];
        shadow_seq[l][push_idx[l]]   <= enq_seq[push_queue[l]] + int'(push_rank[l]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < SliceQueues; q++) begin
        enq_seq[q]    <= 0;
        refill_seq[q] <= 0;
      end
    end else begin
      for (int q = 0; q < SliceQueues; q++) begin
        enq_seq[q]    <= enq_seq[q] + int'(push_count[q]);
        refill_seq[q] <= refill_seq[q] + int'(refill_take[q]);
      end
    end
  end

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      push_lane_ok[l] = !push_valid[l]
          || ((enq_seq[push_queue[l]] + int'(push_rank[l])) & (Lanes - 1)) == l;
      refill_ok[l] = !refill_any[l]
          || (shadow_queue[l][list_head[refill_queue[l]][l]] == refill_queue[l]
              && shadow_seq[l][list_head[refill_queue[l]][l]] == refill_seq[refill_queue[l]]);
    end
  end

  a_push_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n) &push_lane_ok)
  else $error("descriptor pushed into the wrong lane");

  a_refill_order :
  assert property (@(posedge clk) disable iff (!rst_n) &refill_ok)
  else $error("lane list head is not the queue's next descriptor");

  // ---------------------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------------------

  logic [SliceQueues-1:0] credit_ok;
  logic [SliceQueues-1:0] lane_ptr_ok;
  logic [SliceQueues-1:0] head_clash;

  always_comb begin
    for (int q = 0; q < SliceQueues; q++) begin
      int unsigned in_flight;
      in_flight = 0;
      for (int l = 0; l < Lanes; l++) begin
        in_flight += int'(rd_valid[l] && rd_queue[l] == SliceQueueW'(q));
        in_flight += int'(ret_valid[l] && ret_queue[l] == SliceQueueW'(q));
      end
      credit_ok[q]   = int'(credit[q]) == int'(pf_count[q]) + in_flight;
      lane_ptr_ok[q] = u_enq_arb.enq_lane[q]
          == ref_lane[q] + LaneW'(list_count[q]) + LaneW'(push_count[q]);
      head_clash[q]  = 1'b0;
      for (int l = 0; l < Lanes; l++) begin
        head_clash[q] |= push_valid[l] && !push_linked[l] && push_queue[l] == SliceQueueW'(q)
            && ret_valid[l] && ret_more[l] && ret_queue[l] == SliceQueueW'(q);
      end
    end
  end

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) &credit_ok)
  else $error("prefetch credit out of step");

  a_lane_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) &lane_ptr_ok)
  else $error("enqueue lane out of step with the lists");

  a_head_single_writer :
  assert property (@(posedge clk) disable iff (!rst_n) head_clash == '0)
  else $error("list head set by a push and a refill in one cycle");

  // ---------------------------------------------------------------------------
  // Stream and dequeue handshakes
  // ---------------------------------------------------------------------------

  for (genvar s = 0; s < Ports; s++) begin : g_stream_checks
    a_ack_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_ack[s] != 2'b00 |-> stream_valid[s]
        && (stream_ack[s] & ~{stream_head[s].targets[2*SLICE+1],
                              stream_head[s].targets[2*SLICE]}) == 2'b00)
    else $error("stream %0d acknowledged a copy it did not offer", s);
  end

  for (genvar k = 0; k < 2; k++) begin : g_port_checks
    a_deq_ready :
    assert property (@(posedge clk) disable iff (!rst_n) deq_valid[k] |-> q_ready[k][deq_tc[k]])
    else $error("dequeue of an empty class on port %0d", 2 * SLICE + k);

    a_head_backlog :
    assert property (@(posedge clk) disable iff (!rst_n) (q_ready[k] & ~q_backlog[k]) == '0)
    else $error("head shown for an empty queue on port %0d", 2 * SLICE + k);
  end

  initial begin
    a_lanes :
    assert (Lanes >= 4 && Lanes == (1 << LaneW))
    else $fatal(1, "slice_lanes must be a power of two of at least 4");
  end
`endif

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Queue order model
  // ---------------------------------------------------------------------------
  // Every accepted copy is kept with its cycle in a model of its queue. A
  // dequeued descriptor must be one of the copies of the oldest cycle of its
  // queue, because copies of one cycle take lanes in rotating stream order.
  // Each stream's acknowledged copies must be accepted in the order of their
  // acknowledgement.

  localparam int unsigned HeadWaitBound = 16;

  typedef struct {
    desc_t       desc;
    int unsigned cycle;
  } order_entry_t;

  order_entry_t              order_model [SliceQueues] [$];
  desc_t                     taken_model [      Ports] [2] [$];
  logic         [ Ports-1:0] stream_lost;
  int unsigned               order_cycle;
  logic         [ClassW-1:0] order_deq_tc[          2];
  logic         [       1:0] order_lost;
  int unsigned               head_hidden [SliceQueues];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_cycle <= 0;
      order_lost  <= '0;
      stream_lost <= '0;
      for (int q = 0; q < SliceQueues; q++) begin
        order_model[q].delete();
        head_hidden[q] <= 0;
      end
      for (int s = 0; s < Ports; s++) begin
        taken_model[s][0].delete();
        taken_model[s][1].delete();
      end
    end else begin
      order_cycle <= order_cycle + 1;

      // Dequeues
      order_lost  <= '0;
      for (int k = 0; k < 2; k++) begin
        if (deq_desc_valid[k]) begin
          automatic logic [SliceQueueW-1:0] queue = {k[0], order_deq_tc[k]};
          automatic int                     found = -1;
          for (int i = 0; i < order_model[queue].size(); i++) begin
            if (order_model[queue][i].cycle != order_model[queue][0].cycle) break;
            if (found < 0 && order_model[queue][i].desc == deq_desc[k]) found = i;
          end
          if (found < 0) begin
            order_lost[k] <= 1'b1;
          end else begin
            order_model[queue].delete(found);
          end
        end
      end

      // Acknowledged copies, then accepted copies
      stream_lost <= '0;
      for (int s = 0; s < Ports; s++) begin
        for (int k = 0; k < 2; k++) begin
          if (stream_ack[s][k]) begin
            taken_model[s][k].push_back(stream_head[s].desc);
          end
          if (accept[s][k]) begin
            if (taken_model[s][k].size() == 0 || taken_model[s][k][0] != offer_desc[s]) begin
              stream_lost[s] <= 1'b1;
            end else begin
              void'(taken_model[s][k].pop_front());
            end
            order_model[k*Classes+int'(offer_desc[s].tc)].push_back('{desc: offer_desc[s],
                                                                    cycle: order_cycle});
          end
        end
      end

      // Cycles a holding queue shows no head
      for (int q = 0; q < SliceQueues; q++) begin
        if (order_model[q].size() != 0 && !q_ready[q/Classes][q%Classes]) begin
          head_hidden[q] <= head_hidden[q] + 1;
        end else begin
          head_hidden[q] <= 0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      order_deq_tc[k] <= deq_tc[k];
    end
  end

  a_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n) stream_lost == '0)
  else $error("copy accepted out of its stream's order or never acknowledged");

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_lost == '0)
  else $error("dequeued descriptor out of order, duplicated or never enqueued");

  for (genvar q = 0; q < SliceQueues; q++) begin : g_head_checks
    a_head_shown :
    assert property (@(posedge clk) disable iff (!rst_n) head_hidden[q] <= HeadWaitBound)
    else $error("queue %0d holds packets and shows no head for %0d cycles", q, head_hidden[q]);
  end

  c_same_queue_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept[0][0] && accept[1][0] && offer_desc[0].tc == offer_desc[1].tc);

  c_held_copy :
  cover property (@(posedge clk) disable iff (!rst_n) held[0] && stream_ack[1] != 2'b00);
`endif

endmodule
