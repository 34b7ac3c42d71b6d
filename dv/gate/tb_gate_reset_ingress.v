// =============================================================================
// tb_gate_reset_ingress.v : ingress netlists of every port leave reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_ingress;

  localparam Test = "gate_reset_ingress";

  `include "gate_reset.vh"

  localparam integer Ports = 4;
  localparam integer BeatW = 256;
  localparam integer KeepW = 32;
  localparam integer InUserW = 38;
  localparam integer HdrW = 37;
  localparam integer AdmRspW = 11;
  localparam integer WrReqW = 18;
  localparam integer CellW = 1026;
  localparam integer CellIdW = 10;
  localparam integer ProgressW = 19;
  localparam integer EnqReqW = 46;
  localparam integer WalkJobW = 22;
  localparam integer ChargeRetW = 28;
  localparam integer EventW = 18;
  localparam integer CfgW = 4563;

  wire [           Ports-1:0] s_axis_tready;
  wire [           Ports-1:0] hdr_valid;
  wire [      Ports*HdrW-1:0] hdr;
  wire [           Ports-1:0] wr_req_valid;
  wire [    Ports*WrReqW-1:0] wr_req;
  wire [     Ports*CellW-1:0] cell_data;
  wire [ Ports*ProgressW-1:0] progress;
  wire [           Ports-1:0] enq_valid;
  wire [   Ports*EnqReqW-1:0] enq_req;
  wire [           Ports-1:0] walk_valid;
  wire [  Ports*WalkJobW-1:0] walk_job;
  wire [Ports*ChargeRetW-1:0] charge_ret;
  wire [    Ports*EventW-1:0] rx_event;
  wire [           Ports-1:0] progress_valid;
  wire [           Ports-1:0] charge_valid;
  wire [         4*Ports-1:0] rx_flags;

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
      .s_axis_tvalid(1'b0),                                                   \
      .s_axis_tready(s_axis_tready[index]),                                   \
      .s_axis_tdata ({BeatW{1'b0}}),                                          \
      .s_axis_tkeep ({KeepW{1'b0}}),                                          \
      .s_axis_tlast (1'b0),                                                   \
      .s_axis_tuser ({InUserW{1'b0}}),                                        \
      .hdr_valid    (hdr_valid[index]),                                       \
      .hdr          (hdr[HdrW*index+:HdrW]),                                  \
      .adm_rsp_valid(1'b0),                                                   \
      .adm_rsp      ({AdmRspW{1'b0}}),                                        \
      .wr_req_valid (wr_req_valid[index]),                                    \
      .wr_req       (wr_req[WrReqW*index+:WrReqW]),                           \
      .cell_data    (cell_data[CellW*index+:CellW]),                          \
      .wr_gnt_valid (1'b0),                                                   \
      .wr_gnt_cell  ({CellIdW{1'b0}}),                                        \
      .progress     (progress[ProgressW*index+:ProgressW]),                   \
      .enq_valid    (enq_valid[index]),                                       \
      .enq_req      (enq_req[EnqReqW*index+:EnqReqW]),                        \
      .enq_ready    (1'b0),                                                   \
      .walk_valid   (walk_valid[index]),                                      \
      .walk_job     (walk_job[WalkJobW*index+:WalkJobW]),                     \
      .walk_ready   (1'b0),                                                   \
      .charge_ret   (charge_ret[ChargeRetW*index+:ChargeRetW]),               \
      .rx_event     (rx_event[EventW*index+:EventW]),                         \
      .cfg          ({CfgW{1'b0}})                                            \
  );

  `INGRESS_PORT(0)
  `INGRESS_PORT(1)
  `INGRESS_PORT(2)
  `INGRESS_PORT(3)

  `undef INGRESS_PORT

  // Valid bits of the structures, and the four flags of each event
  generate
    for (port = 0; port < Ports; port = port + 1) begin : g_valid
      assign progress_valid[port] = progress[ProgressW*port+ProgressW-1];
      assign charge_valid[port]   = charge_ret[ChargeRetW*port+ChargeRetW-1];
      assign rx_flags[4*port+:4]  = rx_event[EventW*port+EventW-4+:4];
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
          (^charge_valid === 1'bx) || (^rx_flags === 1'bx)) begin
        errors = errors + 1;
        $display("cycle %0d after reset: s_axis_tready=%b hdr_valid=%b wr_req_valid=%b", cycle,
                 s_axis_tready, hdr_valid, wr_req_valid);
        $display("  progress_valid=%b enq_valid=%b walk_valid=%b charge_valid=%b rx_flags=%b",
                 progress_valid, enq_valid, walk_valid, charge_valid, rx_flags);
      end
    end
  endtask

endmodule
