// =============================================================================
// tb_gate_buffer_bank.sv : buffer bank netlist against its RTL
// =============================================================================

module tb_gate_buffer_bank;

  localparam int unsigned Rows = 256;
  localparam int unsigned PortW = 2;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned TagW = dtm_pkg::TAG_W;
  localparam int unsigned CellW = $bits(dtm_pkg::cell_t);
  localparam int unsigned Cycles = 20000;
  localparam int unsigned ReadAfter = 3;
  localparam int unsigned ResetCycle = 4;

  logic                       clk;
  logic                       rst_n;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  logic                       wr_valid;
  logic           [ RowW-1:0] wr_row;
  dtm_pkg::cell_t             wr_cell;
  logic                       rd_valid;
  logic           [ RowW-1:0] rd_row;
  logic           [PortW-1:0] rd_port;
  logic           [ TagW-1:0] rd_tag;

  // ---------------------------------------------------------------------------
  // RTL and netlist
  // ---------------------------------------------------------------------------

  logic                       rtl_out_valid;
  logic           [PortW-1:0] rtl_out_port;
  logic           [ TagW-1:0] rtl_out_tag;
  dtm_pkg::cell_t             rtl_out_cell;
  logic                       rtl_out_dbe;
  logic                       rtl_err_valid;
  logic                       rtl_err_dbe;
  logic           [ RowW-1:0] rtl_err_row;
  logic           [      4:0] rtl_err_word;
  logic           [      7:0] rtl_err_syndrome;

  logic                       gate_out_valid;
  logic           [PortW-1:0] gate_out_port;
  logic           [ TagW-1:0] gate_out_tag;
  logic           [CellW-1:0] gate_out_cell;
  logic                       gate_out_dbe;
  logic                       gate_err_valid;
  logic                       gate_err_dbe;
  logic           [ RowW-1:0] gate_err_row;
  logic           [      4:0] gate_err_word;
  logic           [      7:0] gate_err_syndrome;

  dtm_buffer_bank #(
      .Rows (Rows),
      .PortW(PortW)
  ) u_rtl (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (wr_valid),
      .wr_row      (wr_row),
      .wr_cell     (wr_cell),
      .rd_valid    (rd_valid),
      .rd_row      (rd_row),
      .rd_port     (rd_port),
      .rd_tag      (rd_tag),
      .out_valid   (rtl_out_valid),
      .out_port    (rtl_out_port),
      .out_tag     (rtl_out_tag),
      .out_cell    (rtl_out_cell),
      .out_dbe     (rtl_out_dbe),
      .err_valid   (rtl_err_valid),
      .err_dbe     (rtl_err_dbe),
      .err_row     (rtl_err_row),
      .err_word    (rtl_err_word),
      .err_syndrome(rtl_err_syndrome)
  );

  dtm_gate_buffer_bank u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (wr_valid),
      .wr_row      (wr_row),
      .wr_cell     (wr_cell),
      .rd_valid    (rd_valid),
      .rd_row      (rd_row),
      .rd_port     (rd_port),
      .rd_tag      (rd_tag),
      .out_valid   (gate_out_valid),
      .out_port    (gate_out_port),
      .out_tag     (gate_out_tag),
      .out_cell    (gate_out_cell),
      .out_dbe     (gate_out_dbe),
      .err_valid   (gate_err_valid),
      .err_dbe     (gate_err_dbe),
      .err_row     (gate_err_row),
      .err_word    (gate_err_word),
      .err_syndrome(gate_err_syndrome)
  );

  // ---------------------------------------------------------------------------
  // Clock, reset and random traffic
  // ---------------------------------------------------------------------------
  // Only rows written at least ReadAfter cycles earlier are read, so both
  // arrays hold the same word and no unwritten row reaches the decoder.

  initial clk = 1'b0;
  always #938 clk = ~clk;

  int unsigned cycle;
  int unsigned seed;
  int unsigned errors;
  int unsigned reads;
  int unsigned written_at[Rows];
  bit          written   [Rows];

  function automatic dtm_pkg::cell_t random_cell();
    dtm_pkg::cell_t value;
    for (int unsigned bit_index = 0; bit_index < CellW; bit_index += 32) begin
      value[bit_index+:32] = $urandom;
    end
    return value;
  endfunction

  always @(negedge clk) begin
    logic            next_wr_valid;
    logic [RowW-1:0] next_wr_row;
    logic [RowW-1:0] next_rd_row;
    logic            next_rd_valid;

    next_wr_valid = (cycle > ResetCycle) && ($urandom_range(1) == 1);
    next_wr_row = RowW'($urandom_range(Rows - 1));
    next_rd_row = RowW'($urandom_range(Rows - 1));
    next_rd_valid = (cycle > ResetCycle) && written[next_rd_row] &&
        (cycle - written_at[next_rd_row] >= ReadAfter) &&
        !(next_wr_valid && next_wr_row == next_rd_row) && ($urandom_range(1) == 1);

    rst_n    <= (cycle >= ResetCycle);
    wr_valid <= next_wr_valid;
    wr_row   <= next_wr_row;
    wr_cell  <= random_cell();
    rd_valid <= next_rd_valid;
    rd_row   <= next_rd_row;
    rd_port  <= PortW'($urandom);
    rd_tag   <= TagW'($urandom);
    if (next_rd_valid) begin
      reads <= reads + 1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && wr_valid) begin
      written[wr_row]    <= 1'b1;
      written_at[wr_row] <= cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Comparison
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && cycle > ResetCycle + 1) begin
      if (gate_out_valid !== rtl_out_valid || gate_err_valid !== rtl_err_valid ||
          (rtl_out_valid && (gate_out_port !== rtl_out_port || gate_out_tag !== rtl_out_tag ||
                             gate_out_cell !== rtl_out_cell || gate_out_dbe !== rtl_out_dbe)) ||
          (rtl_err_valid && (gate_err_dbe !== rtl_err_dbe || gate_err_row !== rtl_err_row ||
                             gate_err_word !== rtl_err_word ||
                             gate_err_syndrome !== rtl_err_syndrome))) begin
        errors <= errors + 1;
        if (errors < 10) begin
          $display(
              "cycle %0d: out_valid rtl %b gate %b, err_valid rtl %b gate %b, tag rtl %h gate %h",
              cycle, rtl_out_valid, gate_out_valid, rtl_err_valid, gate_err_valid, rtl_out_tag,
              gate_out_tag);
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    foreach (written[row]) begin
      written[row] = 1'b0;
    end
    cycle  = 0;
    errors = 0;
    reads  = 0;
    rst_n  = 1'b0;
    wait (cycle == Cycles);
    if (reads < Cycles / 8) begin
      $display("TEST gate_buffer_bank FAIL (only %0d reads)", reads);
    end else if (errors != 0) begin
      $display("TEST gate_buffer_bank FAIL (%0d mismatches in %0d reads)", errors, reads);
    end else begin
      $display("TEST gate_buffer_bank PASS (%0d reads compared)", reads);
    end
    $finish;
  end

endmodule
