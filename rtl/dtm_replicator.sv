// =============================================================================
// dtm_replicator.sv : target resolution and ordered enqueue streams
// =============================================================================

module dtm_replicator #(
    parameter  dtm_pkg::cfg_t CFG         = dtm_pkg::FULL_CFG,
    parameter  type           hdr_req_t   = logic,
    parameter  type           adm_req_t   = logic,
    parameter  type           enq_req_t   = logic,
    parameter  type           port_mask_t = logic,
    parameter  type           rt_cfg_t    = logic,
    localparam int unsigned   Ports       = CFG.ports
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       hdr_valid    [Ports],
    input  hdr_req_t   hdr          [Ports],
    output logic       adm_req_valid[Ports],
    output adm_req_t   adm_req      [Ports],
    input  logic       enq_valid    [Ports],
    input  enq_req_t   enq_req      [Ports],
    output logic       enq_ready    [Ports],
    output logic       stream_valid [Ports],
    output enq_req_t   stream_head  [Ports],
    input  port_mask_t stream_ack   [Ports],
    input  rt_cfg_t    cfg
);

  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned StreamDepth = 4;
  localparam int unsigned StreamCountW = $clog2(StreamDepth + 1);

  for (genvar p = 0; p < Ports; p++) begin : g_port

    // =========================================================================
    // Admission request
    // =========================================================================

    logic       hdr_stage_valid;
    hdr_req_t   hdr_stage;
    port_mask_t dest_mask;
    logic       several;
    adm_req_t   req_next;
    logic       req_valid;
    adm_req_t   req;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hdr_stage_valid <= 1'b0;
        req_valid       <= 1'b0;
      end else begin
        hdr_stage_valid <= hdr_valid[p];
        req_valid       <= hdr_stage_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (hdr_valid[p]) begin
        hdr_stage <= hdr[p];
      end
      if (hdr_stage_valid) begin
        req <= req_next;
      end
    end

    // Multicast groups and bitmaps with several ports are not built. They go
    // to admission with no targets and mcast set, so they are dropped.
    always_comb begin
      dest_mask = hdr_stage.sb.dest[Ports-1:0];
      several = (dest_mask & (dest_mask - 1'b1)) != '0;
      req_next = '0;
      req_next.src = PortW'(p);
      req_next.tc = hdr_stage.sb.tc;
      req_next.pg = hdr_stage.sb.pg;
      req_next.len = hdr_stage.sb.len;
      req_next.cells = dtm_pkg::len_to_cells(hdr_stage.sb.len);
      req_next.mcast = hdr_stage.sb.mcast || several;
      req_next.targets = req_next.mcast ? '0 : dest_mask;
      req_next.bad_len = (hdr_stage.sb.len == '0) ||
          (hdr_stage.sb.len > dtm_pkg::LEN_W'(dtm_pkg::MAX_FRAME));
    end

    assign adm_req_valid[p] = req_valid;
    assign adm_req[p]       = req;

    // =========================================================================
    // Enqueue stream
    // =========================================================================

    logic                          fifo_push;
    logic                          fifo_pop;
    enq_req_t                      fifo_head;
    logic                          fifo_empty;
    logic                          fifo_full;
    logic       [StreamCountW-1:0] fifo_count;
    logic                          enq_take;
    logic                          head_valid;
    enq_req_t                      head;
    port_mask_t                    remaining;
    logic                          head_free;
    logic                          load_input;

    assign enq_ready[p] = !fifo_full;
    assign enq_take     = enq_valid[p] && !fifo_full;
    assign remaining    = head.targets & ~stream_ack[p];
    assign head_free    = !head_valid || (remaining == '0);
    assign fifo_pop     = head_free && !fifo_empty;
    assign load_input   = head_free && fifo_empty && enq_take;
    assign fifo_push    = enq_take && !load_input;

    dtm_fifo #(
        .T    (enq_req_t),
        .DEPTH(StreamDepth)
    ) u_stream (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (fifo_push),
        .push_data(enq_req[p]),
        .pop      (fifo_pop),
        .head     (fifo_head),
        .empty    (fifo_empty),
        .full     (fifo_full),
        .count    (fifo_count)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid <= 1'b0;
      end else if (head_free) begin
        head_valid <= fifo_pop || load_input;
      end
    end

    always_ff @(posedge clk) begin
      if (fifo_pop) begin
        head <= fifo_head;
      end else if (load_input) begin
        head <= enq_req[p];
      end else begin
        head.targets <= remaining;
      end
    end

    assign stream_valid[p] = head_valid;
    assign stream_head[p]  = head;

    // =========================================================================
    // Assertions
    // =========================================================================

`ifndef SYNTHESIS
    // History flops stand in for $past, which Verilator evaluates wrongly
    // inside generate loops.
    logic             hdr_in_valid;
    logic       [1:0] hdr_history;
    logic             hold_past;
    enq_req_t         head_expected;
    port_mask_t       ack;

    assign hdr_in_valid = hdr_valid[p];
    assign ack          = stream_ack[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hdr_history <= '0;
        hold_past   <= 1'b0;
      end else begin
        hdr_history <= {hdr_history[0], hdr_in_valid};
        hold_past   <= head_valid && (remaining != '0);
      end
    end

    always_ff @(posedge clk) begin
      head_expected         <= head;
      head_expected.targets <= remaining;
    end

    a_req_timing :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid == hdr_history[1])
    else $error("admission request not 2 cycles after the header");

    a_req_targets :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> $onehot0(
        req.targets
    ) && (!req.mcast || req.targets == '0))
    else $error("admission request with several targets");

    a_ack_in_mask :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ack & ~(head_valid ? head.targets : '0)) == '0)
    else $error("copy acknowledged that was not offered");

    a_head_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        hold_past |-> head_valid && head == head_expected)
    else $error("stream head changed before all copies were accepted");

    a_push_room :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full || fifo_pop)
    else $error("stream FIFO overflow");

    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= StreamCountW'(StreamDepth))
    else $error("stream FIFO count out of range");
`endif

  end : g_port

  // Run-time configuration is read only by the multicast group table, not built
  // verilator lint_off UNUSEDSIGNAL
  rt_cfg_t cfg_unused;
  assign cfg_unused = cfg;
  // verilator lint_on UNUSEDSIGNAL

endmodule
