// =============================================================================
// tb_gate_reset_distributor.v : distributor netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_distributor;

  localparam Test = "gate_reset_distributor";

  `include "gate_reset.vh"
  `include "gate_ports.vh"

  localparam integer BankWrW = BankWrWidth / Banks;
  localparam integer LinkWrW = LinkWrWidth / Banks;

  wire [         Ports-1:0] wr_gnt_valid;
  wire [WrGntCellWidth-1:0] wr_gnt_cell;
  wire [ Banks*BankWrW-1:0] bank_wr;
  wire [ Banks*LinkWrW-1:0] link_wr;
  wire [FreeCellsWidth-1:0] free_cells;
  wire [         Banks-1:0] bank_wr_valid;
  wire [         Banks-1:0] link_wr_valid;

  genvar bank;

  // ---------------------------------------------------------------------------
  // Netlist with idle inputs
  // ---------------------------------------------------------------------------

  dtm_pnr_distributor u_distributor (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_req_valid  ({WrReqValidWidth{1'b0}}),
      .wr_req        ({WrReqWidth{1'b0}}),
      .wr_gnt_valid  (wr_gnt_valid),
      .wr_gnt_cell   (wr_gnt_cell),
      .bank_wr       (bank_wr),
      .link_wr       (link_wr),
      .bank_rd       ({BankRdWidth{1'b0}}),
      .wk_free_valid ({WkFreeValidWidth{1'b0}}),
      .wk_free       ({WkFreeWidth{1'b0}}),
      .rel_free_valid({RelFreeValidWidth{1'b0}}),
      .rel_free      ({RelFreeWidth{1'b0}}),
      .free_cells    (free_cells)
  );

  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_valid
      assign bank_wr_valid[bank] = bank_wr[bank*BankWrW+BankWrW-1];
      assign link_wr_valid[bank] = link_wr[bank*LinkWrW+LinkWrW-1];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------

  // Grants, bank and link write valids, and the free-row count
  task check_outputs;
    begin
      if ((^wr_gnt_valid === 1'bx) || (^bank_wr_valid === 1'bx) || (^link_wr_valid === 1'bx) ||
          (^free_cells === 1'bx)) begin
        errors = errors + 1;
        $display("cycle %0d after reset: wr_gnt_valid=%b bank_wr_valid=%b link_wr_valid=%b", cycle,
                 wr_gnt_valid, bank_wr_valid, link_wr_valid);
        $display("  free_cells=%b", free_cells);
      end
    end
  endtask

endmodule
