// =============================================================================
// dtm_pnr_control.sv : control and statistics block for place and route
// =============================================================================

module dtm_pnr_control
  import dtm_pnr_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     ready_rst_n,
    input  logic                                                     s_axil_awvalid,
    output logic                                                     s_axil_awready,
    input  logic        [dtm_pkg::AXIL_ADDR_W-1:0]                   s_axil_awaddr,
    input  logic        [                     2:0]                   s_axil_awprot,
    input  logic                                                     s_axil_wvalid,
    output logic                                                     s_axil_wready,
    input  logic        [dtm_pkg::AXIL_DATA_W-1:0]                   s_axil_wdata,
    input  logic        [                     3:0]                   s_axil_wstrb,
    output logic                                                     s_axil_bvalid,
    input  logic                                                     s_axil_bready,
    output logic        [                     1:0]                   s_axil_bresp,
    input  logic                                                     s_axil_arvalid,
    output logic                                                     s_axil_arready,
    input  logic        [dtm_pkg::AXIL_ADDR_W-1:0]                   s_axil_araddr,
    input  logic        [                     2:0]                   s_axil_arprot,
    output logic                                                     s_axil_rvalid,
    input  logic                                                     s_axil_rready,
    output logic        [dtm_pkg::AXIL_DATA_W-1:0]                   s_axil_rdata,
    output logic        [                     1:0]                   s_axil_rresp,
    output rt_cfg_t                                                  cfg,
    input  port_event_t [               Ports-1:0]                   rx_event,
    input  port_event_t [               Ports-1:0]                   tx_event,
    output logic                                                     cfg_commit,
    output logic                                                     gt_req_valid,
    output gt_req_t                                                  gt_req,
    input  logic                                                     gt_rsp_valid,
    input  port_mask_t                                               gt_rsp,
    input  adm_event_t  [               Ports-1:0]                   adm_event,
    input  ecc_report_t [               Banks-1:0]                   ecc_report,
    input  logic        [              Queues-1:0][  CellCountW-1:0] queue_cells,
    input  pg_usage_t   [               Ports-1:0][dtm_pkg::PGS-1:0] pg_usage,
    input  logic        [          CellCountW-1:0]                   shared_used,
    input  logic        [          CellCountW-1:0]                   free_cells,
    input  logic        [               Ports-1:0]                   stream_valid,
    input  enq_req_t    [               Ports-1:0]                   stream_head,
    input  port_mask_t  [               Ports-1:0]                   stream_ack,
    input  logic        [               Ports-1:0]                   deq_desc_valid,
    input  desc_t       [               Ports-1:0]                   deq_desc,
    output logic                                                     irq
);

  // ---------------------------------------------------------------------------
  // Unpacked unit ports
  // ---------------------------------------------------------------------------

  port_event_t                  unit_rx_event      [ Ports];
  port_event_t                  unit_tx_event      [ Ports];
  adm_event_t                   unit_adm_event     [ Ports];
  ecc_report_t                  unit_ecc_report    [ Banks];
  logic        [CellCountW-1:0] unit_queue_cells   [Queues];
  pg_usage_t                    unit_pg_usage      [ Ports] [dtm_pkg::PGS];
  logic                         unit_stream_valid  [ Ports];
  enq_req_t                     unit_stream_head   [ Ports];
  port_mask_t                   unit_stream_ack    [ Ports];
  logic                         unit_deq_desc_valid[ Ports];
  desc_t                        unit_deq_desc      [ Ports];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign unit_rx_event[port]       = rx_event[port];
    assign unit_tx_event[port]       = tx_event[port];
    assign unit_adm_event[port]      = adm_event[port];
    assign unit_stream_valid[port]   = stream_valid[port];
    assign unit_stream_head[port]    = stream_head[port];
    assign unit_stream_ack[port]     = stream_ack[port];
    assign unit_deq_desc_valid[port] = deq_desc_valid[port];
    assign unit_deq_desc[port]       = deq_desc[port];

    for (genvar group = 0; group < dtm_pkg::PGS; group++) begin : g_group
      assign unit_pg_usage[port][group] = pg_usage[port][group];
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign unit_ecc_report[bank] = ecc_report[bank];
  end

  for (genvar queue = 0; queue < Queues; queue++) begin : g_queue
    assign unit_queue_cells[queue] = queue_cells[queue];
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  dtm_control #(
      .CFG         (CFG),
      .port_event_t(port_event_t),
      .adm_event_t (adm_event_t),
      .ecc_report_t(ecc_report_t),
      .pg_usage_t  (pg_usage_t),
      .desc_t      (desc_t),
      .enq_req_t   (enq_req_t),
      .gt_req_t    (gt_req_t),
      .port_mask_t (port_mask_t),
      .rt_cfg_t    (rt_cfg_t)
  ) u_control (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready_rst_n   (ready_rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .cfg           (cfg),
      .cfg_commit    (cfg_commit),
      .gt_req_valid  (gt_req_valid),
      .gt_req        (gt_req),
      .gt_rsp_valid  (gt_rsp_valid),
      .gt_rsp        (gt_rsp),
      .rx_event      (unit_rx_event),
      .tx_event      (unit_tx_event),
      .adm_event     (unit_adm_event),
      .ecc_report    (unit_ecc_report),
      .queue_cells   (unit_queue_cells),
      .pg_usage      (unit_pg_usage),
      .shared_used   (shared_used),
      .free_cells    (free_cells),
      .stream_valid  (unit_stream_valid),
      .stream_head   (unit_stream_head),
      .stream_ack    (unit_stream_ack),
      .deq_desc_valid(unit_deq_desc_valid),
      .deq_desc      (unit_deq_desc),
      .irq           (irq)
  );

endmodule
