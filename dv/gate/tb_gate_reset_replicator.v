// =============================================================================
// tb_gate_reset_replicator.v : replicator netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_replicator;

  localparam Test = "gate_reset_replicator";

  `include "gate_reset.vh"

  localparam integer Ports = 4;
  localparam integer HdrW = 37;
  localparam integer AdmReqW = 36;
  localparam integer EnqReqW = 46;
  localparam integer GtReqW = 13;
  localparam integer CfgW = 4563;

  wire [        Ports-1:0] adm_req_valid;
  wire [Ports*AdmReqW-1:0] adm_req;
  wire [        Ports-1:0] enq_ready;
  wire [        Ports-1:0] stream_valid;
  wire [Ports*EnqReqW-1:0] stream_head;
  wire                     gt_rsp_valid;
  wire [        Ports-1:0] gt_rsp;

  // ---------------------------------------------------------------------------
  // Netlist with idle inputs
  // ---------------------------------------------------------------------------

  dtm_pnr_replicator u_replicator (
      .clk          (clk),
      .rst_n        (rst_n),
      .hdr_valid    ({Ports{1'b0}}),
      .hdr          ({Ports * HdrW{1'b0}}),
      .adm_req_valid(adm_req_valid),
      .adm_req      (adm_req),
      .enq_valid    ({Ports{1'b0}}),
      .enq_req      ({Ports * EnqReqW{1'b0}}),
      .enq_ready    (enq_ready),
      .stream_valid (stream_valid),
      .stream_head  (stream_head),
      .stream_ack   ({Ports * Ports{1'b0}}),
      .gt_req_valid (1'b0),
      .gt_req       ({GtReqW{1'b0}}),
      .gt_rsp_valid (gt_rsp_valid),
      .gt_rsp       (gt_rsp),
      .cfg          ({CfgW{1'b0}})
  );

  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------

  // Valids and the enqueue ready
  task check_outputs;
    begin
      if ((^adm_req_valid === 1'bx) || (^enq_ready === 1'bx) || (^stream_valid === 1'bx) ||
          (gt_rsp_valid !== 1'b0 && gt_rsp_valid !== 1'b1)) begin
        errors = errors + 1;
        $display(
            "cycle %0d after reset: adm_req_valid=%b enq_ready=%b stream_valid=%b gt_rsp_valid=%b",
            cycle, adm_req_valid, enq_ready, stream_valid, gt_rsp_valid);
      end
    end
  endtask

endmodule
