// =============================================================================
// tb_gate_reset_buffer_bank.v : buffer bank netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_buffer_bank;

  localparam Test = "gate_reset_buffer_bank";

  `include "gate_reset.vh"
  `include "gate_ports.vh"

  wire                        out_valid;
  wire [    OutPortWidth-1:0] out_port;
  wire [     OutTagWidth-1:0] out_tag;
  wire [    OutCellWidth-1:0] out_cell;
  wire                        out_dbe;
  wire                        err_valid;
  wire                        err_dbe;
  wire [     ErrRowWidth-1:0] err_row;
  wire [    ErrWordWidth-1:0] err_word;
  wire [ErrSyndromeWidth-1:0] err_syndrome;

  // ---------------------------------------------------------------------------
  // Netlist with idle inputs
  // ---------------------------------------------------------------------------

  dtm_buffer_bank u_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (1'b0),
      .wr_row      ({WrRowWidth{1'b0}}),
      .wr_cell     ({WrCellWidth{1'b0}}),
      .rd_valid    (1'b0),
      .rd_row      ({RdRowWidth{1'b0}}),
      .rd_port     ({RdPortWidth{1'b0}}),
      .rd_tag      ({RdTagWidth{1'b0}}),
      .out_valid   (out_valid),
      .out_port    (out_port),
      .out_tag     (out_tag),
      .out_cell    (out_cell),
      .out_dbe     (out_dbe),
      .err_valid   (err_valid),
      .err_dbe     (err_dbe),
      .err_row     (err_row),
      .err_word    (err_word),
      .err_syndrome(err_syndrome)
  );

  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------

  // The error flags are qualified by their valid, the valids by nothing
  task check_outputs;
    begin
      if ((out_valid !== 1'b0 && out_valid !== 1'b1) ||
          (err_valid !== 1'b0 && err_valid !== 1'b1) ||
          (out_valid === 1'b1 && out_dbe !== 1'b0 && out_dbe !== 1'b1) ||
          (err_valid === 1'b1 && err_dbe !== 1'b0 && err_dbe !== 1'b1)) begin
        errors = errors + 1;
        $display("cycle %0d after reset: out_valid=%b out_dbe=%b err_valid=%b err_dbe=%b", cycle,
                 out_valid, out_dbe, err_valid, err_dbe);
      end
    end
  endtask

endmodule
