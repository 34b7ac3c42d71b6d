// =============================================================================
// fv_qm_slice.sv : formal wrapper of a queue manager slice
// =============================================================================

module fv_qm_slice (
    input logic         clk,
    input logic [255:0] free_bits
);

  localparam dtm_pkg::cfg_t CFG = '{
      ports: 2,
      banks: 2,
      bank_rows: 4,
      mc_groups: 4,
      slice_lanes: 4,
      lane_descs: 2
  };
  import dtm_pkg::*;
  `include "dtm_types.svh"

  // Streams carry only classes 0 and 7, so four queues (0, 7, 8 and 15) are
  // in use. A refill arbiter then turns with four grants, and queue 15 still
  // wraps its pointer.
  localparam logic [CLASSES-1:0] ClassesUsed = 8'b1000_0001;
  localparam int unsigned SliceQueues = 2 * CLASSES;

  // The lists run proves the helper invariants, and the marks run assumes them
`ifdef FV_MARKS
  `define fv_lemma assume
`else
  `define fv_lemma assert
`endif

  // Watch marks. Packet A and packet B are chosen by the environment, each at
  // most once, so every pair of packets of a queue is checked in some trace.
  typedef enum logic [1:0] {
    MARK_NONE = 2'd0,
    MARK_A    = 2'd1,
    MARK_B    = 2'd2
  } mark_e;

  // The slice reads only the class and length of a descriptor
  typedef struct packed {
    mark_e              mark;
    logic [CLASS_W-1:0] tc;
    logic               len;
  } fv_desc_t;

  typedef struct packed {
    fv_desc_t   desc;
    port_mask_t targets;
  } fv_enq_t;

  // ===========================================================================
  // Reset and unit
  // ===========================================================================

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  logic    [Ports-1:0]              any_stream_valid;
  fv_enq_t [Ports-1:0]              any_stream_head;
  logic    [      1:0]              any_deq_valid;
  logic    [      1:0][CLASS_W-1:0] any_deq_tc;

  localparam int unsigned FreeUsed = $bits(
      any_stream_valid
  ) + $bits(
      any_stream_head
  ) + $bits(
      any_deq_valid
  ) + $bits(
      any_deq_tc
  );

  if (FreeUsed > $bits(free_bits)) begin : g_free_check
    $error("free input vector too narrow");
  end

  assign {any_stream_valid, any_stream_head, any_deq_valid, any_deq_tc} = free_bits[FreeUsed-1:0];

  logic                              stream_valid  [Ports];
  fv_enq_t                           stream_head   [Ports];
  logic     [        1:0]            stream_ack    [Ports];
  logic     [CLASSES-1:0]            q_ready       [    2];
  logic     [CLASSES-1:0][LEN_W-1:0] q_len         [    2];
  logic                              deq_valid     [    2];
  logic     [CLASS_W-1:0]            deq_tc        [    2];
  logic                              deq_desc_valid[    2];
  fv_desc_t                          deq_desc      [    2];

  always_comb begin
    for (int s = 0; s < Ports; s++) begin
      stream_valid[s] = any_stream_valid[s];
      stream_head[s]  = any_stream_head[s];
    end
    for (int k = 0; k < 2; k++) begin
      deq_valid[k] = any_deq_valid[k];
      deq_tc[k]    = any_deq_tc[k];
    end
  end

  dtm_qm_slice #(
      .CFG      (CFG),
      .SLICE    (0),
      .enq_req_t(fv_enq_t),
      .desc_t   (fv_desc_t)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .stream_valid  (stream_valid),
      .stream_head   (stream_head),
      .stream_ack    (stream_ack),
      .q_ready       (q_ready),
      .q_len         (q_len),
      .deq_valid     (deq_valid),
      .deq_tc        (deq_tc),
      .deq_desc_valid(deq_desc_valid),
      .deq_desc      (deq_desc)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // A stream head stays until each of its copies is acknowledged, and the
  // acknowledged copies leave its target mask in the next cycle. A port
  // dequeues only a class with a head, at most every 2 cycles.

  logic    stream_left[Ports];
  fv_enq_t stream_next[Ports];
  logic    deq_past   [    2];

  always_ff @(posedge clk) begin
    for (int s = 0; s < Ports; s++) begin
      stream_left[s]         <= rst_n && stream_valid[s] &&
                                (stream_head[s].targets & ~port_mask_t'(stream_ack[s])) != '0;
      stream_next[s] <= stream_head[s];
      stream_next[s].targets <= stream_head[s].targets & ~port_mask_t'(stream_ack[s]);
    end
    for (int k = 0; k < 2; k++) begin
      deq_past[k] <= rst_n && deq_valid[k];
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < Ports; s++) begin
        if (stream_left[s]) begin
          assume (stream_valid[s] && stream_head[s] == stream_next[s]);
        end
        if (stream_valid[s]) begin
          assume (stream_head[s].targets != '0);
          assume (ClassesUsed[stream_head[s].desc.tc]);
          if (stream_head[s].desc.mark != MARK_NONE) begin
            assume ($countones(stream_head[s].targets) == 1);
          end
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (deq_valid[k]) begin
          assume (q_ready[k][deq_tc[k]] && !deq_past[k]);
        end
      end
    end
  end

  // ===========================================================================
  // Watched packets
  // ===========================================================================

  logic               a_acked;
  logic               a_port;
  logic               a_stream;
  logic               b_stream;
  logic               a_stream_now;
  logic               b_stream_now;
  logic [CLASS_W-1:0] a_tc;
  logic               a_out;
  logic               b_acked;
  logic               b_port;
  logic [CLASS_W-1:0] b_tc;
  logic               b_out;
  logic               b_after_a;
  logic               a_ack_now;
  logic               b_ack_now;
  logic               a_new;
  logic               b_new;
  logic               a_port_now;
  logic               b_port_now;
  logic [CLASS_W-1:0] a_tc_now;
  logic [CLASS_W-1:0] b_tc_now;
  logic               a_deq_now    [2];
  logic               b_deq_now    [2];
  logic [CLASS_W-1:0] deq_tc_past  [2];

  // Acknowledgements and offers of the marks in this cycle
  always_comb begin
    a_ack_now    = 1'b0;
    b_ack_now    = 1'b0;
    a_new        = 1'b0;
    b_new        = 1'b0;
    a_port_now   = 1'b0;
    b_port_now   = 1'b0;
    a_stream_now = 1'b0;
    b_stream_now = 1'b0;
    a_tc_now     = '0;
    b_tc_now     = '0;
    for (int s = 0; s < Ports; s++) begin
      if (stream_valid[s] && stream_head[s].desc.mark == MARK_A) begin
        a_new = a_new || !stream_left[s];
        if (stream_ack[s] != 2'b00) begin
          a_ack_now = 1'b1;
          a_stream_now = s[0];
          a_port_now = stream_ack[s][1];
          a_tc_now = stream_head[s].desc.tc;
        end
      end
      if (stream_valid[s] && stream_head[s].desc.mark == MARK_B) begin
        b_new = b_new || !stream_left[s];
        if (stream_ack[s] != 2'b00) begin
          b_ack_now = 1'b1;
          b_stream_now = s[0];
          b_port_now = stream_ack[s][1];
          b_tc_now = stream_head[s].desc.tc;
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      a_deq_now[k] = deq_desc_valid[k] && deq_desc[k].mark == MARK_A;
      b_deq_now[k] = deq_desc_valid[k] && deq_desc[k].mark == MARK_B;
    end
  end

  // Each mark goes on one packet, offered once
  logic a_seen;
  logic b_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_seen <= 1'b0;
      b_seen <= 1'b0;
    end else begin
      a_seen <= a_seen || a_new;
      b_seen <= b_seen || b_new;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(a_seen && a_new));
      assume (!(b_seen && b_new));
      for (int s = 0; s < Ports; s++) begin
        for (int t = s + 1; t < Ports; t++) begin
          if (stream_valid[s] && stream_valid[t]) begin
            assume (stream_head[s].desc.mark == MARK_NONE ||
                    stream_head[s].desc.mark != stream_head[t].desc.mark);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_acked   <= 1'b0;
      a_out     <= 1'b0;
      b_acked   <= 1'b0;
      b_out     <= 1'b0;
      b_after_a <= 1'b0;
    end else begin
      if (a_ack_now) begin
        a_acked <= 1'b1;
        a_port  <= a_port_now;
        a_stream <= a_stream_now;
        a_tc    <= a_tc_now;
      end
      if (b_ack_now) begin
        b_acked <= 1'b1;
        b_port <= b_port_now;
        b_stream <= b_stream_now;
        b_tc <= b_tc_now;
        b_after_a <= a_acked && a_stream == b_stream_now && a_port == b_port_now
            && a_tc == b_tc_now;
      end
      if (a_deq_now[0] || a_deq_now[1]) begin
        a_out <= 1'b1;
      end
      if (b_deq_now[0] || b_deq_now[1]) begin
        b_out <= 1'b1;
      end
    end
    for (int k = 0; k < 2; k++) begin
      deq_tc_past[k] <= deq_tc[k];
    end
  end

  // Copies accepted in the match cycle are pushed in the next
  logic [1:0] ack_past[Ports];

  always_ff @(posedge clk) begin
    for (int s = 0; s < Ports; s++) begin
      if (!rst_n) begin
        ack_past[s] <= '0;
      end else begin
        ack_past[s] <= dut.accept[s];
      end
    end
  end

  // Queues granted by each refill arbiter
  localparam logic [SliceQueues-1:0] QueuesUsed = {ClassesUsed, ClassesUsed};

  logic [SliceQueues-1:0] refill_granted[Lanes];

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      if (!rst_n) begin
        refill_granted[l] <= '0;
      end else begin
        refill_granted[l] <= refill_granted[l] | dut.refill_grant[l];
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // A dequeued descriptor belongs to the class asked for, a watched packet
  // leaves its own queue once and after its acknowledgement, a packet
  // acknowledged after another of its stream and queue leaves after it.
  // Packets of two streams may leave in either order, because a copy that
  // finds no lane is held in the slice while other streams go on.

  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < 2; k++) begin
        `fv_lemma(deq_desc_valid[k] == deq_past[k]);
        if (deq_desc_valid[k]) begin
          `fv_lemma(deq_desc[k].tc == deq_tc_past[k]);
        end
`ifndef FV_LISTS
        if (a_deq_now[k]) begin
          assert (a_acked && !a_out);
          assert (a_port == k[0] && a_tc == deq_tc_past[k]);
        end
        if (b_deq_now[k]) begin
          assert (b_acked && !b_out);
          assert (!b_after_a || a_out);
        end
`endif
      end
`ifndef FV_LISTS
      assert (!(a_deq_now[0] && a_deq_now[1]));
      assert (!(b_deq_now[0] && b_deq_now[1]));
`endif

      // Both packets through one queue in order, and acknowledged together
      cover (b_deq_now[0] && b_after_a);
      cover (a_ack_now && b_ack_now && a_port_now == b_port_now && a_tc_now == b_tc_now);

      // A full turn of every refill arbiter
      for (int l = 0; l < Lanes; l++) begin
        cover ((refill_granted[l] & QueuesUsed) == QueuesUsed);
      end
    end
  end

  // ===========================================================================
  // Helper invariants
  // ===========================================================================
  // Entry j of a queue sits in lane ref_lane + j, at place j / Lanes of that
  // lane list. While a refill that leaves entries behind is in flight, the
  // stored head of its lane list is stale and the next pointer read for it is
  // the head.

  localparam int unsigned Descs = CFG.lane_descs;
  localparam int unsigned IdxW = desc_idx_w(CFG);
  localparam int unsigned LaneW = lane_w(CFG);
  localparam int unsigned QueueNumW = CLASS_W + 1;
  localparam int unsigned ListCountW = $clog2(Lanes * Descs + 1);
  localparam int unsigned PoolCountW = $clog2(Descs + 1);
  localparam int unsigned PfDepth = 3;
  localparam int unsigned PlaceW = 6;
  localparam int unsigned AgeW = 5;

  // Ages from the front of a queue
  localparam logic [AgeW-1:0] AgeDeq = 5'd0;
  localparam logic [AgeW-1:0] AgePrefetch = 5'd1;
  localparam logic [AgeW-1:0] AgeReturn = 5'd4;
  localparam logic [AgeW-1:0] AgeRead = 5'd5;
  localparam logic [AgeW-1:0] AgeList = 5'd6;
  localparam logic [AgeW-1:0] AgePush = 5'd14;
  localparam logic [AgeW-1:0] AgeHold = 5'd18;

  // ---------------------------------------------------------------------------
  // Unit state
  // ---------------------------------------------------------------------------

  fv_desc_t                  desc_mem    [      Lanes] [  Descs];
  logic     [      IdxW-1:0] next_mem    [      Lanes] [  Descs];
  logic     [      IdxW-1:0] free_mem    [      Lanes] [  Descs];
  logic     [PoolCountW-1:0] fresh_next  [      Lanes];
  logic     [      IdxW-1:0] free_wr_ptr [      Lanes];
  logic     [      IdxW-1:0] free_rd_ptr [      Lanes];
  logic     [PoolCountW-1:0] free_count  [      Lanes];
  logic                      fetch_fresh [      Lanes];
  logic                      fetch_list  [      Lanes];
  logic     [      IdxW-1:0] fetch_idx   [      Lanes];
  logic     [      IdxW-1:0] fetch_data  [      Lanes];
  logic     [      IdxW-1:0] ready_store [      Lanes] [      2] [2];
  logic                      ready_wr_ptr[      Lanes] [      2];
  logic                      ready_rd_ptr[      Lanes] [      2];
  logic     [           1:0] ready_count [      Lanes] [      2];
  logic                      push_odd    [      Lanes];
  logic                      pop_odd     [      Lanes];
  logic     [   PfDepth-1:0] pf_valid    [SliceQueues];
  fv_desc_t                  pf_desc     [SliceQueues] [PfDepth];

  for (genvar l = 0; l < Lanes; l++) begin : g_lane_state
    for (genvar d = 0; d < Descs; d++) begin : g_desc
      assign desc_mem[l][d] = dut.g_lane[l].u_pool.u_desc_ram.mem[d];
      assign next_mem[l][d] = dut.g_lane[l].u_pool.u_next_ram.mem[d];
      assign free_mem[l][d] = dut.g_lane[l].u_pool.u_list_ram.mem[d];
    end
    for (genvar h = 0; h < 2; h++) begin : g_ready
      assign ready_store[l][h][0] = dut.g_lane[l].u_pool.g_half[h].u_ready_fifo.store[0];
      assign ready_store[l][h][1] = dut.g_lane[l].u_pool.g_half[h].u_ready_fifo.store[1];
      assign ready_wr_ptr[l][h] = dut.g_lane[l].u_pool.g_half[h].u_ready_fifo.wr_ptr;
      assign ready_rd_ptr[l][h] = dut.g_lane[l].u_pool.g_half[h].u_ready_fifo.rd_ptr;
      assign ready_count[l][h] = dut.g_lane[l].u_pool.g_half[h].u_ready_fifo.count;
    end
    assign push_odd[l] = dut.g_lane[l].u_pool.push_odd;
    assign pop_odd[l] = dut.g_lane[l].u_pool.pop_odd;
    assign fresh_next[l]   = dut.g_lane[l].u_pool.fresh_next;
    assign free_wr_ptr[l]  = dut.g_lane[l].u_pool.list_wr_ptr;
    assign free_rd_ptr[l]  = dut.g_lane[l].u_pool.list_rd_ptr;
    assign free_count[l]   = dut.g_lane[l].u_pool.list_count;
    assign fetch_fresh[l]  = dut.g_lane[l].u_pool.fetch_fresh;
    assign fetch_list[l]   = dut.g_lane[l].u_pool.fetch_list;
    assign fetch_idx[l]    = dut.g_lane[l].u_pool.fetch_idx;
    assign fetch_data[l]   = dut.g_lane[l].u_pool.list_rd_data;
  end

  for (genvar q = 0; q < SliceQueues; q++) begin : g_queue_state
    assign pf_valid[q] = dut.g_queue[q].u_prefetch.entry_valid;
    for (genvar i = 0; i < PfDepth; i++) begin : g_entry
      assign pf_desc[q][i] = dut.g_queue[q].u_prefetch.entry_desc[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Lane lists
  // ---------------------------------------------------------------------------

  logic [        1:0] list_entries[SliceQueues] [Lanes];
  logic [   IdxW-1:0] list_first  [SliceQueues] [Lanes];
  logic [   IdxW-1:0] list_second [SliceQueues] [Lanes];
  logic [        3:0] list_place  [SliceQueues] [Lanes];
  logic               rd_more_now [      Lanes];
  logic [CLASS_W-1:0] queue_tc    [SliceQueues];

  always_comb begin
    for (int q = 0; q < SliceQueues; q++) begin
      queue_tc[q] = CLASS_W'(q);
      for (int l = 0; l < Lanes; l++) begin
        logic [LaneW-1:0] offset;
        logic [ListCountW-1:0] count;
        offset = LaneW'(l) - dut.ref_lane[q];
        count = dut.list_count[q];
        list_place[q][l] = 4'(offset);
        if (count > ListCountW'(offset)) begin
          list_entries[q][l] = 2'(((count - 1'b1 - ListCountW'(offset)) >> LaneW) + 1'b1);
        end else begin
          list_entries[q][l] = '0;
        end
        if (dut.ret_valid[l] && dut.ret_queue[l] == QueueNumW'(q) && dut.ret_more[l]) begin
          list_first[q][l] = dut.ret_next[l];
        end else if (dut.rd_valid[l] && dut.rd_queue[l] == QueueNumW'(q) && dut.rd_more[l]) begin
          list_first[q][l] = next_mem[l][dut.rd_idx[l]];
        end else begin
          list_first[q][l] = dut.list_head[q][l];
        end
        list_second[q][l] = next_mem[l][list_first[q][l]];
      end
    end
    for (int l = 0; l < Lanes; l++) begin
      rd_more_now[l] = list_entries[dut.rd_queue[l]][l] != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor places
  // ---------------------------------------------------------------------------
  // Every descriptor of a lane is in exactly one place: fresh, on the free
  // list, fetched, ready, listed or being read. A descriptor being pushed is
  // not counted apart, because it stays at the head of its ready half until
  // the pop at the end of the push cycle.

  logic [PlaceW-1:0] places[Lanes][Descs];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      for (int d = 0; d < Descs; d++) begin
        places[l][d] = PlaceW'(fresh_next[l] <= PoolCountW'(d));
        for (int i = 0; i < Descs; i++) begin
          if (PoolCountW'(IdxW'(IdxW'(i) - free_rd_ptr[l])) < free_count[l] && free_mem[l][i] == IdxW'(d)) begin
            places[l][d] = places[l][d] + 1'b1;
          end
        end
        if (fetch_fresh[l] && fetch_idx[l] == IdxW'(d)) begin
          places[l][d] = places[l][d] + 1'b1;
        end
        if (fetch_list[l] && fetch_data[l] == IdxW'(d)) begin
          places[l][d] = places[l][d] + 1'b1;
        end
        for (int h = 0; h < 2; h++) begin
          for (int i = 0; i < 2; i++) begin
            if (2'(1'(1'(i) - ready_rd_ptr[l][h])) < ready_count[l][h] && ready_store[l][h][i] == IdxW'(d)) begin
              places[l][d] = places[l][d] + 1'b1;
            end
          end
        end
        if (dut.rd_valid[l] && dut.rd_idx[l] == IdxW'(d)) begin
          places[l][d] = places[l][d] + 1'b1;
        end
        for (int q = 0; q < SliceQueues; q++) begin
          if (list_entries[q][l] >= 2'd1 && list_first[q][l] == IdxW'(d)) begin
            places[l][d] = places[l][d] + 1'b1;
          end
          if (list_entries[q][l] >= 2'd2 && list_second[q][l] == IdxW'(d)) begin
            places[l][d] = places[l][d] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watched packets in the slice
  // ---------------------------------------------------------------------------
  // The place of a mark gives its queue and its age, which is lower the
  // nearer the mark is to the front of that queue.

  logic [          6:0] mark_count [4];
  logic [QueueNumW-1:0] mark_queue [4];
  logic [     AgeW-1:0] mark_age   [4];
  logic                 mark_held  [4];
  logic                 mark_stream[4];

  always_comb begin
    for (int m = 0; m < 4; m++) begin
      mark_count[m] = '0;
      mark_queue[m] = '0;
      mark_age[m] = '0;
      mark_held[m] = 1'b0;
      mark_stream[m] = 1'b0;
      if (m != MARK_NONE) begin
        for (int s = 0; s < Ports; s++) begin
          if (dut.hold[s] != 2'b00 && dut.hold_desc[s].mark == mark_e'(m)) begin
            mark_count[m] += 1'b1;
            mark_queue[m] = {dut.hold[s][1], dut.hold_desc[s].tc};
            mark_age[m] = AgeHold;
            mark_held[m] = 1'b1;
            mark_stream[m] = s[0];
          end
        end
        for (int l = 0; l < Lanes; l++) begin
          if (dut.push_valid[l] && dut.push_desc[l].mark == mark_e'(m)) begin
            mark_count[m] += 1'b1;
            mark_queue[m] = dut.push_queue[l];
            mark_age[m] = AgePush + AgeW'(dut.push_rank[l]);
            mark_held[m] = 1'b1;
            mark_stream[m] = dut.push_stream[l][0];
          end
          for (int q = 0; q < SliceQueues; q++) begin
            if (list_entries[q][l] >= 2'd1 && desc_mem[l][list_first[q][l]].mark == mark_e'(m)) begin
              mark_count[m] += 1'b1;
              mark_queue[m] = QueueNumW'(q);
              mark_age[m]   = AgeList + AgeW'(list_place[q][l]);
            end
            if (list_entries[q][l] >= 2'd2 && desc_mem[l][list_second[q][l]].mark == mark_e'(m)) begin
              mark_count[m] += 1'b1;
              mark_queue[m] = QueueNumW'(q);
              mark_age[m]   = AgeList + AgeW'(list_place[q][l]) + AgeW'(Lanes);
            end
          end
          if (dut.rd_valid[l] && desc_mem[l][dut.rd_idx[l]].mark == mark_e'(m)) begin
            mark_count[m] += 1'b1;
            mark_queue[m] = dut.rd_queue[l];
            mark_age[m]   = AgeRead;
          end
          if (dut.ret_valid[l] && dut.ret_desc[l].mark == mark_e'(m)) begin
            mark_count[m] += 1'b1;
            mark_queue[m] = dut.ret_queue[l];
            mark_age[m]   = AgeReturn;
          end
        end
        for (int q = 0; q < SliceQueues; q++) begin
          for (int i = 0; i < PfDepth; i++) begin
            if (pf_valid[q][i] && pf_desc[q][i].mark == mark_e'(m)) begin
              mark_count[m] += 1'b1;
              mark_queue[m] = QueueNumW'(q);
              mark_age[m]   = AgePrefetch + AgeW'(i);
            end
          end
        end
        for (int k = 0; k < 2; k++) begin
          if (deq_desc_valid[k] && deq_desc[k].mark == mark_e'(m)) begin
            mark_count[m] += 1'b1;
            mark_queue[m] = {k[0], deq_tc_past[k]};
            mark_age[m]   = AgeDeq;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pools, lists and refills
  // ---------------------------------------------------------------------------
  // Reads of the queue of each returning refill, by lane
  logic             rd_behind[Lanes];
  logic [Lanes-1:0] rd_same  [Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_ret_lane
    for (genvar r = 0; r < Lanes; r++) begin : g_rd_lane
      assign rd_same[l][r] = dut.rd_valid[r] && dut.rd_queue[r] == dut.ret_queue[l];
    end
    assign rd_behind[l] = rd_same[l][(l+1)%Lanes];
  end

  always_comb begin
    if (rst_n) begin
      for (int l = 0; l < Lanes; l++) begin
        `fv_lemma(fresh_next[l] <= PoolCountW'(Descs));
        `fv_lemma(free_count[l] <= PoolCountW'(Descs));
        `fv_lemma(free_wr_ptr[l] == IdxW'(free_rd_ptr[l] + free_count[l]));
        for (int h = 0; h < 2; h++) begin
          `fv_lemma(ready_wr_ptr[l][h] == 1'(ready_rd_ptr[l][h] + ready_count[l][h]));
          `fv_lemma(ready_count[l][h] <= 2'd2);
        end
        `fv_lemma(
            ready_count[l][pop_odd[l]] == ready_count[l][!pop_odd[l]] + 2'(push_odd[l] != pop_odd[l]));
        if (dut.push_valid[l]) begin
          `fv_lemma(ready_count[l][pop_odd[l]] != '0);
          `fv_lemma(ready_store[l][pop_odd[l]][ready_rd_ptr[l][pop_odd[l]]] == dut.push_idx[l]);
        end
        `fv_lemma(!(fetch_fresh[l] && fetch_list[l]));
        for (int d = 0; d < Descs; d++) begin
          `fv_lemma(places[l][d] == PlaceW'(1));
        end

        // A refill in flight has moved its queue to the next lane
        if (dut.rd_valid[l]) begin
          `fv_lemma(dut.ref_lane[dut.rd_queue[l]] == LaneW'(l + 1));
          `fv_lemma(dut.rd_more[l] == rd_more_now[l]);
          `fv_lemma(desc_mem[l][dut.rd_idx[l]].tc == queue_tc[dut.rd_queue[l]]);
        end
        if (dut.ret_valid[l]) begin
          `fv_lemma(dut.ref_lane[dut.ret_queue[l]] == LaneW'(l + 1) + LaneW'(rd_behind[l]));
          `fv_lemma(!dut.ret_more[l] || list_entries[dut.ret_queue[l]][l] != '0);
          `fv_lemma(rd_same[l] == (rd_behind[l] ? 4'(1) << ((l + 1) % Lanes) : '0));
          `fv_lemma(dut.ret_desc[l].tc == queue_tc[dut.ret_queue[l]]);
        end

        // A push lands behind the queue's listed and earlier pushed entries
        if (dut.push_valid[l]) begin
          `fv_lemma(
              LaneW'(l) == dut.ref_lane[dut.push_queue[l]] +
                  LaneW'(dut.list_count[dut.push_queue[l]]) + dut.push_rank[l]);
          `fv_lemma((LaneW + 1)'(dut.push_rank[l]) < dut.push_count[dut.push_queue[l]]);
          `fv_lemma(dut.push_desc[l].tc == queue_tc[dut.push_queue[l]]);
        end
      end

      for (int l = 0; l < Lanes; l++) begin
        for (int r = l + 1; r < Lanes; r++) begin
          `fv_lemma(
              !(dut.ret_valid[l] && dut.ret_valid[r] && dut.ret_queue[l] == dut.ret_queue[r]));
          `fv_lemma(!(dut.rd_valid[l] && dut.rd_valid[r] && dut.rd_queue[l] == dut.rd_queue[r]));
        end
      end

      for (int q = 0; q < SliceQueues; q++) begin
        logic [LaneW:0] pushes;
        pushes = '0;
        for (int l = 0; l < Lanes; l++) begin
          pushes += (LaneW + 1)'(dut.push_valid[l] && dut.push_queue[l] == QueueNumW'(q));
        end
        `fv_lemma(pushes == dut.push_count[q]);
        `fv_lemma(dut.list_count[q] <= ListCountW'(Lanes * Descs));
        for (int l = 0; l < Lanes; l++) begin
          if (list_entries[q][l] != '0) begin
            `fv_lemma(
                dut.list_tail[q][l] == (list_entries[q][l] == 2'd1 ? list_first[q][l] :
                                                                       list_second[q][l]));
            `fv_lemma(desc_mem[l][list_first[q][l]].tc == queue_tc[q]);
          end
          if (list_entries[q][l] == 2'd2) begin
            `fv_lemma(desc_mem[l][list_second[q][l]].tc == queue_tc[q]);
          end
        end

        // Prefetch entries packed, of the queue's class, and counted by credit
        `fv_lemma(((pf_valid[q] + 1'b1) & pf_valid[q]) == '0);
        for (int i = 0; i < PfDepth; i++) begin
          if (pf_valid[q][i]) begin
            `fv_lemma(pf_desc[q][i].tc == queue_tc[q]);
          end
        end
      end

      // Acknowledged copies are being pushed, each in one lane
      for (int s = 0; s < Ports; s++) begin
        for (int k = 0; k < 2; k++) begin
          logic [LaneW:0] lanes;
          lanes = '0;
          for (int l = 0; l < Lanes; l++) begin
            lanes += (LaneW + 1)'(dut.push_valid[l] && dut.push_stream[l] == PortW'(s) &&
                                  dut.push_queue[l][CLASS_W] == k[0]);
          end
          `fv_lemma(lanes == (LaneW + 1)'(ack_past[s][k]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Enqueue match and idle queues
  // ---------------------------------------------------------------------------

  // The enqueue lanes follow from the lists, so the binary enqueue lane of the
  // assertion blocks is not needed here
  logic [LaneW-1:0] listed_end[SliceQueues];

  always_comb begin
    for (int q = 0; q < SliceQueues; q++) begin
      listed_end[q] = dut.ref_lane[q] + LaneW'(dut.list_count[q]);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int q = 0; q < SliceQueues; q++) begin
        if (!QueuesUsed[q]) begin
          `fv_lemma(dut.list_count[q] == '0);
          `fv_lemma(dut.credit[q] == '0);
          `fv_lemma(pf_valid[q] == '0);
          `fv_lemma(dut.u_enq_arb.enq_last[q] == dut.u_enq_arb.enq_hot[q]);
          `fv_lemma(!dut.u_enq_arb.run_full[q]);
        end
      end
      for (int s = 0; s < Ports; s++) begin
        if (dut.hold[s] != 2'b00) begin
          `fv_lemma(ClassesUsed[dut.hold_desc[s].tc]);
        end
      end
      for (int i = 0; i < Ports; i++) begin
        for (int j = 0; j < Ports; j++) begin
          `fv_lemma(
              dut.u_enq_arb.ahead[i][j] == (PortW'(PortW'(j) - dut.u_enq_arb.lead) < PortW'(PortW'(i) - dut.u_enq_arb.lead)));
        end
      end
      for (int q = 0; q < SliceQueues; q++) begin
        `fv_lemma(dut.u_enq_arb.enq_last[q] == Lanes'(1) << listed_end[q]);
        `fv_lemma(
            dut.u_enq_arb.enq_hot[q] == Lanes'(1) << LaneW'(listed_end[q] + dut.push_count[q]));
        for (int l = 0; l < Lanes; l++) begin
          if (dut.u_enq_arb.push_run[q][l]) begin
            `fv_lemma(dut.push_queue[l] == QueueNumW'(q));
          end
        end
      end
    end
  end

  logic [PfDepth:0] in_flight[SliceQueues];

  always_comb begin
    for (int q = 0; q < SliceQueues; q++) begin
      in_flight[q] = '0;
      for (int l = 0; l < Lanes; l++) begin
        in_flight[q] += (PfDepth + 1)'(dut.rd_valid[l] && dut.rd_queue[l] == QueueNumW'(q));
        in_flight[q] += (PfDepth + 1)'(dut.ret_valid[l] && dut.ret_queue[l] == QueueNumW'(q));
      end
      for (int i = 0; i < PfDepth; i++) begin
        in_flight[q] += (PfDepth + 1)'(pf_valid[q][i]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int q = 0; q < SliceQueues; q++) begin
        `fv_lemma((PfDepth + 1)'(dut.credit[q]) == in_flight[q]);
      end
    end
  end

`ifndef FV_LISTS
  // ---------------------------------------------------------------------------
  // Marks
  // ---------------------------------------------------------------------------
  // A mark is in the slice from its acknowledgement until it is dequeued,
  // in its own queue, and packet B stays behind packet A.

  always_comb begin
    if (rst_n) begin
      assert (mark_count[MARK_A] == 7'(a_acked && !a_out));
      assert (mark_count[MARK_B] == 7'(b_acked && !b_out));
      assert (!a_out || a_acked);
      assert (!b_out || b_acked);
      assert (!a_acked || a_seen);
      assert (!b_acked || b_seen);
      if (a_acked && !a_out) begin
        assert (mark_queue[MARK_A] == {a_port, a_tc});
      end
      if (b_acked && !b_out) begin
        assert (mark_queue[MARK_B] == {b_port, b_tc});
      end
      for (int s = 0; s < Ports; s++) begin
        if (dut.hold[s] != 2'b00 && dut.hold_desc[s].mark != MARK_NONE) begin
          assert ($countones(dut.hold[s]) == 1);
        end
      end
      if (mark_held[MARK_A]) begin
        assert (mark_stream[MARK_A] == a_stream);
      end
      if (mark_held[MARK_B]) begin
        assert (mark_stream[MARK_B] == b_stream);
      end
      if (b_after_a) begin
        assert (a_acked && b_acked && a_stream == b_stream && a_port == b_port && a_tc == b_tc);
        if (!a_out && !b_out) begin
          assert (mark_age[MARK_A] < mark_age[MARK_B]);
        end
      end
      for (int s = 0; s < Ports; s++) begin
        if (stream_left[s] && stream_next[s].desc.mark == MARK_A) begin
          assert (a_seen && !a_acked);
        end
        if (stream_left[s] && stream_next[s].desc.mark == MARK_B) begin
          assert (b_seen && !b_acked);
        end
        if (stream_left[s] && stream_next[s].desc.mark != MARK_NONE) begin
          assert ($countones(stream_next[s].targets) == 1);
        end
      end
    end
  end
`endif

endmodule
