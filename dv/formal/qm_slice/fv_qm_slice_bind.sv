// =============================================================================
// fv_qm_slice_bind.sv : slice proof invariants as simulation assertions
// =============================================================================

module fv_qm_slice_invariants #(
    parameter dtm_pkg::cfg_t CFG    = dtm_pkg::FULL_CFG,
    parameter type           desc_t = logic
) (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned Ports = CFG.ports;
  localparam int unsigned Lanes = CFG.slice_lanes;
  localparam int unsigned LaneW = dtm_pkg::lane_w(CFG);
  localparam int unsigned Descs = CFG.lane_descs;
  localparam int unsigned IdxW = dtm_pkg::desc_idx_w(CFG);
  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned Classes = dtm_pkg::CLASSES;
  localparam int unsigned ClassW = dtm_pkg::CLASS_W;
  localparam int unsigned SliceQueues = 2 * Classes;
  localparam int unsigned SliceQueueW = ClassW + 1;
  localparam int unsigned PfDepth = 3;

  function automatic int unsigned lane_entries(int unsigned count, int unsigned first,
                                               int unsigned lane);
    int unsigned offset;
    offset = (lane + Lanes - first) & (Lanes - 1);
    return (count > offset) ? ((count - 1 - offset) >> LaneW) + 1 : 0;
  endfunction

  function automatic logic [ClassW-1:0] queue_class(int unsigned queue);
    return ClassW'(queue % Classes);
  endfunction

  // ===========================================================================
  // Lane invariants
  // ===========================================================================

  logic [Lanes-1:0] places_ok;
  logic [Lanes-1:0] lists_ok;
  logic [Lanes-1:0] pool_ok;
  logic [Lanes-1:0] read_ok;
  logic [Lanes-1:0] return_ok;
  logic [Lanes-1:0] push_ok;
  logic [Lanes-1:0] distinct_ok;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    localparam int unsigned NextLane = (l + 1) % Lanes;

    int unsigned             fresh_next;
    int unsigned             free_rd_ptr;
    int unsigned             free_count;
    int unsigned             ready_rd_ptr[          2];
    int unsigned             ready_count [          2];
    logic                    pop_odd;
    int unsigned             list_entries[SliceQueues];
    logic        [ IdxW-1:0] list_first  [SliceQueues];
    int unsigned             place_count [      Descs];
    logic                    rd_behind;
    logic        [Lanes-1:0] rd_same;

    assign fresh_next = int'(dtm_qm_slice.g_lane[l].u_pool.fresh_next);
    assign free_rd_ptr = int'(dtm_qm_slice.g_lane[l].u_pool.list_rd_ptr);
    assign free_count = int'(dtm_qm_slice.g_lane[l].u_pool.list_count);
    assign ready_rd_ptr[0] = int'(dtm_qm_slice.g_lane[l].u_pool.g_half[0].u_ready_fifo.rd_ptr);
    assign ready_rd_ptr[1] = int'(dtm_qm_slice.g_lane[l].u_pool.g_half[1].u_ready_fifo.rd_ptr);
    assign ready_count[0] = int'(dtm_qm_slice.g_lane[l].u_pool.g_half[0].u_ready_fifo.count);
    assign ready_count[1] = int'(dtm_qm_slice.g_lane[l].u_pool.g_half[1].u_ready_fifo.count);
    assign pop_odd = dtm_qm_slice.g_lane[l].u_pool.pop_odd;

    function automatic logic [IdxW-1:0] next_of(logic [IdxW-1:0] idx);
      return dtm_qm_slice.g_lane[l].u_pool.u_next_ram.mem[idx];
    endfunction

    function automatic logic [ClassW-1:0] class_of(logic [IdxW-1:0] idx);
      desc_t desc;
      desc = dtm_qm_slice.g_lane[l].u_pool.u_desc_ram.mem[idx];
      return desc.tc;
    endfunction

    function automatic logic [IdxW-1:0] ready_entry(int unsigned half, int unsigned slot);
      return (half == 0) ? dtm_qm_slice.g_lane[l].u_pool.g_half[0].u_ready_fifo.store[slot]
                         : dtm_qm_slice.g_lane[l].u_pool.g_half[1].u_ready_fifo.store[slot];
    endfunction

    // ---------------------------------------------------------------------------
    // Lane lists
    // ---------------------------------------------------------------------------
    // While a refill that leaves entries behind is in flight, the stored head
    // of its lane list is stale, and the next pointer read for it is the head.

    always_comb begin
      for (int q = 0; q < SliceQueues; q++) begin
        list_entries[q] =
            lane_entries(int'(dtm_qm_slice.list_count[q]), int'(dtm_qm_slice.ref_lane[q]), l);
        if (dtm_qm_slice.ret_valid[l] && dtm_qm_slice.ret_queue[l] == SliceQueueW'(q)
            && dtm_qm_slice.ret_more[l]) begin
          list_first[q] = dtm_qm_slice.ret_next[l];
        end else if (dtm_qm_slice.rd_valid[l] && dtm_qm_slice.rd_queue[l] == SliceQueueW'(q)
                     && dtm_qm_slice.rd_more[l]) begin
          list_first[q] = next_of(dtm_qm_slice.rd_idx[l]);
        end else begin
          list_first[q] = dtm_qm_slice.list_head[q][l];
        end
      end
    end

    // ---------------------------------------------------------------------------
    // Descriptor places
    // ---------------------------------------------------------------------------
    // Every descriptor of the lane is in exactly one place: fresh, on the free
    // list, fetched, ready, listed or being read. The lists are walked through
    // the next-descriptor RAM, which also checks their tails and classes.

    always_comb begin
      logic [IdxW-1:0] idx;

      idx = '0;
      lists_ok[l] = 1'b1;
      for (int d = 0; d < Descs; d++) begin
        place_count[d] = int'(d >= fresh_next);
      end

      // Free list, fetch and ready halves
      for (int i = 0; i < free_count && i < Descs; i++) begin
        place_count[dtm_qm_slice.g_lane[l].u_pool.u_list_ram.mem[(free_rd_ptr+i)%Descs]]++;
      end
      if (dtm_qm_slice.g_lane[l].u_pool.fetch_fresh) begin
        place_count[dtm_qm_slice.g_lane[l].u_pool.fetch_idx]++;
      end
      if (dtm_qm_slice.g_lane[l].u_pool.fetch_list) begin
        place_count[dtm_qm_slice.g_lane[l].u_pool.list_rd_data]++;
      end
      for (int h = 0; h < 2; h++) begin
        for (int i = 0; i < ready_count[h] && i < 2; i++) begin
          place_count[ready_entry(h, (ready_rd_ptr[h]+i)%2)]++;
        end
      end

      // Refill read and lane lists
      if (dtm_qm_slice.rd_valid[l]) begin
        place_count[dtm_qm_slice.rd_idx[l]]++;
      end
      for (int q = 0; q < SliceQueues; q++) begin
        idx = list_first[q];
        for (int i = 0; i < list_entries[q] && i < Descs; i++) begin
          if (i != 0) begin
            idx = next_of(idx);
          end
          place_count[idx]++;
          lists_ok[l] &= class_of(idx) == queue_class(q);
        end
        if (list_entries[q] != 0) begin
          lists_ok[l] &= dtm_qm_slice.list_tail[q][l] == idx;
        end
      end

      places_ok[l] = 1'b1;
      for (int d = 0; d < Descs; d++) begin
        places_ok[l] &= place_count[d] == 1;
      end
    end

    // ---------------------------------------------------------------------------
    // Pool, refill stages and pushes
    // ---------------------------------------------------------------------------

    always_comb begin
      for (int r = 0; r < Lanes; r++) begin
        rd_same[r] = dtm_qm_slice.rd_valid[r]
            && dtm_qm_slice.rd_queue[r] == dtm_qm_slice.ret_queue[l];
      end
      rd_behind = rd_same[NextLane];

      // Pool pointers and ready halves
      pool_ok[l] = fresh_next <= Descs && free_count <= Descs
          && int'(dtm_qm_slice.g_lane[l].u_pool.list_wr_ptr) == (free_rd_ptr + free_count) % Descs
          && !(dtm_qm_slice.g_lane[l].u_pool.fetch_fresh
               && dtm_qm_slice.g_lane[l].u_pool.fetch_list)
          && ready_count[pop_odd] == ready_count[!pop_odd]
             + int'(dtm_qm_slice.g_lane[l].u_pool.push_odd != pop_odd)
          && ready_count[0] <= 2 && ready_count[1] <= 2
          && int'(dtm_qm_slice.g_lane[l].u_pool.g_half[0].u_ready_fifo.wr_ptr)
             == (ready_rd_ptr[0] + ready_count[0]) % 2
          && int'(dtm_qm_slice.g_lane[l].u_pool.g_half[1].u_ready_fifo.wr_ptr)
             == (ready_rd_ptr[1] + ready_count[1]) % 2
          && (!dtm_qm_slice.push_valid[l] || (ready_count[pop_odd] != 0
              && ready_entry(pop_odd, ready_rd_ptr[pop_odd]) == dtm_qm_slice.push_idx[l]));

      // Refill stages
      read_ok[l] = !dtm_qm_slice.rd_valid[l]
          || (dtm_qm_slice.ref_lane[dtm_qm_slice.rd_queue[l]] == LaneW'(NextLane)
              && dtm_qm_slice.rd_more[l] == (list_entries[dtm_qm_slice.rd_queue[l]] != 0)
              && class_of(dtm_qm_slice.rd_idx[l]) == queue_class(int'(dtm_qm_slice.rd_queue[l])));
      return_ok[l] = !dtm_qm_slice.ret_valid[l]
          || (dtm_qm_slice.ref_lane[dtm_qm_slice.ret_queue[l]]
              == LaneW'(NextLane + int'(rd_behind))
              && (!dtm_qm_slice.ret_more[l] || list_entries[dtm_qm_slice.ret_queue[l]] != 0)
              && rd_same == (rd_behind ? Lanes'(1) << NextLane : '0)
              && dtm_qm_slice.ret_desc[l].tc == queue_class(int'(dtm_qm_slice.ret_queue[l])));

      // Pushes
      push_ok[l] = !dtm_qm_slice.push_valid[l]
          || (LaneW'(l) == dtm_qm_slice.ref_lane[dtm_qm_slice.push_queue[l]]
              + LaneW'(dtm_qm_slice.list_count[dtm_qm_slice.push_queue[l]])
              + dtm_qm_slice.push_rank[l]
              && (LaneW + 1)'(dtm_qm_slice.push_rank[l])
                 < dtm_qm_slice.push_count[dtm_qm_slice.push_queue[l]]
              && dtm_qm_slice.push_desc[l].tc == queue_class(int'(dtm_qm_slice.push_queue[l])));

      // One refill stage per queue
      distinct_ok[l] = 1'b1;
      for (int r = l + 1; r < Lanes; r++) begin
        distinct_ok[l] &= !(dtm_qm_slice.rd_valid[l] && dtm_qm_slice.rd_valid[r]
                            && dtm_qm_slice.rd_queue[l] == dtm_qm_slice.rd_queue[r]);
        distinct_ok[l] &= !(dtm_qm_slice.ret_valid[l] && dtm_qm_slice.ret_valid[r]
                            && dtm_qm_slice.ret_queue[l] == dtm_qm_slice.ret_queue[r]);
      end
    end
  end

  // Prefetch entries
  logic  [PfDepth-1:0] pf_valid[SliceQueues];
  desc_t               pf_desc [SliceQueues] [PfDepth];

  for (genvar q = 0; q < SliceQueues; q++) begin : g_queue_state
    assign pf_valid[q] = dtm_qm_slice.g_queue[q].u_prefetch.entry_valid;
    assign pf_desc[q]  = dtm_qm_slice.g_queue[q].u_prefetch.entry_desc;
  end

  // ===========================================================================
  // Queue invariants
  // ===========================================================================

  logic [SliceQueues-1:0] queue_acked;
  logic [SliceQueues-1:0] queue_ok;
  logic [SliceQueues-1:0] idle_ok;
  logic [SliceQueues-1:0] match_ok;

  // Queues that have taken a copy since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_acked <= '0;
    end else begin
      for (int l = 0; l < Lanes; l++) begin
        if (dtm_qm_slice.push_valid[l]) begin
          queue_acked[dtm_qm_slice.push_queue[l]] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < SliceQueues; q++) begin
      automatic int unsigned pushes = 0;

      for (int l = 0; l < Lanes; l++) begin
        pushes += int'(dtm_qm_slice.push_valid[l] && dtm_qm_slice.push_queue[l] == SliceQueueW'(q));
      end
      queue_ok[q] = pushes == int'(dtm_qm_slice.push_count[q])
          && int'(dtm_qm_slice.list_count[q]) <= Lanes * Descs;
      for (int i = 0; i < PfDepth; i++) begin
        queue_ok[q] &= !pf_valid[q][i] || pf_desc[q][i].tc == queue_class(q);
      end

      idle_ok[q] = queue_acked[q] || pushes != 0 || (dtm_qm_slice.list_count[q] == '0
          && dtm_qm_slice.credit[q] == '0 && pf_valid[q] == '0
          && dtm_qm_slice.u_enq_arb.enq_last[q] == dtm_qm_slice.u_enq_arb.enq_hot[q]
          && !dtm_qm_slice.u_enq_arb.run_full[q]);

      match_ok[q] = dtm_qm_slice.u_enq_arb.enq_last[q] == Lanes'(1) << LaneW'(
          dtm_qm_slice.ref_lane[q] + LaneW'(dtm_qm_slice.list_count[q]));
      for (int l = 0; l < Lanes; l++) begin
        match_ok[q] &= !dtm_qm_slice.u_enq_arb.push_run[q][l]
            || dtm_qm_slice.push_queue[l] == SliceQueueW'(q);
      end
    end
  end

  // ===========================================================================
  // Stream invariants
  // ===========================================================================

  logic [Ports-1:0] ack_ok;
  logic [Ports-1:0] order_ok;
  logic [      1:0] ack_past [Ports];

  // Copies accepted in the match cycle are pushed in the next
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Ports; s++) begin
        ack_past[s] <= '0;
      end
    end else begin
      for (int s = 0; s < Ports; s++) begin
        ack_past[s] <= dtm_qm_slice.accept[s];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Ports; s++) begin
      ack_ok[s] = 1'b1;
      for (int k = 0; k < 2; k++) begin
        automatic int unsigned lanes = 0;
        for (int l = 0; l < Lanes; l++) begin
          lanes += int'(dtm_qm_slice.push_valid[l] && dtm_qm_slice.push_stream[l] == PortW'(s)
                        && dtm_qm_slice.push_queue[l][ClassW] == k[0]);
        end
        ack_ok[s] &= lanes == int'(ack_past[s][k]);
      end

      order_ok[s] = 1'b1;
      for (int j = 0; j < Ports; j++) begin
        order_ok[s] &= dtm_qm_slice.u_enq_arb.ahead[s][j]
            == (PortW'(PortW'(j) - dtm_qm_slice.u_enq_arb.lead)
                < PortW'(PortW'(s) - dtm_qm_slice.u_enq_arb.lead));
      end
    end
  end

  // ===========================================================================
  // Dequeue outputs
  // ===========================================================================

  logic [       1:0] deq_past;
  logic [ClassW-1:0] deq_tc_past[2];
  logic [       1:0] deq_out_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_past <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        deq_past[k] <= dtm_qm_slice.deq_valid[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      deq_tc_past[k] <= dtm_qm_slice.deq_tc[k];
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      deq_out_ok[k] = dtm_qm_slice.deq_desc_valid[k] == deq_past[k]
          && (!deq_past[k] || dtm_qm_slice.deq_desc[k].tc == deq_tc_past[k]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_fv_places :
  assert property (@(posedge clk) disable iff (!rst_n) &places_ok)
  else $error("lane descriptor missing or in two places");

  a_fv_lists :
  assert property (@(posedge clk) disable iff (!rst_n) &lists_ok)
  else $error("lane list tail or class out of step");

  a_fv_pool :
  assert property (@(posedge clk) disable iff (!rst_n) &pool_ok)
  else $error("pool pointers or ready halves out of step");

  a_fv_refill :
  assert property (@(posedge clk) disable iff (!rst_n) &read_ok && &return_ok && &distinct_ok)
  else $error("refill in flight out of step with its queue");

  a_fv_push :
  assert property (@(posedge clk) disable iff (!rst_n) &push_ok && &ack_ok)
  else $error("push outside the next places of its queue");

  a_fv_queue :
  assert property (@(posedge clk) disable iff (!rst_n) &queue_ok && &idle_ok)
  else $error("queue push count, class or idle state out of step");

  a_fv_match :
  assert property (@(posedge clk) disable iff (!rst_n) &match_ok && &order_ok)
  else $error("enqueue match registers out of step");

  a_fv_deq_out :
  assert property (@(posedge clk) disable iff (!rst_n) &deq_out_ok)
  else $error("dequeued descriptor not of the class asked for");

endmodule

bind dtm_qm_slice fv_qm_slice_invariants #(
    .CFG   (CFG),
    .desc_t(desc_t)
) u_fv_invariants (
    .clk  (clk),
    .rst_n(rst_n)
);
