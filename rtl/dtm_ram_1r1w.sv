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
  // Macro selection
  // ---------------------------------------------------------------------------
  // DTM_RAM_MACROS is defined only for place and route, where the flow refuses
  // an array of more than 4,096 bits. Such RAMs are built from register-file
  // macros there, and every other build keeps the behavioral array. A unit
  // can lower the bound with DTM_RAM_FLOP_BITS to move its smaller RAMs into
  // macros as well, which only its layout flow does.

`ifdef DTM_RAM_MACROS
`ifdef DTM_RAM_FLOP_BITS
  localparam int unsigned MaxArrayBits = `DTM_RAM_FLOP_BITS;
`else
  localparam int unsigned MaxArrayBits = 4096;
`endif
  localparam bit UseMacros = (DEPTH * WIDTH > MaxArrayBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  // ---------------------------------------------------------------------------
  // Behavioral array
  // ---------------------------------------------------------------------------
  // No reset and no initial contents. Simulation starts the array from random
  // values, so a read of a location never written returns garbage. A read of
  // the address being written in the same cycle returns the old word.

  // Simulation writes the array beside the macros as well, because assertions
  // of the distributor and the reference counts read it by name.
`ifdef SYNTHESIS
  localparam bit WriteArray = !UseMacros;
`else
  localparam bit WriteArray = 1'b1;
`endif

  logic [WIDTH-1:0] mem[DEPTH];

  if (WriteArray) begin : g_array_write
    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end
  end

  if (!UseMacros) begin : g_array
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end
  end else begin : g_macros
    dtm_ram_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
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
