// =============================================================================
// tb_gate_reset_replicator.v : replicator netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_replicator;

  localparam Test = "gate_reset_replicator";

  `include "gate_reset.vh"
  `include "gate_ports.vh"

  wire [          Ports-1:0] adm_req_valid;
  wire [    AdmReqWidth-1:0] adm_req;
  wire [          Ports-1:0] enq_ready;
  wire [          Ports-1:0] stream_valid;
  wire [StreamHeadWidth-1:0] stream_head;
  wire                       gt_rsp_valid;
  wire [     GtRspWidth-1:0] gt_rsp;

  // ---------------------------------------------------------------------------
  // Netlist with idle inputs
  // ---------------------------------------------------------------------------

  dtm_pnr_replicator u_replicator (
      .clk          (clk),
      .rst_n        (rst_n),
      .hdr_valid    ({HdrValidWidth{1'b0}}),
      .hdr          ({HdrWidth{1'b0}}),
      .adm_req_valid(adm_req_valid),
      .adm_req      (adm_req),
      .enq_valid    ({EnqValidWidth{1'b0}}),
      .enq_req      ({EnqReqWidth{1'b0}}),
      .enq_ready    (enq_ready),
      .stream_valid (stream_valid),
      .stream_head  (stream_head),
      .stream_ack   ({StreamAckWidth{1'b0}}),
      .gt_req_valid ({GtReqValidWidth{1'b0}}),
      .gt_req       ({GtReqWidth{1'b0}}),
      .gt_rsp_valid (gt_rsp_valid),
      .gt_rsp       (gt_rsp),
      .cfg          ({CfgWidth{1'b0}})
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
