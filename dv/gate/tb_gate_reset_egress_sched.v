// =============================================================================
// tb_gate_reset_egress_sched.v : egress scheduler netlists leave reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_egress_sched;

  localparam Test = "gate_reset_egress_sched";

  `include "gate_reset.vh"
  `include "gate_ports.vh"

  wire [           Ports-1:0] deq_valid;
  wire [Ports*DeqTcWidth-1:0] deq_tc;
  wire [           Ports-1:0] port_urgent;

  // ---------------------------------------------------------------------------
  // Netlists with idle inputs
  // ---------------------------------------------------------------------------
  // The index selects the port's configuration fields, so each port has its
  // own netlist and all four are instantiated.

  `define EGRESS_SCHED_PORT(index)                                            \
  dtm_pnr_egress_sched_``index u_egress_sched_``index (                       \
      .clk        (clk),                                                      \
      .rst_n      (rst_n),                                                    \
      .q_ready    ({QReadyWidth{1'b0}}),                                      \
      .q_len      ({QLenWidth{1'b0}}),                                        \
      .q_backlog  ({QBacklogWidth{1'b0}}),                                    \
      .pause      ({PauseWidth{1'b0}}),                                       \
      .egr_ready  ({EgrReadyWidth{1'b0}}),                                    \
      .deq_valid  (deq_valid[index]),                                         \
      .deq_tc     (deq_tc[DeqTcWidth*index+:DeqTcWidth]),                     \
      .port_urgent(port_urgent[index]),                                       \
      .cfg_commit ({CfgCommitWidth{1'b0}}),                                   \
      .cfg        ({CfgWidth{1'b0}})                                          \
  );

  `EGRESS_SCHED_PORT(0)
  `EGRESS_SCHED_PORT(1)
  `EGRESS_SCHED_PORT(2)
  `EGRESS_SCHED_PORT(3)

  `undef EGRESS_SCHED_PORT

  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------

  // Dequeue valids and the urgency flags
  task check_outputs;
    begin
      if ((^deq_valid === 1'bx) || (^port_urgent === 1'bx)) begin
        errors = errors + 1;
        $display("cycle %0d after reset: deq_valid=%b port_urgent=%b", cycle, deq_valid,
                 port_urgent);
      end
    end
  endtask

endmodule
