// =============================================================================
// tb_gate_reset_read_sched.v : read scheduler netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_read_sched;

  localparam Test = "gate_reset_read_sched";

  `include "gate_reset.vh"
  `include "gate_ports.vh"

  localparam integer BankRdW = BankRdWidth / Banks;
  localparam integer ReleaseW = ReleaseCellWidth / Banks;

  wire    [       2*Ports-1:0] rd_gnt;
  wire    [         Banks-1:0] wk_gnt;
  wire    [ Banks*BankRdW-1:0] bank_rd;
  wire    [Banks*ReleaseW-1:0] release_cell;

  integer                      bank;
  reg                          unknown;

  // ---------------------------------------------------------------------------
  // Netlist with idle inputs
  // ---------------------------------------------------------------------------

  dtm_pnr_read_sched u_read_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_req_valid({RdReqValidWidth{1'b0}}),
      .rd_req      ({RdReqWidth{1'b0}}),
      .rd_gnt      (rd_gnt),
      .wk_req_valid({WkReqValidWidth{1'b0}}),
      .wk_req      ({WkReqWidth{1'b0}}),
      .wk_gnt      (wk_gnt),
      .bank_rd     (bank_rd),
      .release_cell(release_cell)
  );

  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------

  // Grants and the valid bit of every bank read and release
  task check_outputs;
    begin
      unknown = (^rd_gnt === 1'bx) || (^wk_gnt === 1'bx);
      for (bank = 0; bank < Banks; bank = bank + 1) begin
        if (bank_rd[bank*BankRdW+BankRdW-1] !== 1'b0 && bank_rd[bank*BankRdW+BankRdW-1] !== 1'b1)
          unknown = 1'b1;
        if (release_cell[bank*ReleaseW+ReleaseW-1] !== 1'b0 &&
            release_cell[bank*ReleaseW+ReleaseW-1] !== 1'b1)
          unknown = 1'b1;
      end
      if (unknown) begin
        errors = errors + 1;
        $display("cycle %0d after reset: rd_gnt=%b wk_gnt=%b", cycle, rd_gnt, wk_gnt);
      end
    end
  endtask

endmodule
