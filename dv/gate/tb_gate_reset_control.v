// =============================================================================
// tb_gate_reset_control.v : control netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_control;

  localparam Test = "gate_reset_control";

  `include "gate_reset.vh"

  localparam integer Ports = 4;
  localparam integer Banks = 4;
  localparam integer Queues = 32;
  localparam integer Groups = 8;
  localparam integer AddrW = 16;
  localparam integer DataW = 32;
  localparam integer CfgW = 4563;
  localparam integer EventW = 18;
  localparam integer GtReqW = 13;
  localparam integer AdmEventW = 29;
  localparam integer EccReportW = 25;
  localparam integer CellCountW = 11;
  localparam integer PgUsageW = 22;
  localparam integer EnqReqW = 46;
  localparam integer DescW = 42;

  wire                 s_axil_awready;
  wire                 s_axil_wready;
  wire                 s_axil_bvalid;
  wire    [       1:0] s_axil_bresp;
  wire                 s_axil_arready;
  wire                 s_axil_rvalid;
  wire    [ DataW-1:0] s_axil_rdata;
  wire    [       1:0] s_axil_rresp;
  wire    [  CfgW-1:0] cfg;
  wire                 cfg_commit;
  wire                 gt_req_valid;
  wire    [GtReqW-1:0] gt_req;
  wire                 irq;
  wire    [       7:0] handshakes;

  integer              unknown_bits;
  integer              bit_index;

  // ---------------------------------------------------------------------------
  // Netlist with idle inputs
  // ---------------------------------------------------------------------------

  dtm_pnr_control u_control (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready_rst_n   (rst_n),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr ({AddrW{1'b0}}),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  ({DataW{1'b0}}),
      .s_axil_wstrb  (4'b0000),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b0),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr ({AddrW{1'b0}}),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b0),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .cfg           (cfg),
      .rx_event      ({Ports * EventW{1'b0}}),
      .tx_event      ({Ports * EventW{1'b0}}),
      .cfg_commit    (cfg_commit),
      .gt_req_valid  (gt_req_valid),
      .gt_req        (gt_req),
      .gt_rsp_valid  (1'b0),
      .gt_rsp        ({Ports{1'b0}}),
      .adm_event     ({Ports * AdmEventW{1'b0}}),
      .ecc_report    ({Banks * EccReportW{1'b0}}),
      .queue_cells   ({Queues * CellCountW{1'b0}}),
      .pg_usage      ({Ports * Groups * PgUsageW{1'b0}}),
      .shared_used   ({CellCountW{1'b0}}),
      .free_cells    ({CellCountW{1'b0}}),
      .stream_valid  ({Ports{1'b0}}),
      .stream_head   ({Ports * EnqReqW{1'b0}}),
      .stream_ack    ({Ports * Ports{1'b0}}),
      .deq_desc_valid({Ports{1'b0}}),
      .deq_desc      ({Ports * DescW{1'b0}}),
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
        for (bit_index = 0; bit_index < CfgW; bit_index = bit_index + 1) begin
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
