// =============================================================================
// tb_qm_slice.sv : queue manager slice unit testbench
// =============================================================================

module tb_qm_slice;

  localparam dtm_pkg::cfg_t CFG = dtm_pkg::FULL_CFG;
  import dtm_pkg::*;
  `include "dtm_types.svh"

  localparam int unsigned SliceIndex = 3;
  localparam int unsigned FirstPort = 2 * SliceIndex;
  localparam int unsigned LocalQueues = 2 * CLASSES;
  localparam int unsigned LaneDescs = CFG.lane_descs;
  localparam int unsigned VisibleBound = 16;
  localparam int unsigned StreamBound = 64;

  // ---------------------------------------------------------------------------
  // Clock, reset and unit
  // ---------------------------------------------------------------------------

  logic                              clk;
  logic                              rst_n;
  logic                              stream_valid  [Ports];
  enq_req_t                          stream_head   [Ports];
  logic     [        1:0]            stream_ack    [Ports];
  logic     [CLASSES-1:0]            q_ready       [    2];
  logic     [CLASSES-1:0][LEN_W-1:0] q_len         [    2];
  logic                              deq_valid     [    2];
  logic     [CLASS_W-1:0]            deq_tc        [    2];
  logic                              deq_desc_valid[    2];
  desc_t                             deq_desc      [    2];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  dtm_qm_slice #(
      .CFG      (CFG),
      .SLICE    (SliceIndex),
      .enq_req_t(enq_req_t),
      .desc_t   (desc_t)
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

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  typedef struct {
    desc_t       desc;
    int unsigned id;
    int unsigned acked_at;
    bit          placed;
    int unsigned placed_at;
  } entry_t;

  typedef struct {
    int unsigned id;
    int          queue;
  } unplaced_t;

  string             test_name;
  int unsigned       seed;
  int unsigned       cycle;
  int unsigned       cycle_limit;
  bit                in_reset;
  bit                trace;

  // Replicator model: per stream a FIFO of requests and the copies still owed
  enq_req_t          stream_fifo       [      Ports] [$];
  port_mask_t        head_left         [      Ports];
  int unsigned       head_wait         [      Ports];
  int unsigned       stream_seq        [      Ports];
  logic        [1:0] acked_now         [      Ports];
  int unsigned       other_ack_pct;

  // Queue model, local queue k * CLASSES + c
  entry_t            queue_list        [LocalQueues] [$];
  unplaced_t         unplaced          [      Ports] [2] [$];
  int unsigned       next_id;
  int unsigned       enq_count         [LocalQueues];
  int unsigned       deq_count         [LocalQueues];
  int unsigned       head_due          [LocalQueues];

  // Scheduler model per local port
  int unsigned       deq_pct;
  int unsigned       last_deq          [          2];
  bit                deq_now           [          2];
  int unsigned       deq_class         [          2];
  int unsigned       deq_len           [          2];
  bit                deq_prev          [          2];
  int unsigned       deq_prev_tc       [          2];
  int unsigned       deq_prev_len      [          2];
  bit                force_on          [          2];
  int unsigned       force_class       [          2];
  bit                check_stream_wait;

  // Statistics
  int unsigned       copies_in;
  int unsigned       copies_out;
  int unsigned       max_acks_cycle;
  int unsigned       max_placed_cycle;
  int unsigned       max_visible;
  int unsigned       same_cycle_hits;
  int unsigned       foreign_heads;

  task automatic fail(input string reason);
    $display("TEST %s FAIL: %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1, "test failed");
  endtask

  function automatic port_mask_t own_ports();
    port_mask_t mask;
    mask              = '0;
    mask[FirstPort]   = 1'b1;
    mask[FirstPort+1] = 1'b1;
    return mask;
  endfunction

  function automatic logic [1:0] own_bits(input port_mask_t mask);
    return {mask[FirstPort+1], mask[FirstPort]};
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic desc_t random_desc(input int p, input int tc);
    desc_t desc;
    desc.head  = cell_id_t'(stream_seq[p] * Ports + p);
    desc.len   = LEN_W'($urandom_range(1, MAX_FRAME));
    desc.cells = len_to_cells(desc.len);
    desc.src   = PortW'(p);
    desc.pg    = PG_W'($urandom);
    desc.tc    = CLASS_W'(tc);
    desc.mcast = 1'($urandom);
    desc.ct    = 1'($urandom);
    desc.ecn   = 1'($urandom);
    stream_seq[p]++;
    return desc;
  endfunction

  // A request for one stream with the given own-port bits and random others
  task automatic push_request(input int p, input int tc, input logic [1:0] own, input bit others);
    enq_req_t request;
    request.desc                 = random_desc(p, tc);
    request.targets              = '0;
    request.targets[FirstPort]   = own[0];
    request.targets[FirstPort+1] = own[1];
    if (others) begin
      for (int port = 0; port < Ports; port++) begin
        if (port != FirstPort && port != FirstPort + 1 && $urandom_range(99) < 25) begin
          request.targets[port] = 1'b1;
        end
      end
    end
    if (request.targets == '0) request.targets[(FirstPort+2)%Ports] = 1'b1;
    if (stream_fifo[p].size() == 0) head_left[p] = request.targets;
    stream_fifo[p].push_back(request);
    copies_in += $countones(own);
  endtask

  task automatic push_random(input int p);
    logic [1:0] own;
    own = 2'($urandom);
    if ($urandom_range(99) < 10) own = 2'b00;
    push_request(p, $urandom_range(CLASSES - 1), own, 1'($urandom_range(99) < 40));
  endtask

  task automatic clear_streams();
    for (int p = 0; p < Ports; p++) begin
      stream_fifo[p].delete();
      head_left[p] = '0;
      head_wait[p] = 0;
      acked_now[p] = '0;
      unplaced[p][0].delete();
      unplaced[p][1].delete();
    end
  endtask

  task automatic clear_model();
    for (int q = 0; q < LocalQueues; q++) begin
      queue_list[q].delete();
      enq_count[q] = 0;
      deq_count[q] = 0;
      head_due[q]  = 0;
    end
    for (int k = 0; k < 2; k++) begin
      deq_now[k]  = 1'b0;
      deq_prev[k] = 1'b0;
      last_deq[k] = 0;
      force_on[k] = 1'b0;
    end
  endtask

  // Scheduler: picks a ready class from the registered queue state
  task automatic plan_dequeues();
    for (int k = 0; k < 2; k++) begin
      deq_now[k] = 1'b0;
      if (cycle < last_deq[k] + 2) continue;
      if (force_on[k]) begin
        if (q_ready[k][force_class[k]] === 1'b1) begin
          deq_now[k]   = 1'b1;
          deq_class[k] = force_class[k];
        end
      end else if ($urandom_range(99) < deq_pct) begin
        int choices[$];
        for (int c = 0; c < CLASSES; c++) if (q_ready[k][c] === 1'b1) choices.push_back(c);
        if (choices.size() > 0) begin
          deq_now[k]   = 1'b1;
          deq_class[k] = choices[$urandom_range(choices.size()-1)];
        end
      end
      if (deq_now[k]) begin
        deq_len[k]  = q_len[k][deq_class[k]];
        last_deq[k] = cycle;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // Order is kept per stream. Copies of different streams may enter a queue
  // in another order than their acknowledgements, because a copy that finds
  // no lane is held in the slice.
  function automatic int first_of_stream(input int q, input int stream);
    foreach (queue_list[q][i]) begin
      if (int'(queue_list[q][i].desc.src) == stream) return i;
    end
    return -1;
  endfunction

  task automatic check_dequeues();
    for (int k = 0; k < 2; k++) begin
      if (deq_desc_valid[k] !== deq_prev[k]) begin
        fail($sformatf(
             "deq_desc_valid[%0d] = %0b, dequeue in previous cycle %0b",
             k,
             deq_desc_valid[k],
             deq_prev[k]
             ));
      end
      if (deq_prev[k]) begin
        int q;
        int found;
        q = k * CLASSES + int'(deq_prev_tc[k]);
        if (queue_list[q].size() == 0)
          fail($sformatf("dequeue from empty queue %0d/%0d", k, deq_prev_tc[k]));
        found = first_of_stream(q, int'(deq_desc[k].src));
        if (found < 0 || queue_list[q][found].desc != deq_desc[k]) begin
          int unsigned seen_seq;
          int unsigned head_seq;
          seen_seq = int'(deq_desc[k].head);
          head_seq = (found < 0) ? 0 : int'(queue_list[q][found].desc.head);
          fail($sformatf(
               "port %0d class %0d delivered packet %0d of stream %0d, its oldest is %0d",
               k,
               deq_prev_tc[k],
               seen_seq,
               deq_desc[k].src,
               head_seq
               ));
        end
        if (!queue_list[q][found].placed) fail("packet dequeued before the slice placed it");
        if (deq_desc[k].len != LEN_W'(deq_prev_len[k])) begin
          fail($sformatf(
               "port %0d class %0d q_len was %0d, dequeued length %0d",
               k,
               deq_prev_tc[k],
               deq_prev_len[k],
               deq_desc[k].len
               ));
        end
        queue_list[q].delete(found);
        head_due[q] = cycle;
        if (trace) $display("cycle %0d dequeued port %0d class %0d", cycle, k, deq_prev_tc[k]);
        deq_count[q]++;
        copies_out++;
      end
    end
  endtask

  task automatic check_queue_state();
    for (int k = 0; k < 2; k++) begin
      for (int c = 0; c < CLASSES; c++) begin
        int q;
        q = k * CLASSES + c;
        if ($isunknown(q_ready[k][c])) fail($sformatf("q_ready[%0d][%0d] unknown", k, c));
        if (q_ready[k][c]) begin
          bit len_ok;
          if (queue_list[q].size() == 0)
            fail($sformatf("q_ready[%0d][%0d] with queue empty", k, c));
          len_ok = 1'b0;
          foreach (queue_list[q][i]) begin
            if (first_of_stream(
                    q, int'(queue_list[q][i].desc.src)
                ) == i && queue_list[q][i].desc.len == q_len[k][c]) begin
              len_ok = 1'b1;
            end
          end
          if (!len_ok)
            fail($sformatf(
                 "q_len[%0d][%0d] = %0d, head length %0d",
                 k,
                 c,
                 q_len[k][c],
                 queue_list[q][0].desc.len
                 ));
        end else begin
          int unsigned waited;
          int unsigned due;
          bit          any_placed;

          // A packet behind others cannot be shown before they leave, so the
          // wait starts at the later of the first placement and the last
          // dequeue of the queue
          any_placed = 1'b0;
          due        = cycle;
          foreach (queue_list[q][i]) begin
            if (queue_list[q][i].placed && queue_list[q][i].placed_at < due) begin
              due        = queue_list[q][i].placed_at;
              any_placed = 1'b1;
            end
          end
          if (head_due[q] > due) due = head_due[q];
          waited = any_placed ? cycle - due : 0;
          if (waited > max_visible) max_visible = waited;
          if (waited > VisibleBound) begin
            fail($sformatf(
                 "queue %0d/%0d holds %0d packets, q_ready low for %0d cycles",
                 k,
                 c,
                 queue_list[q].size(),
                 waited
                 ));
          end
        end
      end
    end
  endtask

  task automatic check_acks();
    int unsigned acks;
    acks = 0;
    for (int p = 0; p < Ports; p++) begin
      logic [1:0] ack;
      ack = stream_ack[p];
      acked_now[p] = '0;
      if ($isunknown(ack)) fail($sformatf("stream_ack[%0d] unknown", p));
      if (ack == '0) continue;
      if (stream_fifo[p].size() == 0) fail($sformatf("stream_ack[%0d] without a stream head", p));
      if ((ack & ~own_bits(head_left[p])) != '0) begin
        fail($sformatf(
             "stream_ack[%0d] = %b for a copy not owed (targets %b)", p, ack, own_bits(head_left[p])
             ));
      end
      for (int k = 0; k < 2; k++) begin
        int q;
        entry_t entry;
        if (!ack[k]) continue;
        q = k * CLASSES + int'(stream_fifo[p][0].desc.tc);
        if (trace) begin
          $display("cycle %0d stream %0d copy for port %0d class %0d", cycle, p, k,
                   stream_fifo[p][0].desc.tc);
        end
        if (deq_now[k] && deq_class[k] == stream_fifo[p][0].desc.tc &&
            queue_list[q].size() == 1) begin
          same_cycle_hits++;
        end
        entry.desc     = stream_fifo[p][0].desc;
        entry.id       = next_id++;
        entry.acked_at = cycle;
        entry.placed   = 1'b0;
        queue_list[q].push_back(entry);
        unplaced[p][k].push_back('{id: entry.id, queue: q});
        enq_count[q]++;
        acks++;
      end
      acked_now[p] = ack;
    end
    if (acks > max_acks_cycle) max_acks_cycle = acks;

    // Lane placements are read from the slice, because held copies are
    // placed after their acknowledgement
    acks = 0;
    for (int p = 0; p < Ports; p++) begin
      for (int k = 0; k < 2; k++) begin
        unplaced_t copy;
        if (dut.accept[p][k] !== 1'b1) continue;
        if (unplaced[p][k].size() == 0)
          fail($sformatf("stream %0d placed a copy for port %0d it never acknowledged", p, k));
        copy = unplaced[p][k].pop_front();
        foreach (queue_list[copy.queue][i]) begin
          if (queue_list[copy.queue][i].id == copy.id) begin
            queue_list[copy.queue][i].placed    = 1'b1;
            queue_list[copy.queue][i].placed_at = cycle;
          end
        end
        acks++;
      end
    end
    if (acks > Lanes) fail($sformatf("%0d copies placed in one cycle", acks));
    if (acks > max_placed_cycle) max_placed_cycle = acks;

    // Owed copies must not wait for ever
    for (int p = 0; p < Ports; p++) begin
      if (stream_fifo[p].size() > 0 && own_bits(head_left[p]) != '0 && acked_now[p] == '0) begin
        head_wait[p]++;
        if (trace && head_wait[p] > StreamBound - 8) begin
          $display("cycle %0d stream %0d waits %0d, owed %b class %0d", cycle, p, head_wait[p],
                   own_bits(head_left[p]), stream_fifo[p][0].desc.tc);
        end
        if (check_stream_wait && head_wait[p] > StreamBound) begin
          fail($sformatf("stream %0d head waited %0d cycles", p, head_wait[p]));
        end
      end else begin
        head_wait[p] = 0;
      end
    end
  endtask

  // Copies acknowledged this cycle, and copies taken by other slices, leave
  // the head in the next cycle
  task automatic update_streams();
    for (int p = 0; p < Ports; p++) begin
      if (stream_fifo[p].size() == 0) continue;
      head_left[p][FirstPort]   = head_left[p][FirstPort] & ~acked_now[p][0];
      head_left[p][FirstPort+1] = head_left[p][FirstPort+1] & ~acked_now[p][1];
      if ((head_left[p] & ~own_ports()) != '0 && $urandom_range(99) < other_ack_pct) begin
        head_left[p] = head_left[p] & own_ports();
      end
      if (head_left[p] == '0) begin
        void'(stream_fifo[p].pop_front());
        if (stream_fifo[p].size() > 0) head_left[p] = stream_fifo[p][0].targets;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  // Inputs change just after the falling edge, from registered outputs that
  // are already stable, and outputs are sampled just before the rising edge
  // where the same-cycle acknowledgements have settled.
  always begin
    @(negedge clk);
    #1;
    if (!in_reset) plan_dequeues();
    else for (int k = 0; k < 2; k++) deq_now[k] = 1'b0;
    for (int p = 0; p < Ports; p++) begin
      stream_valid[p] = (stream_fifo[p].size() > 0);
      stream_head[p]  = '0;
      if (stream_fifo[p].size() > 0) begin
        stream_head[p].desc    = stream_fifo[p][0].desc;
        stream_head[p].targets = head_left[p];
      end
    end
    for (int k = 0; k < 2; k++) begin
      deq_valid[k] = deq_now[k];
      deq_tc[k]    = deq_now[k] ? CLASS_W'(deq_class[k]) : CLASS_W'($urandom);
    end
    #3;
    if (in_reset) begin
      for (int k = 0; k < 2; k++) begin
        if (deq_desc_valid[k] !== 1'b0) fail("deq_desc_valid in reset");
        if (q_ready[k] !== '0) fail("q_ready in reset");
      end
    end else begin
      check_dequeues();
      check_queue_state();
      check_acks();
    end
    for (int k = 0; k < 2; k++) begin
      deq_prev[k]     = deq_now[k];
      deq_prev_tc[k]  = deq_class[k];
      deq_prev_len[k] = deq_len[k];
    end
    cycle++;
    if (cycle > cycle_limit) fail("watchdog expired");
    if (!in_reset) update_streams();
  end

  task automatic step();
    @(negedge clk);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    clear_streams();
    deq_pct  = 0;
    rst_n    = 1'b0;
    in_reset = 1'b1;
    repeat (cycles) step();
    rst_n = 1'b1;
    step();
    clear_model();
    in_reset = 1'b0;
  endtask

  function automatic int unsigned backlog();
    int unsigned count;
    count = 0;
    for (int p = 0; p < Ports; p++) count += stream_fifo[p].size();
    for (int q = 0; q < LocalQueues; q++) count += queue_list[q].size();
    return count;
  endfunction

  // Stops new traffic and dequeues until every stream and queue is empty
  task automatic drain(input int unsigned limit);
    int unsigned start;
    start         = cycle;
    deq_pct       = 100;
    other_ack_pct = 50;
    for (int k = 0; k < 2; k++) force_on[k] = 1'b0;
    while (backlog() > 0 || deq_prev[0] || deq_prev[1]) begin
      step();
      if (cycle - start > limit)
        fail($sformatf("%0d entries left after %0d cycles", backlog(), limit));
    end
    repeat (4) step();
    if (copies_out != copies_in) fail($sformatf("%0d copies in, %0d out", copies_in, copies_out));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Copies from every stream at once, to one queue and to spread queues
  task automatic test_all_streams();
    other_ack_pct = 30;
    for (int round = 0; round < 40; round++) begin
      int unsigned start;
      int tc;
      tc = $urandom_range(CLASSES - 1);
      for (int p = 0; p < Ports; p++) begin
        if (round % 2 == 0) push_request(p, tc, 2'b01 << (round % 4 == 0), 1'b0);
        else push_request(p, $urandom_range(CLASSES - 1), 2'($urandom_range(1, 3)), 1'b1);
      end
      start = cycle;
      while (1) begin
        bit owed;
        step();
        owed = 1'b0;
        for (int p = 0; p < Ports; p++) begin
          if (stream_fifo[p].size() > 0 && own_bits(head_left[p]) != '0) owed = 1'b1;
        end
        if (!owed) break;
        if (cycle - start > 40) fail("copies from all streams not accepted");
      end
      if (round % 8 == 7) drain(2000);
    end
    if (max_placed_cycle < Lanes)
      fail($sformatf("at most %0d copies placed per cycle", max_placed_cycle));
    drain(4000);
  endtask

  // One queue dequeued every 2 cycles without a gap
  task automatic test_back_to_back();
    for (int round = 0; round < 6; round++) begin
      int k;
      int tc;
      int unsigned start;
      int unsigned taken;
      k       = round % 2;
      tc      = $urandom_range(CLASSES - 1);
      deq_pct = 0;
      for (int n = 0; n < 100; n++) push_request(n % Ports, tc, 2'b01 << k, 1'b0);
      while (backlog() != queue_list[k*CLASSES+tc].size()) step();
      repeat (VisibleBound + 2) step();
      force_on[k]    = 1'b1;
      force_class[k] = tc;
      start          = cycle;
      taken          = copies_out;
      while (queue_list[k*CLASSES+tc].size() > 0) begin
        step();

        // The next head shows in the cycle after each dequeue
        if (queue_list[k*CLASSES+tc].size() > (deq_prev[k] ? 1 : 0) &&
            q_ready[k][tc] !== 1'b1) begin
          fail($sformatf(
               "q_ready[%0d][%0d] low after a dequeue with %0d packets left",
               k,
               tc,
               queue_list[k*CLASSES+tc].size() - (deq_prev[k] ? 1 : 0)
               ));
        end
        if (cycle - start > 2 * 100 + 4)
          fail($sformatf("100 dequeues took more than %0d cycles", 2 * 100 + 4));
      end
      force_on[k] = 1'b0;
      if (copies_out - taken != 100)
        fail($sformatf("%0d dequeues seen, 100 expected", copies_out - taken));
      drain(100);
    end
  endtask

  // Enqueue and dequeue of one queue in the same cycle, the queue holding one
  // packet. The copy is offered in the cycle of the dequeue and around it.
  task automatic test_same_cycle();
    other_ack_pct = 100;
    for (int round = 0; round < 48; round++) begin
      int k;
      int tc;
      int offset;
      k       = round % 2;
      tc      = (round / 2) % CLASSES;
      offset  = (round / 16) % 3;
      deq_pct = 0;
      push_request(round % Ports, tc, 2'b01 << k, 1'b0);
      while (queue_list[k*CLASSES+tc].size() != 1 || q_ready[k][tc] !== 1'b1) begin
        step();
        if (cycle > cycle_limit - 10) break;
      end
      while (cycle < last_deq[k] + 3) step();
      push_request((round + 5) % Ports, tc, 2'b01 << k, 1'b0);
      repeat (offset) step();
      force_on[k]    = 1'b1;
      force_class[k] = tc;
      step();
      force_on[k] = 1'b0;
      drain(200);
    end
    if (same_cycle_hits == 0) fail("no enqueue met a dequeue of a one-packet queue");
  endtask

  // Fill one queue until its lanes are full, then drain it
  task automatic test_lane_full();
    int tc;
    int unsigned stalled;
    int unsigned accepted;
    tc            = $urandom_range(CLASSES - 1);
    other_ack_pct = 100;
    while (copies_in < Lanes * LaneDescs + 64) begin
      for (int p = 0; p < Ports; p++) begin
        if (stream_fifo[p].size() < 4) push_request(p, tc, 2'b01, 1'b0);
      end
      step();
      if (cycle > cycle_limit - 10) break;
    end
    stalled = 0;
    while (stalled < 100) begin
      int unsigned held;
      held = queue_list[tc].size();
      step();
      stalled = (queue_list[tc].size() == held) ? stalled + 1 : 0;
      if (cycle > cycle_limit - 10) break;
    end
    accepted = queue_list[tc].size();
    $display("lane_full: %0d descriptors accepted before the slice held the streams", accepted);
    if (accepted < Lanes * LaneDescs) begin
      fail($sformatf("slice held at %0d descriptors, lanes hold %0d", accepted, Lanes * LaneDescs));
    end

    // Waiting copies go in as soon as dequeues free their lane
    deq_pct = 100;
    repeat (400) step();
    deq_pct = 0;
    repeat (20) step();
    if (backlog() != queue_list[tc].size()) begin
      fail("waiting copies not accepted after dequeues freed descriptors");
    end
    drain(Lanes * LaneDescs * 3);
  endtask

  task automatic test_random();
    check_stream_wait = 1'b1;
    for (int phase = 0; phase < 8; phase++) begin
      int unsigned load;
      load          = $urandom_range(5, 60);
      deq_pct       = $urandom_range(30, 100);
      other_ack_pct = $urandom_range(10, 90);
      for (int c = 0; c < 3000; c++) begin
        // Lanes stay far from full, so no copy has a reason to wait long
        for (int p = 0; p < Ports; p++) begin
          if (stream_fifo[p].size() < 6 && $urandom_range(99) < load && backlog() < 3000) begin
            push_random(p);
          end
        end
        step();
      end
    end
    check_stream_wait = 1'b0;
    drain(20000);
  endtask

  // Streams that hold no copy for this slice must never be acknowledged
  task automatic test_foreign();
    other_ack_pct = 20;
    deq_pct       = 80;
    for (int c = 0; c < 3000; c++) begin
      for (int p = 0; p < Ports; p++) begin
        if (stream_fifo[p].size() < 3 && $urandom_range(99) < 30) begin
          push_request(p, $urandom_range(CLASSES - 1), ($urandom_range(1
                       ) == 0) ? 2'b00 : 2'($urandom), 1'b1);
        end
      end
      for (int p = 0; p < Ports; p++) begin
        if (stream_fifo[p].size() > 0 && own_bits(head_left[p]) == '0) foreign_heads++;
      end
      step();
    end
    if (foreign_heads == 0) fail("no foreign stream head presented");
    drain(4000);
  endtask

  // Two streams offer, in one cycle, copies for two queues whose next lanes
  // are the same, one queue of each port. Each copy must take one lane and
  // leave by its own queue. The clash moves by one lane every round, so every
  // lane and the wrap of the lane sum are met.
  task automatic test_lane_clash();
    localparam int unsigned FirstClass = 4;
    localparam int unsigned SecondClass = 0;
    other_ack_pct = 100;
    for (int round = 0; round < 2 * Lanes; round++) begin
      int unsigned first_in;
      int unsigned second_in;
      int unsigned start;
      first_in  = enq_count[FirstClass];
      second_in = enq_count[CLASSES+SecondClass];
      if (first_in % Lanes != second_in % Lanes) fail("queues out of step before the clash");
      deq_pct = 0;
      push_request(round % Ports, FirstClass, 2'b01, 1'b0);
      push_request((round + 1) % Ports, SecondClass, 2'b10, 1'b0);
      start = cycle;
      while (enq_count[FirstClass] == first_in || enq_count[CLASSES+SecondClass] == second_in) begin
        step();
        if (cycle - start > 20) fail("clashing copies not accepted");
      end
      repeat (4) step();
      if (enq_count[FirstClass] != first_in + 1 || enq_count[CLASSES+SecondClass] != second_in + 1)
        fail("a clashing copy was accepted more than once");
      for (int q = 0; q < LocalQueues; q++) begin
        bit expected;
        expected = q == FirstClass || q == CLASSES + SecondClass;
        if (queue_list[q].size() != int'(expected))
          fail($sformatf("queue %0d holds %0d packets after the clash", q, queue_list[q].size()));
      end
      force_on[0]    = 1'b1;
      force_class[0] = FirstClass;
      force_on[1]    = 1'b1;
      force_class[1] = SecondClass;
      start          = cycle;
      while (queue_list[FirstClass].size() > 0 || queue_list[CLASSES+SecondClass].size() > 0) begin
        step();
        if (cycle - start > VisibleBound + 4) fail("clashing copies not delivered");
      end
      force_on[0] = 1'b0;
      force_on[1] = 1'b0;
      drain(100);
    end
  endtask

  // Offer rate of a stream. A lone stream must take a head in every cycle.
  // Then fifteen streams send to one queue while the remaining stream sends to
  // the other port, and every stream must keep the rate of 64-byte frames at
  // 100 Gb/s (84 bytes on the wire every 6.72 ns, 0.28 per 1,876 ps cycle).
  task automatic test_stream_rate();
    localparam int unsigned Heads = 64;
    localparam int unsigned IncastClass = 3;
    localparam int unsigned OtherClass = 0;
    localparam real FrameRate = 0.28;
    int unsigned start;
    int unsigned done_at      [Ports];
    real         worst;
    int unsigned worst_stream;
    other_ack_pct = 100;
    deq_pct       = 100;

    // Lone stream
    for (int n = 0; n < Heads; n++) push_request(0, IncastClass, 2'b01, 1'b0);
    start = cycle;
    while (stream_fifo[0].size() > 0) begin
      step();
      if (cycle - start > Heads + 2)
        fail($sformatf(
             "a lone stream took %0d heads in %0d cycles",
             Heads - stream_fifo[0].size(),
             cycle - start
             ));
    end
    drain(4000);

    // Incast with one stream to the other port
    for (int n = 0; n < Heads; n++) begin
      push_request(0, OtherClass, 2'b10, 1'b0);
      for (int p = 1; p < Ports; p++) push_request(p, IncastClass, 2'b01, 1'b0);
    end
    start = cycle;
    for (int p = 0; p < Ports; p++) done_at[p] = 0;
    while (backlog() != queue_list[IncastClass].size() + queue_list[CLASSES+OtherClass].size()) begin
      step();
      for (int p = 0; p < Ports; p++) begin
        if (done_at[p] == 0 && stream_fifo[p].size() == 0) done_at[p] = cycle - start;
      end
      if (cycle - start > 8 * Heads) fail("incast heads not accepted");
    end
    worst        = 1.0;
    worst_stream = 0;
    for (int p = 0; p < Ports; p++) begin
      real rate;
      rate = real'(Heads) / real'(done_at[p]);
      if (rate < worst) begin
        worst        = rate;
        worst_stream = p;
      end
    end
    $display("RESULT stream_rate.worst %.3f target %.2f (stream %0d, %0d heads in %0d cycles)",
             worst, FrameRate, worst_stream, Heads, done_at[worst_stream]);
    if (worst < FrameRate)
      fail($sformatf(
           "stream %0d took %0d heads in %0d cycles", worst_stream, Heads, done_at[worst_stream]));
    drain(20000);
  endtask

  task automatic test_reset();
    for (int round = 0; round < 4; round++) begin
      deq_pct       = 60;
      other_ack_pct = 40;
      for (int c = 0; c < 800 + $urandom_range(800); c++) begin
        for (int p = 0; p < Ports; p++) begin
          if (stream_fifo[p].size() < 6 && $urandom_range(99) < 40) push_random(p);
        end
        step();
      end
      apply_reset(1 + $urandom_range(3));
      copies_in  = 0;
      copies_out = 0;
      deq_pct    = 60;
      for (int c = 0; c < 1000; c++) begin
        for (int p = 0; p < Ports; p++) begin
          if (stream_fifo[p].size() < 6 && $urandom_range(99) < 30) push_random(p);
        end
        step();
      end
      drain(8000);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  task automatic run_one(input string name);
    test_name         = name;
    cycle             = 0;
    cycle_limit       = 400000;
    copies_in         = 0;
    copies_out        = 0;
    max_acks_cycle    = 0;
    max_placed_cycle  = 0;
    max_visible       = 0;
    same_cycle_hits   = 0;
    foreign_heads     = 0;
    check_stream_wait = 1'b0;
    other_ack_pct     = 50;
    for (int p = 0; p < Ports; p++) stream_seq[p] = $urandom;
    apply_reset(4);
    case (name)
      "all_streams":  test_all_streams();
      "back_to_back": test_back_to_back();
      "same_cycle":   test_same_cycle();
      "lane_full":    test_lane_full();
      "random":       test_random();
      "foreign":      test_foreign();
      "reset":        test_reset();
      "lane_clash":   test_lane_clash();
      "stream_rate":  test_stream_rate();
      default:        fail("unknown test");
    endcase
    if (copies_out == 0) fail("no copy delivered");
    $display(
        "%s: %0d copies delivered, up to %0d acknowledged and %0d placed per cycle, ready after %0d cycles",
        name, copies_out, max_acks_cycle, max_placed_cycle, max_visible);
    $display("TEST %s PASS", name);
  endtask

  initial begin
    string names[$];
    string name;
    names = '{
        "all_streams",
        "back_to_back",
        "same_cycle",
        "lane_full",
        "random",
        "foreign",
        "reset",
        "lane_clash",
        "stream_rate"
    };
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", name)) name = "all";
    trace       = $test$plusargs("trace");
    cycle_limit = 1000;
    rst_n       = 1'b0;
    in_reset    = 1'b1;
    deq_pct     = 0;
    clear_streams();
    clear_model();
    @(negedge clk);
    if (name == "all") begin
      foreach (names[i]) run_one(names[i]);
    end else begin
      run_one(name);
    end
    $finish;
  end

endmodule
