// =============================================================================
// tb_gate_reset_ingress.v : ingress netlists of every port leave reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_ingress;

  localparam Test = "gate_reset_ingress";

  `include "gate_reset.vh"
  `include "gate_ports.vh"

  wire [               Ports-1:0] s_axis_tready;
  wire [               Ports-1:0] hdr_valid;
  wire [      Ports*HdrWidth-1:0] hdr;
  wire [               Ports-1:0] wr_req_valid;
  wire [    Ports*WrReqWidth-1:0] wr_req;
  wire [ Ports*CellDataWidth-1:0] cell_data;
  wire [ Ports*ProgressWidth-1:0] progress;
  wire [               Ports-1:0] enq_valid;
  wire [   Ports*EnqReqWidth-1:0] enq_req;
  wire [               Ports-1:0] walk_valid;
  wire [  Ports*WalkJobWidth-1:0] walk_job;
  wire [               Ports-1:0] single_valid;
  wire [Ports*SingleJobWidth-1:0] single_job;
  wire [Ports*ChargeRetWidth-1:0] charge_ret;
  wire [  Ports*RxEventWidth-1:0] rx_event;
  wire [               Ports-1:0] progress_valid;
  wire [               Ports-1:0] charge_valid;
  wire [             4*Ports-1:0] rx_flags;

  genvar port;

  // ---------------------------------------------------------------------------
  // Netlists with idle inputs
  // ---------------------------------------------------------------------------
  // Each port has its own netlist, synthesized with its own index, and all
  // four are instantiated.

  `define INGRESS_PORT(index)                                                 \
  dtm_pnr_ingress_``index u_ingress_``index (                                 \
      .clk          (clk),                                                    \
      .rst_n        (rst_n),                                                  \
      .ready_rst_n  (rst_n),                                                  \
      .s_axis_tvalid({SAxisTvalidWidth{1'b0}}),                               \
      .s_axis_tready(s_axis_tready[index]),                                   \
      .s_axis_tdata ({SAxisTdataWidth{1'b0}}),                                \
      .s_axis_tkeep ({SAxisTkeepWidth{1'b0}}),                                \
      .s_axis_tlast ({SAxisTlastWidth{1'b0}}),                                \
      .s_axis_tuser ({SAxisTuserWidth{1'b0}}),                                \
      .hdr_valid    (hdr_valid[index]),                                       \
      .hdr          (hdr[HdrWidth*index+:HdrWidth]),                          \
      .adm_rsp_valid({AdmRspValidWidth{1'b0}}),                               \
      .adm_rsp      ({AdmRspWidth{1'b0}}),                                    \
      .wr_req_valid (wr_req_valid[index]),                                    \
      .wr_req       (wr_req[WrReqWidth*index+:WrReqWidth]),                   \
      .cell_data    (cell_data[CellDataWidth*index+:CellDataWidth]),          \
      .wr_gnt_valid ({WrGntValidWidth{1'b0}}),                                \
      .wr_gnt_cell  ({WrGntCellWidth{1'b0}}),                                 \
      .progress     (progress[ProgressWidth*index+:ProgressWidth]),           \
      .enq_valid    (enq_valid[index]),                                       \
      .enq_req      (enq_req[EnqReqWidth*index+:EnqReqWidth]),                \
      .enq_ready    ({EnqReadyWidth{1'b0}}),                                  \
      .walk_valid   (walk_valid[index]),                                      \
      .walk_job     (walk_job[WalkJobWidth*index+:WalkJobWidth]),             \
      .walk_ready   ({WalkReadyWidth{1'b0}}),                                 \
      .single_valid (single_valid[index]),                                    \
      .single_job   (single_job[SingleJobWidth*index+:SingleJobWidth]),       \
      .charge_ret   (charge_ret[ChargeRetWidth*index+:ChargeRetWidth]),       \
      .rx_event     (rx_event[RxEventWidth*index+:RxEventWidth]),             \
      .cfg          ({CfgWidth{1'b0}})                                        \
  );

  `INGRESS_PORT(0)
  `INGRESS_PORT(1)
  `INGRESS_PORT(2)
  `INGRESS_PORT(3)

  `undef INGRESS_PORT

  // Valid bits of the structures, and the four flags of each event
  generate
    for (port = 0; port < Ports; port = port + 1) begin : g_valid
      assign progress_valid[port] = progress[ProgressWidth*port+ProgressWidth-1];
      assign charge_valid[port]   = charge_ret[ChargeRetWidth*port+ChargeRetWidth-1];
      assign rx_flags[4*port+:4]  = rx_event[RxEventWidth*port+RxEventWidth-4+:4];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------

  // Stream ready, valids and event flags
  task check_outputs;
    begin
      if ((^s_axis_tready === 1'bx) || (^hdr_valid === 1'bx) || (^wr_req_valid === 1'bx) ||
          (^progress_valid === 1'bx) || (^enq_valid === 1'bx) || (^walk_valid === 1'bx) ||
          (^single_valid === 1'bx) || (^charge_valid === 1'bx) || (^rx_flags === 1'bx)) begin
        errors = errors + 1;
        $display("cycle %0d after reset: s_axis_tready=%b hdr_valid=%b wr_req_valid=%b", cycle,
                 s_axis_tready, hdr_valid, wr_req_valid);
        $display("  progress_valid=%b enq_valid=%b walk_valid=%b single_valid=%b", progress_valid,
                 enq_valid, walk_valid, single_valid);
        $display("  charge_valid=%b rx_flags=%b", charge_valid, rx_flags);
      end
    end
  endtask

endmodule
