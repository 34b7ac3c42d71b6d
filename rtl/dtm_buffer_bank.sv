// =============================================================================
// dtm_buffer_bank.sv : one cell bank with SECDED encode and decode
// =============================================================================

module dtm_buffer_bank #(
    parameter  int unsigned Rows     = 2048,
    parameter  int unsigned PortW    = 4,
    localparam int unsigned RowW     = (Rows <= 2) ? 1 : $clog2(Rows),
    localparam int unsigned TagW     = dtm_pkg::TAG_W,
    localparam int unsigned WordIdxW = 5,
    localparam int unsigned CheckW   = 8
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          wr_valid,
    input  logic           [    RowW-1:0] wr_row,
    input  dtm_pkg::cell_t                wr_cell,
    input  logic                          rd_valid,
    input  logic           [    RowW-1:0] rd_row,
    input  logic           [   PortW-1:0] rd_port,
    input  logic           [    TagW-1:0] rd_tag,
    output logic                          out_valid,
    output logic           [   PortW-1:0] out_port,
    output logic           [    TagW-1:0] out_tag,
    output dtm_pkg::cell_t                out_cell,
    output logic                          out_dbe,
    output logic                          err_valid,
    output logic                          err_dbe,
    output logic           [    RowW-1:0] err_row,
    output logic           [WordIdxW-1:0] err_word,
    output logic           [  CheckW-1:0] err_syndrome
);

  // ===========================================================================
  // Row layout
  // ===========================================================================
  // Data word w occupies bits 72w+71:72w as {check, data}. The cell tag is
  // coded as a 64-bit word with 62 zero bits that are not stored, so it sits
  // above the data words as {check, tag} and reports as word 16.

  localparam int unsigned DataW = 64;
  localparam int unsigned WordW = dtm_pkg::ECC_WORD_W;
  localparam int unsigned Words = dtm_pkg::ECC_WORDS;
  localparam int unsigned CellTagW = $bits(dtm_pkg::cell_tag_t);
  localparam int unsigned TagCodeW = CellTagW + CheckW;
  localparam int unsigned Codes = Words + 1;
  localparam int unsigned RowBits = Words * WordW + TagCodeW;
  localparam int unsigned TagOffset = Words * WordW;

  // ===========================================================================
  // Write side
  // ===========================================================================

  logic [RowBits-1:0] wr_code;
  logic [RowBits-1:0] wr_code_q;
  logic               wr_valid_q;
  logic [   RowW-1:0] wr_row_q;

  // Encode
  for (genvar word = 0; word < Words; word++) begin : g_enc
    logic [CheckW-1:0] check;

    dtm_secded_enc u_enc (
        .data (wr_cell.data[word*DataW+:DataW]),
        .check(check)
    );

    assign wr_code[word*WordW+:WordW] = {check, wr_cell.data[word*DataW+:DataW]};
  end

  logic [CheckW-1:0] wr_tag_check;

  dtm_secded_enc u_tag_enc (
      .data (DataW'(wr_cell.tag)),
      .check(wr_tag_check)
  );

  assign wr_code[TagOffset+:TagCodeW] = {wr_tag_check, wr_cell.tag};

  // Encoded row register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      wr_row_q  <= wr_row;
      wr_code_q <= wr_code;
    end
  end

  // ===========================================================================
  // Bank RAM
  // ===========================================================================

  logic [RowBits-1:0] rd_code;

  dtm_ram_1r1w #(
      .DEPTH(Rows),
      .WIDTH(RowBits)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_valid_q),
      .wr_addr(wr_row_q),
      .wr_data(wr_code_q),
      .rd_en  (rd_valid),
      .rd_addr(rd_row),
      .rd_data(rd_code)
  );

  // ===========================================================================
  // Read side
  // ===========================================================================

  // RAM access stage
  logic             access_valid;
  logic [ RowW-1:0] access_row;
  logic [PortW-1:0] access_port;
  logic [ TagW-1:0] access_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_valid <= 1'b0;
    end else begin
      access_valid <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      access_row  <= rd_row;
      access_port <= rd_port;
      access_tag  <= rd_tag;
    end
  end

  // Decode
  logic           [Codes-1:0]             dec_sbe;
  logic           [Codes-1:0]             dec_dbe;
  logic           [Codes-1:0][CheckW-1:0] dec_syndrome;
  dtm_pkg::cell_t                         dec_cell;

  for (genvar word = 0; word < Words; word++) begin : g_dec
    dtm_secded_dec u_dec (
        .code    (rd_code[word*WordW+:WordW]),
        .data    (dec_cell.data[word*DataW+:DataW]),
        .syndrome(dec_syndrome[word]),
        .sbe     (dec_sbe[word]),
        .dbe     (dec_dbe[word])
    );
  end

  logic [CellTagW-1:0] tag_stored;
  logic [CheckW-1:0]   tag_check_stored;
  // The padding bits of the tag word are zero and never read
  // verilator lint_off UNUSEDSIGNAL
  logic [DataW-1:0]    tag_decoded;
  // verilator lint_on UNUSEDSIGNAL

  assign {tag_check_stored, tag_stored} = rd_code[TagOffset+:TagCodeW];

  dtm_secded_dec u_tag_dec (
      .code    ({tag_check_stored, (DataW - CellTagW)'(0), tag_stored}),
      .data    (tag_decoded),
      .syndrome(dec_syndrome[Words]),
      .sbe     (dec_sbe[Words]),
      .dbe     (dec_dbe[Words])
  );

  assign dec_cell.tag = tag_decoded[CellTagW-1:0];

  // Decode stage
  logic                                   chk_valid;
  logic           [ RowW-1:0]             chk_row;
  logic           [PortW-1:0]             chk_port;
  logic           [ TagW-1:0]             chk_tag;
  dtm_pkg::cell_t                         chk_cell;
  logic           [Codes-1:0]             chk_sbe;
  logic           [Codes-1:0]             chk_dbe;
  logic           [Codes-1:0][CheckW-1:0] chk_syndrome;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid <= 1'b0;
      chk_sbe   <= '0;
      chk_dbe   <= '0;
    end else begin
      chk_valid <= access_valid;
      chk_sbe   <= access_valid ? dec_sbe : '0;
      chk_dbe   <= access_valid ? dec_dbe : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (access_valid) begin
      chk_row      <= access_row;
      chk_port     <= access_port;
      chk_tag      <= access_tag;
      chk_cell     <= dec_cell;
      chk_syndrome <= dec_syndrome;
    end
  end

  // Report word selection
  // The lowest uncorrectable word is reported, or else the lowest corrected one.
  logic [WordIdxW-1:0] pick_word;
  logic                any_dbe;
  logic                any_error;

  assign any_dbe   = (chk_dbe != '0);
  assign any_error = any_dbe || (chk_sbe != '0);

  always_comb begin
    pick_word = '0;
    for (int word = Codes - 1; word >= 0; word--) begin
      if (any_dbe ? chk_dbe[word] : chk_sbe[word]) begin
        pick_word = WordIdxW'(word);
      end
    end
  end

  // Output stage, the bank side of the read crossbar
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      err_valid <= 1'b0;
    end else begin
      out_valid <= chk_valid;
      err_valid <= chk_valid && any_error;
    end
  end

  always_ff @(posedge clk) begin
    if (chk_valid) begin
      out_port     <= chk_port;
      out_tag      <= chk_tag;
      out_cell     <= chk_cell;
      out_dbe      <= any_dbe;
      err_dbe      <= any_dbe;
      err_row      <= chk_row;
      err_word     <= pick_word;
      err_syndrome <= chk_syndrome[pick_word];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_sbe_dbe_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (chk_sbe & chk_dbe) == '0)
  else $error("word flagged both correctable and uncorrectable");
  a_err_with_data :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> out_valid)
  else $error("error report without a read");
  a_err_dbe_match :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out_dbe == (err_valid && err_dbe)))
  else $error("cell dbe flag differs from the report");
`endif

endmodule
