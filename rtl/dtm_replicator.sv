// =============================================================================
// dtm_replicator.sv : target resolution and ordered enqueue streams
// =============================================================================

module dtm_replicator #(
    parameter  dtm_pkg::cfg_t CFG         = dtm_pkg::FULL_CFG,
    parameter  type           hdr_req_t   = logic,
    parameter  type           adm_req_t   = logic,
    parameter  type           enq_req_t   = logic,
    parameter  type           port_mask_t = logic,
    parameter  type           gt_req_t    = logic,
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
    input  logic       gt_req_valid,
    input  gt_req_t    gt_req,
    output logic       gt_rsp_valid,
    output port_mask_t gt_rsp,
    input  rt_cfg_t    cfg
);

  localparam int unsigned GroupW       = dtm_pkg::group_w(CFG);
  localparam int unsigned StreamDepth  = 4;
  localparam int unsigned StreamCountW = $clog2(StreamDepth + 1);

  // ===========================================================================
  // Cut-through pairs
  // ===========================================================================
  // Registered from cfg, so a header sees the setting of its first-beat cycle.

  port_mask_t ct_allow[Ports];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Ports; i++) begin
        ct_allow[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Ports; i++) begin
        for (int p = 0; p < Ports; p++) begin
          ct_allow[i][p] <= cfg.pair_ct[i][p] && (cfg.port_speed[i] <= cfg.port_speed[p]);
        end
      end
    end
  end

  // ===========================================================================
  // Group table access from control
  // ===========================================================================
  // A write goes to every replica. Reads from control use a replica of their
  // own, because the header reads can fill every cycle of the port replicas.

  logic              table_wr_en;
  logic [GroupW-1:0] table_index;
  port_mask_t        table_bitmap;
  logic              table_rd_en;
  logic              table_rd_done;
  port_mask_t        table_rd_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_wr_en   <= 1'b0;
      table_rd_en   <= 1'b0;
      table_rd_done <= 1'b0;
      gt_rsp_valid  <= 1'b0;
    end else begin
      table_wr_en   <= gt_req_valid && gt_req.write;
      table_rd_en   <= gt_req_valid && !gt_req.write;
      table_rd_done <= table_rd_en;
      gt_rsp_valid  <= table_rd_done;
    end
  end

  always_ff @(posedge clk) begin
    if (gt_req_valid) begin
      table_index  <= gt_req.index;
      table_bitmap <= gt_req.bitmap;
    end
    if (table_rd_done) begin
      gt_rsp <= table_rd_data;
    end
  end

  dtm_ram_1r1w #(
      .DEPTH(CFG.mc_groups),
      .WIDTH(Ports)
  ) u_control_table (
      .clk    (clk),
      .wr_en  (table_wr_en),
      .wr_addr(table_index),
      .wr_data(table_bitmap),
      .rd_en  (table_rd_en),
      .rd_addr(table_index),
      .rd_data(table_rd_data)
  );

  // ===========================================================================
  // Admission requests, one replica per port
  // ===========================================================================

  for (genvar p = 0; p < Ports; p++) begin : g_resolve
    dtm_replicator_port #(
        .CFG        (CFG),
        .hdr_req_t  (hdr_req_t),
        .adm_req_t  (adm_req_t),
        .port_mask_t(port_mask_t),
        .PORT       (p)
    ) u_port (
        .clk            (clk),
        .rst_n          (rst_n),
        .hdr_valid      (hdr_valid[p]),
        .hdr            (hdr[p]),
        .ct_allow       (ct_allow[p]),
        .table_wr_en    (table_wr_en),
        .table_wr_index (table_index),
        .table_wr_bitmap(table_bitmap),
        .adm_req_valid  (adm_req_valid[p]),
        .adm_req        (adm_req[p])
    );
  end : g_resolve

  for (genvar p = 0; p < Ports; p++) begin : g_port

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
    // inside generate loops. Every request comes exactly 2 cycles after its
    // header.
    logic             hdr_in_valid;
    logic             req_out_valid;
    port_mask_t       req_out_targets;
    logic             req_out_ct;
    logic             req_out_mcast;
    logic       [1:0] hdr_open;
    logic             hold_past;
    enq_req_t         head_expected;
    port_mask_t       ack;

    assign hdr_in_valid    = hdr_valid[p];
    assign req_out_valid   = adm_req_valid[p];
    assign req_out_targets = adm_req[p].targets;
    assign req_out_ct      = adm_req[p].ct;
    assign req_out_mcast   = adm_req[p].mcast;
    assign ack             = stream_ack[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hdr_open  <= '0;
        hold_past <= 1'b0;
      end else begin
        hdr_open  <= {hdr_open[0], hdr_in_valid};
        hold_past <= head_valid && (remaining != '0);
      end
    end

    always_ff @(posedge clk) begin
      head_expected         <= head;
      head_expected.targets <= remaining;
    end

    a_req_latency :
    assert property (@(posedge clk) disable iff (!rst_n) req_out_valid == hdr_open[1])
    else $error("admission request not 2 cycles after its header");

    a_req_ct :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_out_valid && req_out_ct |-> req_out_targets != '0)
    else $error("cut-through request with no targets");

    a_req_mcast :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_out_valid && req_out_mcast |-> !$onehot0(req_out_targets))
    else $error("multicast request with fewer than two targets");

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

  // ===========================================================================
  // Table access assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [2:0] read_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_history <= '0;
    end else begin
      read_history <= {read_history[1:0], gt_req_valid && !gt_req.write};
    end
  end

  a_gt_rsp_timing :
  assert property (@(posedge clk) disable iff (!rst_n) gt_rsp_valid == read_history[2])
  else $error("group table answer not 3 cycles after its read");
`endif

  // Only the cut-through fields of cfg are read here
  // verilator lint_off UNUSEDSIGNAL
  rt_cfg_t cfg_unused;
  assign cfg_unused = cfg;
  // verilator lint_on UNUSEDSIGNAL

  if (GroupW > dtm_pkg::GROUP_IDX_W || CFG.mc_groups != (1 << GroupW)) begin : g_bad_groups
    $error("mc_groups must be a power of two of at most 4,096 entries");
  end

endmodule
