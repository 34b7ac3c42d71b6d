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

  enq_hit_t              enq_hit   [ Ports];
  deq_hit_t              deq_hit   [ Ports];
  drop_hit_t             drop_hit  [ Ports];
  logic     [  HitW-1:0] enq_pkts  [Queues];
  logic     [  SumW-1:0] enq_bytes [Queues];
  logic     [  HitW-1:0] narrow_inc[Queues] [NarrowCounters];
  logic     [  SumW-1:0] wide_inc  [Queues] [WideCounters];
  logic     [      31:0] wide_low  [Queues] [WideCounters];
  logic     [      31:0] wide_high [Queues] [WideCounters];
  logic                  wide_carry[Queues] [WideCounters];
  logic     [      31:0] narrow    [Queues] [NarrowCounters];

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
      logic [NarrowCounters-2:0] hot;
      port_mask_t                rest;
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
        drop_hit[s].marked  <= adm_event[s].valid && adm_event[s].ecn ? adm_event[s].admitted
                                                                       : '0;
        drop_hit[s].tc      <= adm_event[s].tc;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Increments
  // ---------------------------------------------------------------------------

  // Every stream may hand a copy to one queue in the same cycle, so each
  // queue sums its hits over all streams. The sums are one compressor tree
  // and one carry chain per queue, registered before the counters.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < Queues; q++) begin
        enq_pkts[q]  <= '0;
        enq_bytes[q] <= '0;
        for (int k = 0; k < NarrowCounters; k++) begin
          narrow_inc[q][k] <= '0;
        end
      end
    end else begin
      for (int q = 0; q < Queues; q++) begin
        logic [  HitW-1:0] pkts;
        logic [  SumW-1:0] bytes;
        logic [  HitW-1:0] counts [NarrowCounters];
        logic [ClassW-1:0] tc;
        tc    = ClassW'(q % Classes);
        pkts  = '0;
        bytes = '0;
        for (int k = 0; k < NarrowCounters; k++) begin
          counts[k] = '0;
        end
        for (int s = 0; s < Ports; s++) begin
          if (enq_hit[s].targets[q/Classes] && enq_hit[s].tc == tc) begin
            pkts  = pkts + 1'b1;
            bytes = bytes + SumW'(enq_hit[s].len);
          end
          if (drop_hit[s].tc == tc) begin
            for (int k = 0; k < NarrowCounters - 1; k++) begin
              counts[k] = counts[k] + HitW'(drop_hit[s].refused[k][q/Classes]);
            end
            counts[EcnMarked] = counts[EcnMarked] + HitW'(drop_hit[s].marked[q/Classes]);
          end
        end
        enq_pkts[q]  <= pkts;
        enq_bytes[q] <= bytes;
        for (int k = 0; k < NarrowCounters; k++) begin
          narrow_inc[q][k] <= counts[k];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  for (genvar q = 0; q < Queues; q++) begin : g_queue
    localparam int unsigned Port = q / Classes;
    localparam logic [ClassW-1:0] Class = ClassW'(q % Classes);

    logic dequeued;
    assign dequeued                = deq_hit[Port].valid && deq_hit[Port].tc == Class;
    assign wide_inc[q][EnqPkts]  = SumW'(enq_pkts[q]);
    assign wide_inc[q][EnqBytes] = enq_bytes[q];
    assign wide_inc[q][DeqPkts]  = SumW'(dequeued);
    assign wide_inc[q][DeqBytes] = dequeued ? SumW'(deq_hit[Port].len) : '0;

    for (genvar k = 0; k < WideCounters; k++) begin : g_wide
      dtm_control_wide_counter #(
          .IncW(SumW)
      ) u_count (
          .clk  (clk),
          .rst_n(rst_n),
          .inc  (wide_inc[q][k]),
          .low  (wide_low[q][k]),
          .high (wide_high[q][k]),
          .carry(wide_carry[q][k])
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int k = 0; k < NarrowCounters; k++) begin
          narrow[q][k] <= '0;
        end
      end else begin
        for (int k = 0; k < NarrowCounters; k++) begin
          narrow[q][k] <= narrow[q][k] + 32'(narrow_inc[q][k]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------

  logic [31:0] read_low;
  logic [31:0] read_high;
  logic        read_carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_low   <= '0;
      read_high  <= '0;
      read_carry <= 1'b0;
      rd_value   <= '0;
    end else begin
      read_high  <= '0;
      read_carry <= 1'b0;
      if (32'(rd_counter) < WideCounters) begin
        read_low   <= wide_low[rd_queue][rd_counter[1:0]];
        read_high  <= wide_high[rd_queue][rd_counter[1:0]];
        read_carry <= wide_carry[rd_queue][rd_counter[1:0]];
      end else if (32'(rd_counter) < WideCounters + NarrowCounters) begin
        read_low <= narrow[rd_queue][32'(rd_counter)-WideCounters];
      end else begin
        read_low <= '0;
      end
      rd_value <= {read_high + 32'(read_carry), read_low};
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
    assert property (@(posedge clk) disable iff (!rst_n)
        (refused_any & drop_hit[s].marked) == '0)
    else $error("ingress %0d: target both refused and admitted", s);
  end
`endif

endmodule
