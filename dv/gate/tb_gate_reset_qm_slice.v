// =============================================================================
// tb_gate_reset_qm_slice.v : queue-manager slice netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_qm_slice;

  localparam Test = "gate_reset_qm_slice";

  `include "gate_reset.vh"
  `include "gate_ports.vh"

  wire [StreamAckWidth-1:0] stream_ack;
  wire [     2*Classes-1:0] q_ready;
  wire [     QLenWidth-1:0] q_len;
  wire [     2*Classes-1:0] q_backlog;
  wire [               1:0] deq_desc_valid;
  wire [  DeqDescWidth-1:0] deq_desc;

  // ---------------------------------------------------------------------------
  // Netlist of slice 0 with idle inputs
  // ---------------------------------------------------------------------------
  // Only slice 0 is instantiated. The two slice netlists are the same size,
  // and both together would take Icarus past the 3 GB that one run may use
  // here.

  dtm_pnr_qm_slice_0 u_qm_slice_0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .stream_valid  ({StreamValidWidth{1'b0}}),
      .stream_head   ({StreamHeadWidth{1'b0}}),
      .stream_ack    (stream_ack),
      .q_ready       (q_ready),
      .q_len         (q_len),
      .q_backlog     (q_backlog),
      .deq_valid     ({DeqValidWidth{1'b0}}),
      .deq_tc        ({DeqTcWidth{1'b0}}),
      .deq_desc_valid(deq_desc_valid),
      .deq_desc      (deq_desc)
  );

  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------

  // Stream acknowledges, queue flags and descriptor valids
  task check_outputs;
    begin
      if ((^stream_ack === 1'bx) || (^q_ready === 1'bx) || (^q_backlog === 1'bx) ||
          (^deq_desc_valid === 1'bx)) begin
        errors = errors + 1;
        $display("cycle %0d after reset: stream_ack=%b q_ready=%b q_backlog=%b deq_desc_valid=%b",
                 cycle, stream_ack, q_ready, q_backlog, deq_desc_valid);
      end
    end
  endtask

endmodule
