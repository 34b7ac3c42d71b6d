// =============================================================================
// tb_gate_reset_control.v : control netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_control;

  localparam Test = "gate_reset_control";

  `include "gate_reset.vh"
  `include "gate_ports.vh"

  wire                          s_axil_awready;
  wire                          s_axil_wready;
  wire                          s_axil_bvalid;
  wire    [SAxilBrespWidth-1:0] s_axil_bresp;
  wire                          s_axil_arready;
  wire                          s_axil_rvalid;
  wire    [SAxilRdataWidth-1:0] s_axil_rdata;
  wire    [SAxilRrespWidth-1:0] s_axil_rresp;
  wire    [       CfgWidth-1:0] cfg;
  wire                          cfg_commit;
  wire                          gt_req_valid;
  wire    [     GtReqWidth-1:0] gt_req;
  wire                          irq;
  wire    [                7:0] handshakes;

  integer                       unknown_bits;
  integer                       bit_index;

  // ---------------------------------------------------------------------------
  // Netlist with idle inputs
  // ---------------------------------------------------------------------------

  dtm_pnr_control u_control (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready_rst_n   (rst_n),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr ({SAxilAwaddrWidth{1'b0}}),
      .s_axil_awprot ({SAxilAwprotWidth{1'b0}}),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  ({SAxilWdataWidth{1'b0}}),
      .s_axil_wstrb  ({SAxilWstrbWidth{1'b0}}),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b0),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr ({SAxilAraddrWidth{1'b0}}),
      .s_axil_arprot ({SAxilArprotWidth{1'b0}}),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b0),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .cfg           (cfg),
      .rx_event      ({RxEventWidth{1'b0}}),
      .tx_event      ({TxEventWidth{1'b0}}),
      .cfg_commit    (cfg_commit),
      .gt_req_valid  (gt_req_valid),
      .gt_req        (gt_req),
      .gt_rsp_valid  (1'b0),
      .gt_rsp        ({GtRspWidth{1'b0}}),
      .adm_event     ({AdmEventWidth{1'b0}}),
      .ecc_report    ({EccReportWidth{1'b0}}),
      .queue_cells   ({QueueCellsWidth{1'b0}}),
      .pg_usage      ({PgUsageWidth{1'b0}}),
      .shared_used   ({SharedUsedWidth{1'b0}}),
      .free_cells    ({FreeCellsWidth{1'b0}}),
      .stream_valid  ({StreamValidWidth{1'b0}}),
      .stream_head   ({StreamHeadWidth{1'b0}}),
      .stream_ack    ({StreamAckWidth{1'b0}}),
      .deq_desc_valid({DeqDescValidWidth{1'b0}}),
      .deq_desc      ({DeqDescWidth{1'b0}}),
      .irq           (irq)
  );

  assign handshakes = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    cfg_commit,
    gt_req_valid,
    irq
  };

  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------

  // Bus handshakes, commit, group-table request, interrupt and every
  // register of the configuration, which reset sets to its reset value
  task check_outputs;
    begin
      if ((^handshakes === 1'bx) || (^cfg === 1'bx)) begin
        errors       = errors + 1;
        unknown_bits = 0;
        for (bit_index = 0; bit_index < CfgWidth; bit_index = bit_index + 1) begin
          if (cfg[bit_index] !== 1'b0 && cfg[bit_index] !== 1'b1) begin
            unknown_bits = unknown_bits + 1;
          end
        end
        $display("cycle %0d after reset: awready=%b wready=%b bvalid=%b arready=%b rvalid=%b",
                 cycle, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
                 s_axil_rvalid);
        $display("  cfg_commit=%b gt_req_valid=%b irq=%b, %0d unknown cfg bits", cfg_commit,
                 gt_req_valid, irq, unknown_bits);
      end
    end
  endtask

endmodule
