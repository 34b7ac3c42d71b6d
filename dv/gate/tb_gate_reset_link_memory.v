// =============================================================================
// tb_gate_reset_link_memory.v : link memory netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_link_memory;

  localparam Test = "gate_reset_link_memory";

  `include "gate_reset.vh"
  `include "gate_ports.vh"

  localparam integer PtrRetW = PtrRetWidth / Ports;

  wire [Ports*PtrRetW-1:0] ptr_ret;
  wire [        Ports-1:0] walk_ready;
  wire [        Banks-1:0] rel_ready;
  wire [        Banks-1:0] wk_req_valid;
  wire [   WkReqWidth-1:0] wk_req;
  wire [        Banks-1:0] wk_free_valid;
  wire [  WkFreeWidth-1:0] wk_free;
  wire [        Banks-1:0] rel_free_valid;
  wire [ RelFreeWidth-1:0] rel_free;
  wire [        Ports-1:0] ptr_ret_valid;

  genvar port;

  // ---------------------------------------------------------------------------
  // Netlist with idle inputs
  // ---------------------------------------------------------------------------

  dtm_pnr_link_memory u_link_memory (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_wr       ({LinkWrWidth{1'b0}}),
      .bank_wr       ({BankWrWidth{1'b0}}),
      .bank_rd       ({BankRdWidth{1'b0}}),
      .ptr_ret       (ptr_ret),
      .walk_valid    ({WalkValidWidth{1'b0}}),
      .walk_job      ({WalkJobWidth{1'b0}}),
      .walk_ready    (walk_ready),
      .single_valid  ({SingleValidWidth{1'b0}}),
      .single_job    ({SingleJobWidth{1'b0}}),
      .rel_valid     ({RelValidWidth{1'b0}}),
      .rel_job       ({RelJobWidth{1'b0}}),
      .rel_ready     (rel_ready),
      .wk_req_valid  (wk_req_valid),
      .wk_req        (wk_req),
      .wk_gnt        ({WkGntWidth{1'b0}}),
      .wk_free_valid (wk_free_valid),
      .wk_free       (wk_free),
      .rel_free_valid(rel_free_valid),
      .rel_free      (rel_free)
  );

  generate
    for (port = 0; port < Ports; port = port + 1) begin : g_valid
      assign ptr_ret_valid[port] = ptr_ret[port*PtrRetW+PtrRetW-1];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------

  // Pointer returns, walker and release valids and the two readies
  task check_outputs;
    begin
      if ((^ptr_ret_valid === 1'bx) || (^walk_ready === 1'bx) || (^rel_ready === 1'bx) ||
          (^wk_req_valid === 1'bx) || (^wk_free_valid === 1'bx) ||
          (^rel_free_valid === 1'bx)) begin
        errors = errors + 1;
        $display("cycle %0d after reset: ptr_ret_valid=%b walk_ready=%b rel_ready=%b", cycle,
                 ptr_ret_valid, walk_ready, rel_ready);
        $display("  wk_req_valid=%b wk_free_valid=%b rel_free_valid=%b", wk_req_valid,
                 wk_free_valid, rel_free_valid);
      end
    end
  endtask

endmodule
