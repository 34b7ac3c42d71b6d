// =============================================================================
// tb_gate_reset_mc_refcount.v : reference-count netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_mc_refcount;

  localparam Test = "gate_reset_mc_refcount";

  `include "gate_reset.vh"
  `include "gate_ports.vh"

  wire [      Ports-1:0] mc_done_ready;
  wire [      Banks-1:0] rel_valid;
  wire [RelJobWidth-1:0] rel_job;

  // ---------------------------------------------------------------------------
  // Netlist with idle inputs
  // ---------------------------------------------------------------------------

  dtm_pnr_mc_refcount u_mc_refcount (
      .clk          (clk),
      .rst_n        (rst_n),
      .bank_wr      ({BankWrWidth{1'b0}}),
      .mc_done_valid({McDoneValidWidth{1'b0}}),
      .mc_done      ({McDoneWidth{1'b0}}),
      .mc_done_ready(mc_done_ready),
      .rel_valid    (rel_valid),
      .rel_job      (rel_job),
      .rel_ready    ({RelReadyWidth{1'b0}})
  );

  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------

  // Release valids and the done ready
  task check_outputs;
    begin
      if ((^mc_done_ready === 1'bx) || (^rel_valid === 1'bx)) begin
        errors = errors + 1;
        $display("cycle %0d after reset: mc_done_ready=%b rel_valid=%b", cycle, mc_done_ready,
                 rel_valid);
      end
    end
  endtask

endmodule
