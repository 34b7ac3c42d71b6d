// =============================================================================
// dtm_ram_tiles.sv : 1R1W RAM tiled from ASAP7 register-file macros
// =============================================================================

module dtm_ram_tiles #(
    parameter  int unsigned DEPTH       = 256,
    parameter  int unsigned WIDTH       = 64,
    localparam int unsigned AddrW       = (DEPTH <= 2) ? 1 : $clog2(DEPTH),
    localparam int unsigned MacroDepth  = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128,
    localparam int unsigned MacroWidth  = (MacroDepth == 32) ? 46 : 64,
    localparam int unsigned MacroAddrW  = $clog2(MacroDepth),
    localparam int unsigned TileRows    = (DEPTH + MacroDepth - 1) / MacroDepth,
    localparam int unsigned TileColumns = (WIDTH + MacroWidth - 1) / MacroWidth,
    localparam int unsigned RowSelW     = (TileRows <= 2) ? 1 : $clog2(TileRows),
    localparam int unsigned PaddedWidth = TileColumns * MacroWidth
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
  // Address split
  // ---------------------------------------------------------------------------

  logic [ MacroAddrW-1:0] wr_word;
  logic [ MacroAddrW-1:0] rd_word;
  logic [    RowSelW-1:0] wr_tile_row;
  logic [    RowSelW-1:0] rd_tile_row;
  logic [PaddedWidth-1:0] wr_padded;

  if (TileRows == 1) begin : g_one_row
    assign wr_word     = MacroAddrW'(wr_addr);
    assign rd_word     = MacroAddrW'(rd_addr);
    assign wr_tile_row = '0;
    assign rd_tile_row = '0;
  end else begin : g_rows
    assign wr_word     = wr_addr[MacroAddrW-1:0];
    assign rd_word     = rd_addr[MacroAddrW-1:0];
    assign wr_tile_row = RowSelW'(wr_addr[AddrW-1:MacroAddrW]);
    assign rd_tile_row = RowSelW'(rd_addr[AddrW-1:MacroAddrW]);
  end

  assign wr_padded = PaddedWidth'(wr_data);

  // ---------------------------------------------------------------------------
  // Macro array
  // ---------------------------------------------------------------------------
  // Only the addressed row of tiles is read, so the others keep their last
  // word and the registered row select picks the one that was read.

  logic [PaddedWidth-1:0] tile_data[TileRows];

  for (genvar row = 0; row < TileRows; row++) begin : g_tile_row
    logic row_wr_en;
    logic row_rd_en;

    assign row_wr_en = wr_en && (wr_tile_row == RowSelW'(row));
    assign row_rd_en = rd_en && (rd_tile_row == RowSelW'(row));

    for (genvar column = 0; column < TileColumns; column++) begin : g_tile
      logic [MacroWidth-1:0] macro_wr_data;
      logic [MacroWidth-1:0] macro_rd_data;

      assign macro_wr_data = wr_padded[column*MacroWidth+:MacroWidth];
      assign tile_data[row][column*MacroWidth+:MacroWidth] = macro_rd_data;

      if (MacroDepth == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_word),
            .wdata_in (macro_wr_data),
            .wmask_in ({MacroWidth{1'b1}}),
            .ren_in   (row_rd_en),
            .raddr_in (rd_word),
            .rdata_out(macro_rd_data)
        );
      end else if (MacroDepth == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_word),
            .wdata_in (macro_wr_data),
            .wmask_in ({MacroWidth{1'b1}}),
            .ren_in   (row_rd_en),
            .raddr_in (rd_word),
            .rdata_out(macro_rd_data)
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_word),
            .wdata_in (macro_wr_data),
            .wmask_in ({MacroWidth{1'b1}}),
            .ren_in   (row_rd_en),
            .raddr_in (rd_word),
            .rdata_out(macro_rd_data)
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read row select
  // ---------------------------------------------------------------------------
  // The select register has no reset, like the array behind it. It is loaded
  // by every read, so its value matters only after the first one.

  if (TileRows == 1) begin : g_one_row_out
    assign rd_data = tile_data[0][WIDTH-1:0];
  end else begin : g_rows_out
    logic [RowSelW-1:0] rd_row_q;

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_tile_row;
      end
    end

    assign rd_data = tile_data[rd_row_q][WIDTH-1:0];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("write address out of range");
  a_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("read address out of range");
`endif

endmodule
