// =============================================================================
// dtm_pnr_replicator.sv : multicast replicator block for place and route
// =============================================================================

module dtm_pnr_replicator
  import dtm_pnr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic       [Ports-1:0] hdr_valid,
    input  hdr_req_t   [Ports-1:0] hdr,
    output logic       [Ports-1:0] adm_req_valid,
    output adm_req_t   [Ports-1:0] adm_req,
    input  logic       [Ports-1:0] enq_valid,
    input  enq_req_t   [Ports-1:0] enq_req,
    output logic       [Ports-1:0] enq_ready,
    output logic       [Ports-1:0] stream_valid,
    output enq_req_t   [Ports-1:0] stream_head,
    input  port_mask_t [Ports-1:0] stream_ack,
    input  logic                   gt_req_valid,
    input  gt_req_t                gt_req,
    output logic                   gt_rsp_valid,
    output port_mask_t             gt_rsp,
    input  rt_cfg_t                cfg
);

  // ---------------------------------------------------------------------------
  // Unpacked unit ports
  // ---------------------------------------------------------------------------

  logic       unit_hdr_valid    [Ports];
  hdr_req_t   unit_hdr          [Ports];
  logic       unit_adm_req_valid[Ports];
  adm_req_t   unit_adm_req      [Ports];
  logic       unit_enq_valid    [Ports];
  enq_req_t   unit_enq_req      [Ports];
  logic       unit_enq_ready    [Ports];
  logic       unit_stream_valid [Ports];
  enq_req_t   unit_stream_head  [Ports];
  port_mask_t unit_stream_ack   [Ports];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign unit_hdr_valid[port]  = hdr_valid[port];
    assign unit_hdr[port]        = hdr[port];
    assign adm_req_valid[port]   = unit_adm_req_valid[port];
    assign adm_req[port]         = unit_adm_req[port];
    assign unit_enq_valid[port]  = enq_valid[port];
    assign unit_enq_req[port]    = enq_req[port];
    assign enq_ready[port]       = unit_enq_ready[port];
    assign stream_valid[port]    = unit_stream_valid[port];
    assign stream_head[port]     = unit_stream_head[port];
    assign unit_stream_ack[port] = stream_ack[port];
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  dtm_replicator #(
      .CFG        (CFG),
      .hdr_req_t  (hdr_req_t),
      .adm_req_t  (adm_req_t),
      .enq_req_t  (enq_req_t),
      .port_mask_t(port_mask_t),
      .gt_req_t   (gt_req_t),
      .rt_cfg_t   (rt_cfg_t)
  ) u_replicator (
      .clk          (clk),
      .rst_n        (rst_n),
      .hdr_valid    (unit_hdr_valid),
      .hdr          (unit_hdr),
      .adm_req_valid(unit_adm_req_valid),
      .adm_req      (unit_adm_req),
      .enq_valid    (unit_enq_valid),
      .enq_req      (unit_enq_req),
      .enq_ready    (unit_enq_ready),
      .stream_valid (unit_stream_valid),
      .stream_head  (unit_stream_head),
      .stream_ack   (unit_stream_ack),
      .gt_req_valid (gt_req_valid),
      .gt_req       (gt_req),
      .gt_rsp_valid (gt_rsp_valid),
      .gt_rsp       (gt_rsp),
      .cfg          (cfg)
  );

endmodule
