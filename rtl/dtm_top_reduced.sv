// =============================================================================
// dtm_top_reduced.sv : four-port build for place and route
// =============================================================================

module dtm_top_reduced #(
    localparam dtm_pkg::cfg_t CFG = dtm_pkg::REDUCED_CFG,
    localparam int unsigned   P   = CFG.ports
) (
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    input  logic               [                   P-1:0]                       s_axis_tvalid,
    output logic               [                   P-1:0]                       s_axis_tready,
    input  logic               [                   P-1:0][ dtm_pkg::BEAT_W-1:0] s_axis_tdata,
    input  logic               [                   P-1:0][ dtm_pkg::KEEP_W-1:0] s_axis_tkeep,
    input  logic               [                   P-1:0]                       s_axis_tlast,
    input  dtm_pkg::in_user_t  [                   P-1:0]                       s_axis_tuser,
    output logic               [                   P-1:0]                       m_axis_tvalid,
    input  logic               [                   P-1:0]                       m_axis_tready,
    output logic               [                   P-1:0][ dtm_pkg::BEAT_W-1:0] m_axis_tdata,
    output logic               [                   P-1:0][ dtm_pkg::KEEP_W-1:0] m_axis_tkeep,
    output logic               [                   P-1:0]                       m_axis_tlast,
    output dtm_pkg::out_user_t [                   P-1:0]                       m_axis_tuser,
    input  logic               [                   P-1:0][dtm_pkg::CLASSES-1:0] pause_rx,
    output logic               [                   P-1:0][dtm_pkg::CLASSES-1:0] xoff_tx,
    input  logic                                                                s_axil_awvalid,
    output logic                                                                s_axil_awready,
    input  logic               [dtm_pkg::AXIL_ADDR_W-1:0]                       s_axil_awaddr,
    input  logic               [                     2:0]                       s_axil_awprot,
    input  logic                                                                s_axil_wvalid,
    output logic                                                                s_axil_wready,
    input  logic               [dtm_pkg::AXIL_DATA_W-1:0]                       s_axil_wdata,
    input  logic               [                     3:0]                       s_axil_wstrb,
    output logic                                                                s_axil_bvalid,
    input  logic                                                                s_axil_bready,
    output logic               [                     1:0]                       s_axil_bresp,
    input  logic                                                                s_axil_arvalid,
    output logic                                                                s_axil_arready,
    input  logic               [dtm_pkg::AXIL_ADDR_W-1:0]                       s_axil_araddr,
    input  logic               [                     2:0]                       s_axil_arprot,
    output logic                                                                s_axil_rvalid,
    input  logic                                                                s_axil_rready,
    output logic               [dtm_pkg::AXIL_DATA_W-1:0]                       s_axil_rdata,
    output logic               [                     1:0]                       s_axil_rresp,
    output logic                                                                irq
);

  dtm_top #(
      .CFG(CFG)
  ) u_top (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .pause_rx      (pause_rx),
      .xoff_tx       (xoff_tx),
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
      .irq           (irq)
  );

endmodule
