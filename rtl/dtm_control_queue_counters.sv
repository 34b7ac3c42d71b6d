// =============================================================================
// dtm_control_queue_counters.sv : per-queue enqueue, dequeue and drop counters
// =============================================================================

module dtm_control_queue_counters #(
    parameter  dtm_pkg::cfg_t CFG         = dtm_pkg::FULL_CFG,
    parameter  type           adm_event_t = logic,
    parameter  type           desc_t      = logic,
    parameter  type           enq_req_t   = logic,
    parameter  type           port_mask_t = logic,
    localparam int unsigned   Ports       = CFG.ports,
    localparam int unsigned   Queues      = dtm_pkg::queues(CFG),
    localparam int unsigned   QueueW      = dtm_pkg::queue_w(CFG)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    stream_valid  [Ports],
    input  enq_req_t                stream_head   [Ports],
    input  port_mask_t              stream_ack    [Ports],
    input  logic                    deq_desc_valid[Ports],
    input  desc_t                   deq_desc      [Ports],
    input  adm_event_t              adm_event     [Ports],
    input  logic                    rd_start,
    output logic                    rd_ready,
    input  logic       [QueueW-1:0] rd_queue,
    input  logic       [       3:0] rd_counter,
    output logic       [      63:0] rd_value
);

  localparam int unsigned Classes = dtm_pkg::CLASSES;
  localparam int unsigned ClassW = dtm_pkg::CLASS_W;
  localparam int unsigned LenW = dtm_pkg::LEN_W;
  localparam int unsigned HitW = $clog2(Ports + 1);
  localparam int unsigned SumW = LenW + $clog2(Ports);

  // Counter numbers, in register order
  localparam int unsigned EnqPkts = 0;
  localparam int unsigned EnqBytes = 1;
  localparam int unsigned DeqPkts = 2;
  localparam int unsigned DeqBytes = 3;
  localparam int unsigned WideCounters = 4;
  localparam int unsigned DropShared = 0;
  localparam int unsigned DropQueue = 1;
  localparam int unsigned DropDesc = 2;
  localparam int unsigned DropWred = 3;
  localparam int unsigned DropLossless = 4;
  localparam int unsigned EcnMarked = 5;
  localparam int unsigned NarrowCounters = 6;

  // A queue is flushed at least once every FlushGap cycles, because a register
  // read never takes the sweep's slot twice in a row. The accumulators are
  // sized for the largest increments over that gap.
  localparam int unsigned FlushGap = 2 * Queues;
  localparam int unsigned GapW = $clog2(FlushGap);
  localparam int unsigned NarrowAccW = HitW + GapW;
  localparam int unsigned WideAccW = SumW + GapW;

  typedef struct packed {
    port_mask_t        targets;
    logic [ClassW-1:0] tc;
    logic [LenW-1:0]   len;
  } enq_hit_t;

  typedef struct packed {
    logic              valid;
    logic [ClassW-1:0] tc;
    logic [LenW-1:0]   len;
  } deq_hit_t;

  typedef struct packed {
    port_mask_t [NarrowCounters-2:0] refused;
    port_mask_t                      marked;
    logic [ClassW-1:0]               tc;
  } drop_hit_t;

  // A 64-bit counter is stored with the carry out of its low half still
  // pending, so that a flush adds into each half in parallel.
  typedef struct packed {
    logic [31:0] high;
    logic        carry;
    logic [31:0] low;
  } wide_t;

  typedef struct packed {
    wide_t [WideCounters-1:0]        wide;
    logic [NarrowCounters-1:0][31:0] narrow;
  } entry_t;

  enq_hit_t             enq_hit   [ Ports];
  deq_hit_t             deq_hit   [ Ports];
  deq_hit_t             deq_late  [ Ports];
  drop_hit_t            drop_hit  [ Ports];
  logic      [HitW-1:0] enq_pkts  [Queues];
  logic      [SumW-1:0] enq_bytes [Queues];
  logic      [HitW-1:0] narrow_inc[Queues] [NarrowCounters];
  logic      [SumW-1:0] wide_inc  [Queues] [  WideCounters];

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------

  // Refusals are counted by their reason. Frames dropped from the request
  // alone carry no refused target, so they never reach a queue counter.
  // Targets marked for a descriptor limit or WRED take that reason, and the
  // rest the reason of the frame.
  function automatic logic [NarrowCounters-2:0] reason_hot(dtm_pkg::drop_e reason);
    logic [NarrowCounters-2:0] hot;
    hot = '0;
    case (reason)
      dtm_pkg::DROP_SHARED:   hot[DropShared] = 1'b1;
      dtm_pkg::DROP_QUEUE:    hot[DropQueue] = 1'b1;
      dtm_pkg::DROP_DESC:     hot[DropDesc] = 1'b1;
      dtm_pkg::DROP_WRED:     hot[DropWred] = 1'b1;
      dtm_pkg::DROP_LOSSLESS: hot[DropLossless] = 1'b1;
      default:                hot = '0;
    endcase
    return hot;
  endfunction

  port_mask_t [NarrowCounters-2:0] refused_by[Ports];

  always_comb begin
    for (int s = 0; s < Ports; s++) begin
      logic       [NarrowCounters-2:0] hot;
      port_mask_t                      rest;
      hot  = adm_event[s].valid ? reason_hot(adm_event[s].reason) : '0;
      rest = adm_event[s].refused & ~adm_event[s].refused_desc & ~adm_event[s].refused_wred;
      for (int k = 0; k < NarrowCounters - 1; k++) begin
        refused_by[s][k] = hot[k] ? rest : '0;
      end
      if (adm_event[s].valid) begin
        refused_by[s][DropDesc] = refused_by[s][DropDesc] | adm_event[s].refused_desc;
        refused_by[s][DropWred] = refused_by[s][DropWred] | adm_event[s].refused_wred;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Ports; s++) begin
        enq_hit[s]  <= '0;
        deq_hit[s]  <= '0;
        drop_hit[s] <= '0;
      end
    end else begin
      for (int s = 0; s < Ports; s++) begin
        enq_hit[s].targets  <= stream_valid[s] ? stream_ack[s] : '0;
        enq_hit[s].tc       <= stream_head[s].desc.tc;
        enq_hit[s].len      <= stream_head[s].desc.len;
        deq_hit[s].valid    <= deq_desc_valid[s];
        deq_hit[s].tc       <= deq_desc[s].tc;
        deq_hit[s].len      <= deq_desc[s].len;
        drop_hit[s].refused <= refused_by[s];
        drop_hit[s].marked  <= adm_event[s].valid && adm_event[s].ecn ? adm_event[s].admitted : '0;
        drop_hit[s].tc      <= adm_event[s].tc;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Increments
  // ---------------------------------------------------------------------------

  // Every stream may hand a copy to one queue in the same cycle, so each
  // queue sums its hits over all streams. The sums are registered before the
  // accumulators, and the dequeue hits are delayed by the same stage so that
  // every counter lags its events equally.
  //
  // The sums are built from explicit gates, a carry-save tree of full adders
  // and one parallel-prefix adder, because an adder expression leaves the
  // structure to the mapper and a ripple of its choosing does not fit the
  // cycle. The depth is fixed by the number of streams.

  localparam int unsigned PrefixLevels = $clog2(SumW);

  typedef logic [SumW-1:0] term_t;

  // Full-adder levels that reduce the terms to two rows
  function automatic int unsigned tree_levels(int unsigned terms);
    int unsigned rows;
    int unsigned levels;
    rows   = terms;
    levels = 0;
    while (rows > 2) begin
      rows   = 2 * (rows / 3) + rows % 3;
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int unsigned TreeLevels = tree_levels(Ports);

  // Sklansky prefix adder
  function automatic term_t prefix_add(term_t a, term_t b);
    term_t generate_bits;
    term_t propagate_bits;
    term_t group_generate;
    term_t group_propagate;
    term_t next_generate;
    term_t next_propagate;
    generate_bits   = a & b;
    propagate_bits  = a ^ b;
    group_generate  = generate_bits;
    group_propagate = propagate_bits;
    for (int level = 0; level < PrefixLevels; level++) begin
      next_generate  = group_generate;
      next_propagate = group_propagate;
      for (int i = 0; i < SumW; i++) begin
        if (((i >> level) & 1) == 1) begin
          next_generate[i]  = group_generate[i] |
              (group_propagate[i] & group_generate[((i >> level) << level) - 1]);
          next_propagate[i] = group_propagate[i] & group_propagate[((i >> level) << level) - 1];
        end
      end
      group_generate  = next_generate;
      group_propagate = next_propagate;
    end
    return propagate_bits ^ {group_generate[SumW-2:0], 1'b0};
  endfunction

  // Carry-save tree over the streams, then one prefix adder. Rows past the
  // live ones are zero, so each level takes the rows in fixed triples.
  function automatic term_t tree_sum(term_t terms[Ports]);
    term_t rows[Ports];
    term_t next[Ports];
    rows = terms;
    for (int level = 0; level < TreeLevels; level++) begin
      for (int i = 0; i < Ports; i++) begin
        next[i] = '0;
      end
      for (int t = 0; t < Ports / 3; t++) begin
        term_t a;
        term_t b;
        term_t c;
        a           = rows[3*t];
        b           = rows[3*t+1];
        c           = rows[3*t+2];
        next[2*t]   = a ^ b ^ c;
        next[2*t+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end
      for (int r = 0; r < Ports % 3; r++) begin
        next[2*(Ports/3)+r] = rows[3*(Ports/3)+r];
      end
      rows = next;
    end
    if (Ports == 1) begin
      return rows[0];
    end
    return prefix_add(rows[0], rows[1]);
  endfunction

  logic [HitW-1:0] pkts_sum  [Queues];
  logic [SumW-1:0] bytes_sum [Queues];
  logic [HitW-1:0] counts_sum[Queues] [NarrowCounters];

  for (genvar q = 0; q < Queues; q++) begin : g_sum
    localparam int unsigned Port = q / Classes;
    localparam logic [ClassW-1:0] Class = ClassW'(q % Classes);

    always_comb begin
      term_t pkt_terms  [Ports];
      term_t byte_terms [Ports];
      term_t count_terms[NarrowCounters][Ports];
      for (int s = 0; s < Ports; s++) begin
        logic hit;
        logic same_class;
        hit           = enq_hit[s].targets[Port] && enq_hit[s].tc == Class;
        same_class    = drop_hit[s].tc == Class;
        pkt_terms[s]  = SumW'(hit);
        byte_terms[s] = hit ? SumW'(enq_hit[s].len) : '0;
        for (int k = 0; k < NarrowCounters - 1; k++) begin
          count_terms[k][s] = SumW'(same_class && drop_hit[s].refused[k][Port]);
        end
        count_terms[EcnMarked][s] = SumW'(same_class && drop_hit[s].marked[Port]);
      end
      pkts_sum[q]  = HitW'(tree_sum(pkt_terms));
      bytes_sum[q] = tree_sum(byte_terms);
      for (int k = 0; k < NarrowCounters; k++) begin
        counts_sum[q][k] = HitW'(tree_sum(count_terms[k]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Ports; s++) begin
        deq_late[s] <= '0;
      end
      for (int q = 0; q < Queues; q++) begin
        enq_pkts[q]  <= '0;
        enq_bytes[q] <= '0;
        for (int k = 0; k < NarrowCounters; k++) begin
          narrow_inc[q][k] <= '0;
        end
      end
    end else begin
      for (int s = 0; s < Ports; s++) begin
        deq_late[s] <= deq_hit[s];
      end
      enq_pkts   <= pkts_sum;
      enq_bytes  <= bytes_sum;
      narrow_inc <= counts_sum;
    end
  end

  for (genvar q = 0; q < Queues; q++) begin : g_inc
    localparam int unsigned Port = q / Classes;
    localparam logic [ClassW-1:0] Class = ClassW'(q % Classes);

    logic dequeued;
    assign dequeued              = deq_late[Port].valid && deq_late[Port].tc == Class;
    assign wide_inc[q][EnqPkts]  = SumW'(enq_pkts[q]);
    assign wide_inc[q][EnqBytes] = enq_bytes[q];
    assign wide_inc[q][DeqPkts]  = SumW'(dequeued);
    assign wide_inc[q][DeqBytes] = dequeued ? SumW'(deq_late[Port].len) : '0;
  end

  // ===========================================================================
  // Flush pipeline
  // ===========================================================================
  // The counters live in one RAM word per queue. Each queue gathers its
  // events in a short accumulator, and a sweep adds one accumulator per cycle
  // into its RAM word: read in flush stage 0, accumulator taken, added and
  // written back in stage 1. A register read flushes its queue in the sweep's
  // place and answers with the word written.

  localparam int unsigned Stages = 3;

  typedef struct packed {
    logic [WideCounters-1:0][WideAccW-1:0]     wide;
    logic [NarrowCounters-1:0][NarrowAccW-1:0] narrow;
  } acc_t;

  // Source of the old word in stage 1, one-hot
  typedef struct packed {
    logic written;
    logic ram;
  } source_t;

  logic                     flush_valid   [  Stages];
  logic    [    QueueW-1:0] flush_queue   [Stages-1];
  logic                     flush_read    [  Stages];
  logic    [    Queues-1:0] flush_hot;
  logic                     flush_again;
  logic    [    QueueW-1:0] sweep_queue;
  logic    [    Queues-1:0] entry_written;
  entry_t                   ram_entry;
  acc_t                     acc_flushed;
  source_t                  source;
  entry_t                   old_entry;
  entry_t                   new_entry;
  entry_t                   write_entry;

  logic    [  WideAccW-1:0] wide_acc      [  Queues] [  WideCounters];
  logic    [NarrowAccW-1:0] narrow_acc    [  Queues] [NarrowCounters];

  // Accumulator bits in use per wide counter
  function automatic logic [WideAccW-1:0] wide_acc_mask(int unsigned counter);
    int unsigned width;
    case (counter)
      EnqPkts:  width = HitW + GapW;
      DeqPkts:  width = 1 + GapW;
      DeqBytes: width = LenW + GapW;
      default:  width = WideAccW;
    endcase
    return WideAccW'((33'd1 << width) - 33'd1);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 0, queue choice and RAM read
  // ---------------------------------------------------------------------------
  // A read is refused in the cycle after a read, so the sweep keeps at least
  // every other slot and reaches every queue within FlushGap cycles.

  assign flush_valid[0] = 1'b1;
  assign flush_read[0]  = rd_start;
  assign flush_queue[0] = rd_start ? rd_queue : sweep_queue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_queue <= '0;
      rd_ready    <= 1'b1;
    end else begin
      if (!rd_start) begin
        sweep_queue <= (sweep_queue == QueueW'(Queues - 1)) ? '0 : sweep_queue + 1'b1;
      end
      rd_ready <= !rd_start;
    end
  end

  dtm_ram_1r1w #(
      .DEPTH(Queues),
      .WIDTH($bits(entry_t))
  ) u_ram (
      .clk    (clk),
      .wr_en  (flush_valid[1]),
      .wr_addr(flush_queue[1]),
      .wr_data(new_entry),
      .rd_en  (flush_valid[0]),
      .rd_addr(flush_queue[0]),
      .rd_data(ram_entry)
  );

  // The RAM returns the old word for a read in the cycle of a write to the
  // same address, so a queue flushed in two consecutive cycles takes the word
  // written in the first from a register. A word never written since reset
  // reads as zero.
  assign flush_again = flush_valid[1] && flush_queue[1] == flush_queue[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 1; s < Stages; s++) begin
        flush_valid[s] <= 1'b0;
        flush_read[s]  <= 1'b0;
      end
      flush_hot     <= '0;
      source        <= '0;
      entry_written <= '0;
    end else begin
      for (int s = 1; s < Stages; s++) begin
        flush_valid[s] <= flush_valid[s-1];
        flush_read[s]  <= flush_read[s-1];
      end
      flush_hot      <= Queues'(1) << flush_queue[0];
      source.written <= flush_again;
      source.ram     <= !flush_again && entry_written[flush_queue[0]];
      if (flush_valid[1]) begin
        entry_written <= entry_written | flush_hot;
      end
    end
  end

  always_ff @(posedge clk) begin
    flush_queue[1] <= flush_queue[0];
  end

  // ---------------------------------------------------------------------------
  // Stage 1, accumulator, sum and RAM write
  // ---------------------------------------------------------------------------
  // The queue is held one-hot, so the accumulator is taken by an AND-OR tree.

  always_comb begin
    acc_flushed = '0;
    for (int q = 0; q < Queues; q++) begin
      for (int k = 0; k < WideCounters; k++) begin
        acc_flushed.wide[k] = acc_flushed.wide[k] | (flush_hot[q] ? wide_acc[q][k] : '0);
      end
      for (int k = 0; k < NarrowCounters; k++) begin
        acc_flushed.narrow[k] = acc_flushed.narrow[k] | (flush_hot[q] ? narrow_acc[q][k] : '0);
      end
    end
  end

  always_comb begin
    old_entry = source.ram ? ram_entry : '0;
    old_entry = old_entry | (source.written ? write_entry : '0);
  end

  always_comb begin
    new_entry = old_entry;
    for (int k = 0; k < WideCounters; k++) begin
      logic [32:0] low_sum;
      low_sum                 = {1'b0, old_entry.wide[k].low} + 33'(acc_flushed.wide[k]);
      new_entry.wide[k].low   = low_sum[31:0];
      new_entry.wide[k].carry = low_sum[32];
      new_entry.wide[k].high  = old_entry.wide[k].high + 32'(old_entry.wide[k].carry);
    end
    for (int k = 0; k < NarrowCounters; k++) begin
      new_entry.narrow[k] = old_entry.narrow[k] + 32'(acc_flushed.narrow[k]);
    end
  end

  always_ff @(posedge clk) begin
    write_entry <= new_entry;
  end

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  // A queue in flush stage 1 hands its accumulator to the sum and restarts
  // from the increments of the same cycle.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < Queues; q++) begin
        for (int k = 0; k < WideCounters; k++) begin
          wide_acc[q][k] <= '0;
        end
        for (int k = 0; k < NarrowCounters; k++) begin
          narrow_acc[q][k] <= '0;
        end
      end
    end else begin
      for (int q = 0; q < Queues; q++) begin
        logic flushed;
        flushed = flush_valid[1] && flush_hot[q];
        for (int k = 0; k < WideCounters; k++) begin
          wide_acc[q][k] <= ((flushed ? '0 : wide_acc[q][k]) + WideAccW'(wide_inc[q][k])) &
                            wide_acc_mask(k);
        end
        for (int k = 0; k < NarrowCounters; k++) begin
          narrow_acc[q][k] <= (flushed ? '0 : narrow_acc[q][k]) + NarrowAccW'(narrow_inc[q][k]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_value <= '0;
    end else if (flush_read[Stages-1]) begin
      if (32'(rd_counter) < WideCounters) begin
        rd_value <= {
          write_entry.wide[rd_counter[1:0]].high + 32'(write_entry.wide[rd_counter[1:0]].carry),
          write_entry.wide[rd_counter[1:0]].low
        };
      end else if (32'(rd_counter) < WideCounters + NarrowCounters) begin
        rd_value <= {32'd0, write_entry.narrow[32'(rd_counter)-WideCounters]};
      end else begin
        rd_value <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [31:0] ack_total;
  logic [31:0] pkts_total;

  always_comb begin
    ack_total  = '0;
    pkts_total = '0;
    for (int s = 0; s < Ports; s++) begin
      ack_total = ack_total + 32'($countones(enq_hit[s].targets));
    end
    for (int q = 0; q < Queues; q++) begin
      pkts_total = pkts_total + 32'(enq_pkts[q]);
    end
  end

  a_enqueues_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) pkts_total == $past(ack_total))
  else $error("enqueue events lost between stages");

  for (genvar s = 0; s < Ports; s++) begin : g_check
    logic [Ports-1:0] refused_any;
    logic [Ports-1:0] refused_twice;

    always_comb begin
      refused_any   = '0;
      refused_twice = '0;
      for (int k = 0; k < NarrowCounters - 1; k++) begin
        refused_twice = refused_twice | (refused_any & drop_hit[s].refused[k]);
        refused_any   = refused_any | drop_hit[s].refused[k];
      end
    end

    a_one_reason :
    assert property (@(posedge clk) disable iff (!rst_n) refused_twice == '0)
    else $error("stream %0d: refusal with more than one reason", s);

    a_refused_admitted :
    assert property (@(posedge clk) disable iff (!rst_n) (refused_any & drop_hit[s].marked) == '0)
    else $error("ingress %0d: target both refused and admitted", s);
  end

  // Reference counters, one flop counter per event, and the age of every
  // accumulator
  logic [63:0] ref_wide  [Queues][WideCounters];
  logic [31:0] ref_narrow[Queues][NarrowCounters];
  int unsigned acc_age   [Queues];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < Queues; q++) begin
        acc_age[q] <= 0;
        for (int k = 0; k < WideCounters; k++) begin
          ref_wide[q][k] <= '0;
        end
        for (int k = 0; k < NarrowCounters; k++) begin
          ref_narrow[q][k] <= '0;
        end
      end
    end else begin
      for (int q = 0; q < Queues; q++) begin
        acc_age[q] <= (flush_valid[1] && flush_hot[q]) ? 1 : acc_age[q] + 1;
        for (int k = 0; k < WideCounters; k++) begin
          ref_wide[q][k] <= ref_wide[q][k] + 64'(wide_inc[q][k]);
        end
        for (int k = 0; k < NarrowCounters; k++) begin
          ref_narrow[q][k] <= ref_narrow[q][k] + 32'(narrow_inc[q][k]);
        end
      end
    end
  end

  // Events counted up to the cycle before the handover, against the sum
  logic flush_matches;

  always_comb begin
    flush_matches = 1'b1;
    for (int k = 0; k < WideCounters; k++) begin
      if ({new_entry.wide[k].high, 32'd0} + {31'd0, new_entry.wide[k].carry, new_entry.wide[k].low}
          != ref_wide[flush_queue[1]][k]) begin
        flush_matches = 1'b0;
      end
    end
    for (int k = 0; k < NarrowCounters; k++) begin
      if (new_entry.narrow[k] != ref_narrow[flush_queue[1]][k]) begin
        flush_matches = 1'b0;
      end
    end
  end

  a_flush_sum :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid[1] |-> flush_matches)
  else $error("queue %0d: flushed counters differ from their events", flush_queue[1]);

  a_flush_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid[1] |-> flush_hot == Queues'(1) << flush_queue[1])
  else $error("flush queue and its one-hot select differ");

  a_source_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(source))
  else $error("old counter word taken from more than one source");

  for (genvar q = 0; q < Queues; q++) begin : g_age_check
    a_flush_gap :
    assert property (@(posedge clk) disable iff (!rst_n) acc_age[q] <= FlushGap)
    else $error("queue %0d not flushed for %0d cycles", q, acc_age[q]);
  end

  a_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_start |-> rd_ready)
  else $error("queue counter read started while refused");

  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rd_start |=> !rd_start)
  else $error("queue counter reads in consecutive cycles");
`endif

endmodule
