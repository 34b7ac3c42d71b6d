// =============================================================================
// dtm_ram_1r1w.sv : one-read one-write synchronous RAM wrapper
// =============================================================================

module dtm_ram_1r1w #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 8,
    localparam int unsigned AddrW = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

  // ---------------------------------------------------------------------------
  // Behavioral array
  // ---------------------------------------------------------------------------
  // No reset and no initial contents. Simulation starts the array from random
  // values, so a read of a location never written returns garbage. A read of
  // the address being written in the same cycle returns the old word.

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  if (DEPTH < (1 << AddrW)) begin : g_range
    a_wr_addr_range :
    assert property (@(posedge clk) wr_en |-> 32'(wr_addr) < DEPTH)
    else $error("write address out of range");
    a_rd_addr_range :
    assert property (@(posedge clk) rd_en |-> 32'(rd_addr) < DEPTH)
    else $error("read address out of range");
  end
`endif

endmodule
