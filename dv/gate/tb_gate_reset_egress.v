// =============================================================================
// tb_gate_reset_egress.v : egress netlists of every port leave reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_egress;

  localparam Test = "gate_reset_egress";

  `include "gate_reset.vh"
  `include "gate_ports.vh"

  wire [                Ports-1:0] egr_ready;
  wire [Ports*RdReqValidWidth-1:0] rd_req_valid;
  wire [     Ports*RdReqWidth-1:0] rd_req;
  wire [                Ports-1:0] mc_done_valid;
  wire [    Ports*McDoneWidth-1:0] mc_done;
  wire [                Ports-1:0] m_axis_tvalid;
  wire [Ports*MAxisTdataWidth-1:0] m_axis_tdata;
  wire [Ports*MAxisTkeepWidth-1:0] m_axis_tkeep;
  wire [                Ports-1:0] m_axis_tlast;
  wire [Ports*MAxisTuserWidth-1:0] m_axis_tuser;
  wire [   Ports*TxEventWidth-1:0] tx_event;
  wire [              4*Ports-1:0] tx_flags;

  genvar port;

  // ---------------------------------------------------------------------------
  // Netlists with idle inputs
  // ---------------------------------------------------------------------------
  // Each port has its own netlist, synthesized with its own index, and all
  // four are instantiated.

  `define EGRESS_PORT(index)                                                  \
  dtm_pnr_egress_``index u_egress_``index (                                   \
      .clk           (clk),                                                   \
      .rst_n         (rst_n),                                                 \
      .deq_desc_valid({DeqDescValidWidth{1'b0}}),                             \
      .deq_desc      ({DeqDescWidth{1'b0}}),                                  \
      .egr_ready     (egr_ready[index]),                                      \
      .rd_req_valid  (rd_req_valid[RdReqValidWidth*index+:RdReqValidWidth]),  \
      .rd_req        (rd_req[RdReqWidth*index+:RdReqWidth]),                  \
      .rd_gnt        ({RdGntWidth{1'b0}}),                                    \
      .ptr_ret       ({PtrRetWidth{1'b0}}),                                   \
      .rd_data       ({RdDataWidth{1'b0}}),                                   \
      .progress      ({ProgressWidth{1'b0}}),                                 \
      .port_urgent   ({PortUrgentWidth{1'b0}}),                               \
      .mc_done_valid (mc_done_valid[index]),                                  \
      .mc_done       (mc_done[McDoneWidth*index+:McDoneWidth]),               \
      .mc_done_ready ({McDoneReadyWidth{1'b0}}),                              \
      .m_axis_tvalid (m_axis_tvalid[index]),                                  \
      .m_axis_tready ({MAxisTreadyWidth{1'b0}}),                              \
      .m_axis_tdata  (m_axis_tdata[MAxisTdataWidth*index+:MAxisTdataWidth]),  \
      .m_axis_tkeep  (m_axis_tkeep[MAxisTkeepWidth*index+:MAxisTkeepWidth]),  \
      .m_axis_tlast  (m_axis_tlast[index]),                                   \
      .m_axis_tuser  (m_axis_tuser[MAxisTuserWidth*index+:MAxisTuserWidth]),  \
      .tx_event      (tx_event[TxEventWidth*index+:TxEventWidth]),            \
      .cfg           ({CfgWidth{1'b0}})                                       \
  );

  `EGRESS_PORT(0)
  `EGRESS_PORT(1)
  `EGRESS_PORT(2)
  `EGRESS_PORT(3)

  `undef EGRESS_PORT

  // Packet, error, drop and underrun flags of each event
  generate
    for (port = 0; port < Ports; port = port + 1) begin : g_flags
      assign tx_flags[4*port+:4] = tx_event[TxEventWidth*port+TxEventWidth-4+:4];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------

  // Valids, event flags and the descriptor ready
  task check_outputs;
    begin
      if ((^egr_ready === 1'bx) || (^rd_req_valid === 1'bx) || (^mc_done_valid === 1'bx) ||
          (^m_axis_tvalid === 1'bx) || (^tx_flags === 1'bx)) begin
        errors = errors + 1;
        $display("cycle %0d after reset: egr_ready=%b rd_req_valid=%b mc_done_valid=%b", cycle,
                 egr_ready, rd_req_valid, mc_done_valid);
        $display("  m_axis_tvalid=%b tx_flags=%b", m_axis_tvalid, tx_flags);
      end
    end
  endtask

endmodule
