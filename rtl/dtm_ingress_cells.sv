// =============================================================================
// dtm_ingress_cells.sv : ingress cell assembly, write request and enqueue
// =============================================================================

module dtm_ingress_cells #(
    parameter dtm_pkg::cfg_t CFG          = dtm_pkg::FULL_CFG,
    parameter int unsigned   PORT         = 0,
    parameter type           wr_req_t     = logic,
    parameter type           cell_id_t    = logic,
    parameter type           progress_t   = logic,
    parameter type           enq_req_t    = logic,
    parameter type           walk_job_t   = logic,
    parameter type           charge_ret_t = logic,
    parameter type           port_event_t = logic,
    parameter type           beat_t       = logic,
    parameter type           frame_info_t = logic,
    parameter type           decision_t   = logic
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 have_one,
    input  logic                 have_two,
    input  beat_t                head0,
    input  beat_t                head1,
    input  frame_info_t          info_head,
    input  logic                 info_empty,
    input  decision_t            decision_head,
    input  logic                 decision_empty,
    output logic           [1:0] stage_pops,
    output logic                 info_pop,
    output logic                 decision_pop,
    output logic                 wr_req_valid,
    output wr_req_t              wr_req,
    output dtm_pkg::cell_t       cell_data,
    input  logic                 wr_gnt_valid,
    input  cell_id_t             wr_gnt_cell,
    output progress_t            progress,
    output logic                 enq_valid,
    output enq_req_t             enq_req,
    input  logic                 enq_ready,
    output logic                 walk_valid,
    output walk_job_t            walk_job,
    input  logic                 walk_ready,
    output logic                 single_valid,
    output walk_job_t            single_job,
    output charge_ret_t          charge_ret,
    output port_event_t          rx_event
);

  // ===========================================================================
  // Sizes and local types
  // ===========================================================================

  localparam int unsigned Ports = CFG.ports;
  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned CellQueueDepth = 2;
  localparam int unsigned EnqDepth = 2;
  localparam int unsigned WalkDepth = 2;
  localparam int unsigned ByteCountW = dtm_pkg::LEN_W + 2;
  localparam int unsigned BeatIndexW = $clog2(dtm_pkg::CELL_BEATS);
  localparam int unsigned CellsW = dtm_pkg::CELLS_W;
  localparam int unsigned CopiesW = PortW + 1;

  typedef logic [Ports-1:0] target_mask_t;

  typedef struct packed {
    logic                        first;
    logic                        good;
    logic [dtm_pkg::LEN_W-1:0]   len;
    logic [dtm_pkg::CLASS_W-1:0] tc;
    logic [dtm_pkg::PG_W-1:0]    pg;
    logic                        ecn;
    logic                        ct;
    logic                        mcast;
    logic [CopiesW-1:0]          copies;
    target_mask_t                targets;
    logic [CellsW-1:0]           reserved;
    logic [CellsW-1:0]           cells;
  } cell_meta_t;

  typedef struct packed {
    cell_meta_t     meta;
    dtm_pkg::cell_t payload;
  } cell_entry_t;

  // ===========================================================================
  // Drain and cell assembly
  // ===========================================================================

  // Current frame
  logic                                frame_open;
  logic                                frame_accept;
  logic                                frame_ecn;
  target_mask_t                        frame_targets;
  logic         [  dtm_pkg::LEN_W-1:0] frame_len;
  logic         [dtm_pkg::CLASS_W-1:0] frame_tc;
  logic         [   dtm_pkg::PG_W-1:0] frame_pg;
  logic         [          CellsW-1:0] frame_reserved;
  logic                                frame_ct;
  logic                                frame_mcast;
  logic         [         CopiesW-1:0] frame_copies;
  logic         [      BeatIndexW-1:0] beat_index;
  logic         [          CellsW-1:0] cells_done;
  logic         [      ByteCountW-1:0] byte_count;
  logic                                cut;

  // Beats 0 to 2 of the cell being built
  logic         [ dtm_pkg::BEAT_W-1:0] assembly           [dtm_pkg::CELL_BEATS-1];

  // Context of the head beat
  logic                                fresh;
  logic                                context_ok;
  logic                                context_accept;
  logic                                context_ecn;
  target_mask_t                        context_targets;
  logic         [  dtm_pkg::LEN_W-1:0] context_len;
  logic         [dtm_pkg::CLASS_W-1:0] context_tc;
  logic         [   dtm_pkg::PG_W-1:0] context_pg;
  logic         [          CellsW-1:0] context_reserved;
  logic                                context_ct;
  logic                                context_mcast;
  logic         [         CopiesW-1:0] context_copies;
  logic         [      BeatIndexW-1:0] context_beat_index;
  logic         [          CellsW-1:0] context_cells_done;
  logic         [      ByteCountW-1:0] context_bytes;
  logic                                context_cut;

  logic                                keep_beat;
  logic                                single_full;
  logic                                single_done;
  logic                                pair_ok;
  logic                                pair_full;
  logic                                pair_done;
  logic                                take_pair;
  logic                                tail_last;
  logic                                tail_err;
  logic         [      ByteCountW+1:0] byte_sum;
  logic         [      ByteCountW-1:0] bytes_total;
  logic                                cell_full;
  logic                                cut_now;
  logic                                cell_done;
  logic                                mismatch;
  logic                                frame_err;
  logic                                drain;
  logic                                cell_ready;
  cell_entry_t                         new_entry;

  always_comb begin
    fresh      = !frame_open;
    context_ok = frame_open || !decision_empty;

    if (fresh) begin
      context_accept     = decision_head.accept;
      context_ecn        = decision_head.ecn;
      context_targets    = decision_head.targets;
      context_len        = info_head.len;
      context_tc         = info_head.tc;
      context_pg         = info_head.pg;
      context_reserved   = info_head.cells;
      context_ct         = decision_head.ct;
      context_mcast      = decision_head.mcast;
      context_copies     = decision_head.copies;
      context_beat_index = '0;
      context_cells_done = '0;
      context_bytes      = '0;
      context_cut        = 1'b0;
    end else begin
      context_accept     = frame_accept;
      context_ecn        = frame_ecn;
      context_targets    = frame_targets;
      context_len        = frame_len;
      context_tc         = frame_tc;
      context_pg         = frame_pg;
      context_reserved   = frame_reserved;
      context_ct         = frame_ct;
      context_mcast      = frame_mcast;
      context_copies     = frame_copies;
      context_beat_index = beat_index;
      context_cells_done = cells_done;
      context_bytes      = byte_count;
      context_cut        = cut;
    end

    // One beat, or two of the same frame that stay inside one cell
    keep_beat = context_accept && !context_cut;
    single_full = (context_beat_index == BeatIndexW'(dtm_pkg::CELL_BEATS - 1));
    single_done = keep_beat && (head0.side.last || single_full);
    pair_ok = have_two && !head0.side.last && !(keep_beat && single_full);
    pair_full = (context_beat_index == BeatIndexW'(dtm_pkg::CELL_BEATS - 2));
    pair_done = keep_beat && (head1.side.last || pair_full);
    take_pair = pair_ok && (!pair_done || cell_ready);
    tail_last = take_pair ? head1.side.last : head0.side.last;
    tail_err = take_pair ? head1.side.err : head0.side.err;
    cell_full = take_pair ? pair_full : single_full;
    cell_done = take_pair ? pair_done : single_done;

    // Byte count, saturating
    byte_sum = {2'b0, context_bytes} + (ByteCountW + 2)'(head0.side.bytes) +
        (take_pair ? (ByteCountW + 2)'(head1.side.bytes) : '0);
    bytes_total = (byte_sum[ByteCountW+1:ByteCountW] != '0) ? '1 : byte_sum[ByteCountW-1:0];
    mismatch = (bytes_total != ByteCountW'(context_len));

    // Cut at the reservation
    cut_now   = keep_beat && cell_full && !tail_last &&
        ((CellsW + 1)'(context_cells_done) + 1'b1 >= (CellsW + 1)'(context_reserved));
    frame_err = tail_last ? (tail_err || mismatch) : cut_now;

    drain = have_one && context_ok && (take_pair || !single_done || cell_ready);
  end

  assign stage_pops   = drain ? (take_pair ? 2'd2 : 2'd1) : 2'd0;
  assign info_pop     = drain && fresh;
  assign decision_pop = drain && fresh;

  // Completed cell
  always_comb begin
    for (int k = 0; k < dtm_pkg::CELL_BEATS; k++) begin
      if (k < dtm_pkg::CELL_BEATS - 1 && BeatIndexW'(k) < context_beat_index) begin
        new_entry.payload.data[k*dtm_pkg::BEAT_W+:dtm_pkg::BEAT_W] =
            assembly[(k < dtm_pkg::CELL_BEATS - 1) ? k : 0];
      end else if (BeatIndexW'(k) == context_beat_index || !take_pair) begin
        new_entry.payload.data[k*dtm_pkg::BEAT_W+:dtm_pkg::BEAT_W] = head0.data;
      end else begin
        new_entry.payload.data[k*dtm_pkg::BEAT_W+:dtm_pkg::BEAT_W] = head1.data;
      end
    end
    new_entry.payload.tag.last = tail_last || cut_now;
    new_entry.payload.tag.err  = frame_err;
    new_entry.meta.first       = (context_cells_done == '0);
    new_entry.meta.good        = !frame_err;
    new_entry.meta.len         = context_len;
    new_entry.meta.tc          = context_tc;
    new_entry.meta.pg          = context_pg;
    new_entry.meta.ecn         = context_ecn;
    new_entry.meta.ct          = context_ct;
    new_entry.meta.mcast       = context_mcast;
    new_entry.meta.copies      = context_copies;
    new_entry.meta.targets     = context_targets;
    new_entry.meta.reserved    = context_reserved;
    new_entry.meta.cells       = context_cells_done + 1'b1;
  end

  // Frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open     <= 1'b0;
      frame_accept   <= 1'b0;
      frame_ecn      <= 1'b0;
      frame_targets  <= '0;
      frame_len      <= '0;
      frame_tc       <= '0;
      frame_pg       <= '0;
      frame_reserved <= '0;
      frame_ct       <= 1'b0;
      frame_mcast    <= 1'b0;
      frame_copies   <= '0;
      beat_index     <= '0;
      cells_done     <= '0;
      byte_count     <= '0;
      cut            <= 1'b0;
    end else if (drain) begin
      frame_open <= !tail_last;
      byte_count <= bytes_total;
      cut        <= context_cut || cut_now;
      if (keep_beat) begin
        beat_index <= cell_done ? '0 : context_beat_index + 1'b1 + BeatIndexW'(take_pair);
      end else begin
        beat_index <= context_beat_index;
      end
      cells_done <= context_cells_done + CellsW'(cell_done);
      if (fresh) begin
        frame_accept   <= decision_head.accept;
        frame_ecn      <= decision_head.ecn;
        frame_targets  <= decision_head.targets;
        frame_len      <= info_head.len;
        frame_tc       <= info_head.tc;
        frame_pg       <= info_head.pg;
        frame_reserved <= info_head.cells;
        frame_ct       <= decision_head.ct;
        frame_mcast    <= decision_head.mcast;
        frame_copies   <= decision_head.copies;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drain && keep_beat && !cell_done) begin
      for (int k = 0; k < dtm_pkg::CELL_BEATS - 1; k++) begin
        if (context_beat_index == BeatIndexW'(k)) begin
          assembly[k] <= head0.data;
        end
        if (take_pair && context_beat_index + 1'b1 == BeatIndexW'(k)) begin
          assembly[k] <= head1.data;
        end
      end
    end
  end

  // Frame received
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_event <= '0;
    end else begin
      rx_event <= '0;
      if (drain && tail_last) begin
        rx_event.pkt   <= 1'b1;
        rx_event.bytes <= bytes_total[dtm_pkg::LEN_W-1:0];
        rx_event.drop  <= !context_accept;
        rx_event.err   <= context_accept && (context_cut || frame_err);
      end
    end
  end

  // ===========================================================================
  // Cell queue and write request
  // ===========================================================================

  logic                                       cell_push;
  logic                                       queue_push;
  logic                                       queue_pop;
  cell_entry_t                                queue_head;
  logic                                       queue_empty;
  logic                                       queue_full;
  logic        [$clog2(CellQueueDepth+1)-1:0] queue_count;

  logic                                       head_valid;
  cell_entry_t                                head_entry;
  logic                                       head_open;
  logic                                       head_from_queue;
  logic                                       head_from_drain;

  // Enqueue and walk room
  logic                                       enq_push;
  logic                                       enq_pop;
  logic                                       enq_empty;
  logic                                       enq_full;
  logic        [      $clog2(EnqDepth+1)-1:0] enq_count;
  logic                                       enq_room;
  logic                                       walk_push;
  logic                                       walk_pop;
  logic                                       walk_empty;
  logic                                       walk_full;
  logic        [     $clog2(WalkDepth+1)-1:0] walk_count;
  logic                                       walk_room;

  // A cut-through packet is enqueued with its first cell, a stored one with
  // its last good cell. A stored packet ending errored is discarded through
  // the walker.
  function automatic logic enqueues(cell_entry_t entry);
    return entry.meta.ct ? entry.meta.first : (entry.payload.tag.last && entry.meta.good);
  endfunction

  function automatic logic discards(cell_entry_t entry);
    return !entry.meta.ct && entry.payload.tag.last && !entry.meta.good;
  endfunction

  // A discard of one written cell skips the walk FIFO
  function automatic logic chain_discards(cell_entry_t entry);
    return discards(entry) && !entry.meta.first;
  endfunction

  // A cell takes a row only when its enqueue or walk job has room, so its
  // grant never has to wait on the downstream handshake.
  function automatic logic push_room(cell_entry_t entry, logic enq_ok, logic walk_ok);
    return (!enqueues(entry) || enq_ok) && (!chain_discards(entry) || walk_ok);
  endfunction

  always_comb begin
    enq_room  = (int'(enq_count) + int'(enq_push) - int'(enq_pop)) < int'(EnqDepth);
    walk_room = (int'(walk_count) + int'(walk_push) - int'(walk_pop)) < int'(WalkDepth);
  end

  assign cell_push = drain && cell_done;
  assign head_open = !head_valid || wr_gnt_valid;
  assign head_from_queue = head_open && !queue_empty && push_room(queue_head, enq_room, walk_room);
  assign head_from_drain = head_open && queue_empty && cell_push && push_room(
      new_entry, enq_room, walk_room
  );
  // A finished cell waits for a free queue entry even when the head frees one
  // in the same cycle, so the grant and the room checks stay out of the drain.
  // Grants are at least 2 cycles apart, so the queue refills between them.
  assign cell_ready = !queue_full;
  assign queue_pop = head_from_queue;
  assign queue_push = cell_push && !head_from_drain;

  dtm_fifo #(
      .T          (cell_entry_t),
      .DEPTH      (CellQueueDepth),
      .EARLY_WRITE(1'b1)
  ) u_cell_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(new_entry),
      .pop      (queue_pop),
      .head     (queue_head),
      .empty    (queue_empty),
      .full     (queue_full),
      .count    (queue_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_from_queue || head_from_drain) begin
      head_valid <= 1'b1;
    end else if (wr_gnt_valid) begin
      head_valid <= 1'b0;
    end
  end

  // The previous cell is the one granted now, or the last one granted
  cell_id_t    last_granted;
  cell_id_t    prev_cell;
  cell_entry_t head_next;

  assign prev_cell = wr_gnt_valid ? wr_gnt_cell : last_granted;
  assign head_next = queue_empty ? new_entry : queue_head;

  // The head is loaded whenever it is open, and head_valid alone tells
  // whether a cell was taken. The wide enable then skips the room checks.
  always_ff @(posedge clk) begin
    if (wr_gnt_valid) begin
      last_granted <= wr_gnt_cell;
    end
    if (head_open) begin
      head_entry        <= head_next;
      wr_req.prev_valid <= !head_next.meta.first;
      wr_req.prev       <= prev_cell;
      wr_req.first      <= head_next.meta.first;
      wr_req.last       <= head_next.payload.tag.last;
      wr_req.mcast      <= head_next.meta.mcast;
      wr_req.ct         <= head_next.meta.ct;
      wr_req.copies     <= head_next.meta.copies;
    end
  end

  assign wr_req_valid = head_valid;
  assign cell_data    = head_entry.payload;

  // ===========================================================================
  // Grant, progress and end of packet
  // ===========================================================================

  cell_id_t               packet_head;
  logic      [CellsW-1:0] committed;
  logic      [CellsW-1:0] committed_next;
  cell_id_t               grant_head;
  logic                   eop;
  logic                   discard;
  logic                   single_discard;
  logic      [CellsW-1:0] shortfall;
  enq_req_t               enq_in;
  walk_job_t              walk_in;

  always_comb begin
    committed_next = head_entry.meta.first ? CellsW'(1) : committed + 1'b1;
    grant_head     = head_entry.meta.first ? wr_gnt_cell : packet_head;
    eop            = wr_gnt_valid && head_entry.payload.tag.last;
    discard        = discards(head_entry);
    single_discard = discard && head_entry.meta.first;
    shortfall      = head_entry.meta.reserved - committed_next;
    enq_push       = wr_gnt_valid && enqueues(head_entry);
    walk_push      = wr_gnt_valid && discard && !single_discard;
  end

  // A cut-through descriptor names the reservation and the declared length,
  // because the packet is still being written when it is enqueued.
  always_comb begin
    enq_in            = '0;
    enq_in.desc.head  = grant_head;
    enq_in.desc.len   = head_entry.meta.len;
    enq_in.desc.cells = head_entry.meta.ct ? head_entry.meta.reserved : committed_next;
    enq_in.desc.src   = PortW'(PORT);
    enq_in.desc.pg    = head_entry.meta.pg;
    enq_in.desc.tc    = head_entry.meta.tc;
    enq_in.desc.mcast = head_entry.meta.mcast;
    enq_in.desc.ct    = head_entry.meta.ct;
    enq_in.desc.ecn   = head_entry.meta.ecn;
    enq_in.targets    = head_entry.meta.targets;

    walk_in           = '0;
    walk_in.head      = grant_head;
    walk_in.cells     = committed_next;
    walk_in.src       = PortW'(PORT);
    walk_in.pg        = head_entry.meta.pg;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed  <= '0;
      progress   <= '0;
      charge_ret <= '0;
    end else begin
      if (wr_gnt_valid) begin
        committed               <= committed_next;
        progress.valid          <= 1'b1;
        progress.head           <= grant_head;
        progress.committed      <= committed_next;
        progress.last_committed <= head_entry.payload.tag.last;
      end

      // Packet age, saturating
      if (wr_gnt_valid && head_entry.meta.first) begin
        progress.age <= '0;
      end else if (progress.age != '1) begin
        progress.age <= progress.age + 1'b1;
      end

      // Unused reservation, and for a discarded frame its queue and slice
      // charges. A cut-through frame ending errored is already queued and
      // returns only what it did not write.
      charge_ret <= '0;
      if (eop && (discard || shortfall != '0)) begin
        charge_ret.valid       <= 1'b1;
        charge_ret.src         <= PortW'(PORT);
        charge_ret.pg          <= head_entry.meta.pg;
        charge_ret.tc          <= head_entry.meta.tc;
        charge_ret.targets     <= head_entry.meta.targets;
        charge_ret.buf_cells   <= shortfall;
        charge_ret.queue_cells <= discard ? head_entry.meta.reserved : shortfall;
        charge_ret.desc        <= discard;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_gnt_valid && head_entry.meta.first) begin
      packet_head <= wr_gnt_cell;
    end
  end

  // ===========================================================================
  // Enqueue stream and walk jobs
  // ===========================================================================

  assign enq_pop  = enq_valid && enq_ready;
  assign walk_pop = walk_valid && walk_ready;

  dtm_fifo #(
      .T    (enq_req_t),
      .DEPTH(EnqDepth)
  ) u_enq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (enq_push),
      .push_data(enq_in),
      .pop      (enq_pop),
      .head     (enq_req),
      .empty    (enq_empty),
      .full     (enq_full),
      .count    (enq_count)
  );

  dtm_fifo #(
      .T    (walk_job_t),
      .DEPTH(WalkDepth)
  ) u_walk (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (walk_push),
      .push_data(walk_in),
      .pop      (walk_pop),
      .head     (walk_job),
      .empty    (walk_empty),
      .full     (walk_full),
      .count    (walk_count)
  );

  assign enq_valid  = !enq_empty;
  assign walk_valid = !walk_empty;

  // One-cell discards
  // The walker takes these in the cycle they are offered. Every one follows
  // its grant by exactly one cycle, and a bank is granted once per cycle, so
  // no two meet at one bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_valid <= 1'b0;
    end else begin
      single_valid <= wr_gnt_valid && single_discard;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_gnt_valid && single_discard) begin
      single_job <= walk_in;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_first_has_info :
  assert property (@(posedge clk) disable iff (!rst_n) have_one && fresh |-> !info_empty)
  else $error("first beat staged without frame info");

  a_admit_reserves :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain && fresh && decision_head.accept |->
      info_head.cells != '0 && info_head.cells <= CellsW'(dtm_pkg::MAX_CELLS))
  else $error("frame admitted with a reservation outside 1 to MAX_CELLS");

  a_no_cell_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_push |-> new_entry.meta.cells <= new_entry.meta.reserved)
  else $error("cell beyond the reservation");

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_gnt_valid |=> wr_req_valid && $stable(
      wr_req
  ) && $stable(
      cell_data
  ))
  else $error("write request dropped or changed before its grant");

  a_gnt_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) wr_gnt_valid |-> wr_req_valid)
  else $error("grant without request");

  a_gnt_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) wr_gnt_valid |=> !wr_gnt_valid)
  else $error("grants one cycle apart");

  a_committed_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_gnt_valid |-> committed_next == head_entry.meta.cells)
  else $error("committed cells disagree with cells assembled");

  a_first_prev :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> wr_req.prev_valid == !head_entry.meta.first)
  else $error("previous-cell flag wrong");

  a_enq_room :
  assert property (@(posedge clk) disable iff (!rst_n) enq_push |-> !enq_full || enq_pop)
  else $error("enqueue FIFO overflow");

  a_walk_room :
  assert property (@(posedge clk) disable iff (!rst_n) walk_push |-> !walk_full || walk_pop)
  else $error("walk FIFO overflow");

  a_enq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid && !enq_ready |=> enq_valid && $stable(
      enq_req
  ))
  else $error("enqueue request dropped or changed before it was taken");

  // The walk FIFO fills only behind a chain job that the walker refused in
  // the cycle before, because a cell takes the head only with room for its job
  logic walk_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_refused <= 1'b0;
    end else begin
      walk_refused <= walk_valid && !walk_ready;
    end
  end

  a_walk_full_behind_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_full |-> walk_refused && walk_job.cells > CellsW'(1))
  else $error("discard-job queue full without a chain job waiting at its head");

  a_single_one_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      single_valid |-> single_job.cells == CellsW'(1) && single_job.src == PortW'(PORT))
  else $error("one-cell discard names %0d cells", single_job.cells);

  a_walk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid && !walk_ready |=> walk_valid && $stable(
      walk_job
  ))
  else $error("walk job dropped or changed before it was taken");

  a_ct_no_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walk_push |-> !head_entry.meta.ct)
  else $error("walk job for a cut-through packet");

  a_ct_errored_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !head_entry.meta.good |->
      head_entry.payload.tag.last && head_entry.payload.tag.err)
  else $error("errored cell without the last and error flags");

  a_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> wr_req.mcast == (wr_req.copies > CopiesW'(1)) &&
      wr_req.copies != '0 && wr_req.copies == CopiesW'($countones(
      head_entry.meta.targets
  )))
  else $error("copy count disagrees with the target mask");

  a_charge_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_ret.valid |-> charge_ret.buf_cells <= charge_ret.queue_cells)
  else $error("charge return gives back more buffer than queue cells");

  a_pair_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n) drain && take_pair |-> !head0.side.last)
  else $error("two beats of different frames drained together");

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= ($bits(
      queue_count
  ))'(CellQueueDepth))
  else $error("cell queue count out of range");
`endif

endmodule
