// =============================================================================
// dtm_buffer.sv : cell banks with SECDED and registered crossbars
// =============================================================================

module dtm_buffer #(
    parameter  dtm_pkg::cfg_t CFG          = dtm_pkg::FULL_CFG,
    parameter  type           bank_wr_t    = logic,
    parameter  type           bank_rd_t    = logic,
    parameter  type           rd_data_t    = logic,
    parameter  type           ecc_report_t = logic,
    localparam int unsigned   Ports        = CFG.ports,
    localparam int unsigned   Banks        = CFG.banks
) (
    input  logic           clk,
    input  logic           rst_n,
    input  bank_wr_t       bank_wr   [Banks],
    input  dtm_pkg::cell_t cell_data [Ports],
    input  bank_rd_t       bank_rd   [Banks],
    output rd_data_t       rd_data   [Ports],
    output ecc_report_t    ecc_report[Banks]
);

  localparam int unsigned Rows = CFG.bank_rows;
  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned BankW = dtm_pkg::bank_w(CFG);
  localparam int unsigned RowW = dtm_pkg::row_w(CFG);
  localparam int unsigned TagW = dtm_pkg::TAG_W;
  localparam int unsigned WordIdxW = 5;
  localparam int unsigned CheckW = 8;

  // ===========================================================================
  // Write crossbar
  // ===========================================================================

  logic                      xbar_wr_valid[Banks];
  logic           [RowW-1:0] xbar_wr_row  [Banks];
  dtm_pkg::cell_t            xbar_wr_cell [Banks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < Banks; bank++) begin
        xbar_wr_valid[bank] <= 1'b0;
      end
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        xbar_wr_valid[bank] <= bank_wr[bank].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < Banks; bank++) begin
      if (bank_wr[bank].valid) begin
        xbar_wr_row[bank]  <= bank_wr[bank].row;
        xbar_wr_cell[bank] <= cell_data[bank_wr[bank].port];
      end
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic                          bank_out_valid   [Banks];
  logic           [   PortW-1:0] bank_out_port    [Banks];
  logic           [    TagW-1:0] bank_out_tag     [Banks];
  dtm_pkg::cell_t                bank_out_cell    [Banks];
  logic                          bank_out_dbe     [Banks];
  logic                          bank_err_valid   [Banks];
  logic                          bank_err_dbe     [Banks];
  logic           [    RowW-1:0] bank_err_row     [Banks];
  logic           [WordIdxW-1:0] bank_err_word    [Banks];
  logic           [  CheckW-1:0] bank_err_syndrome[Banks];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    dtm_buffer_bank #(
        .Rows (Rows),
        .PortW(PortW)
    ) u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .wr_valid    (xbar_wr_valid[bank]),
        .wr_row      (xbar_wr_row[bank]),
        .wr_cell     (xbar_wr_cell[bank]),
        .rd_valid    (bank_rd[bank].valid && !bank_rd[bank].walker),
        .rd_row      (bank_rd[bank].row),
        .rd_port     (bank_rd[bank].port),
        .rd_tag      (bank_rd[bank].tag),
        .out_valid   (bank_out_valid[bank]),
        .out_port    (bank_out_port[bank]),
        .out_tag     (bank_out_tag[bank]),
        .out_cell    (bank_out_cell[bank]),
        .out_dbe     (bank_out_dbe[bank]),
        .err_valid   (bank_err_valid[bank]),
        .err_dbe     (bank_err_dbe[bank]),
        .err_row     (bank_err_row[bank]),
        .err_word    (bank_err_word[bank]),
        .err_syndrome(bank_err_syndrome[bank])
    );
  end

  // ===========================================================================
  // Read crossbar
  // ===========================================================================

  logic     [Banks-1:0] port_select[Ports];
  rd_data_t             port_data  [Ports];

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      for (int bank = 0; bank < Banks; bank++) begin
        port_select[port][bank] = bank_out_valid[bank] && (bank_out_port[bank] == PortW'(port));
      end
    end
  end

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      port_data[port] = '0;
      for (int bank = 0; bank < Banks; bank++) begin
        if (port_select[port][bank]) begin
          port_data[port].valid    = 1'b1;
          port_data[port].tag      = port_data[port].tag | bank_out_tag[bank];
          port_data[port].cell_tag = port_data[port].cell_tag | bank_out_cell[bank].tag;
          port_data[port].dbe      = port_data[port].dbe | bank_out_dbe[bank];
          port_data[port].data     = port_data[port].data | bank_out_cell[bank].data;
        end
      end
    end
  end

  // Valid bits are reset, payloads are not; they are merged at the port
  logic     rd_valid  [Ports];
  rd_data_t rd_payload[Ports];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        rd_valid[port] <= 1'b0;
      end
    end else begin
      for (int port = 0; port < Ports; port++) begin
        rd_valid[port] <= port_data[port].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < Ports; port++) begin
      if (port_data[port].valid) begin
        rd_payload[port] <= port_data[port];
      end
    end
  end

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      rd_data[port]       = rd_payload[port];
      rd_data[port].valid = rd_valid[port];
    end
  end

  // ===========================================================================
  // ECC reports
  // ===========================================================================

  logic        ecc_valid  [Banks];
  ecc_report_t ecc_payload[Banks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < Banks; bank++) begin
        ecc_valid[bank] <= 1'b0;
      end
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        ecc_valid[bank] <= bank_err_valid[bank];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < Banks; bank++) begin
      if (bank_err_valid[bank]) begin
        ecc_payload[bank].valid    <= 1'b1;
        ecc_payload[bank].dbe      <= bank_err_dbe[bank];
        ecc_payload[bank].bank     <= BankW'(bank);
        ecc_payload[bank].row      <= bank_err_row[bank];
        ecc_payload[bank].word     <= bank_err_word[bank];
        ecc_payload[bank].syndrome <= bank_err_syndrome[bank];
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      ecc_report[bank]       = ecc_payload[bank];
      ecc_report[bank].valid = ecc_valid[bank];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [Banks-1:0] read_port_clash;

  always_comb begin
    read_port_clash = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      for (int other = 0; other < bank; other++) begin
        if (bank_rd[bank].valid && !bank_rd[bank].walker && bank_rd[other].valid &&
            !bank_rd[other].walker && bank_rd[bank].port == bank_rd[other].port) begin
          read_port_clash[bank] = 1'b1;
        end
      end
    end
  end

  a_one_read_per_port :
  assert property (@(posedge clk) disable iff (!rst_n) read_port_clash == '0)
  else $error("two bank reads for one port in a cycle");

  for (genvar port = 0; port < Ports; port++) begin : g_port_assert
    a_crossbar_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(port_select[port]))
    else $error("two banks deliver to port %0d", port);
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_assert
    a_read_port_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_rd[bank].valid && !bank_rd[bank].walker |-> {1'b0, bank_rd[bank].port} < (PortW + 1)'(Ports))
    else $error("bank %0d read for a port outside the build", bank);
    a_write_port_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_wr[bank].valid |-> {1'b0, bank_wr[bank].port} < (PortW + 1)'(Ports))
    else $error("bank %0d write from a port outside the build", bank);
  end
`endif

endmodule
