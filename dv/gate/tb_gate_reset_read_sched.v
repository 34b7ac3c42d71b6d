// =============================================================================
// tb_gate_reset_read_sched.v : read scheduler netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_read_sched;

  localparam integer HalfPeriod = 938;
  localparam integer ResetTime = 10 * HalfPeriod;
  localparam integer IdleCycles = 32;
  localparam integer Ports = 4;
  localparam integer Banks = 4;
  localparam integer RdReqW = 25;
  localparam integer BankRdW = 26;
  localparam integer ReleaseW = 13;

  reg                          clk;
  reg                          rst_n;
  reg                          clock_on;
  wire    [       2*Ports-1:0] rd_gnt;
  wire    [         Banks-1:0] wk_gnt;
  wire    [ Banks*BankRdW-1:0] bank_rd;
  wire    [Banks*ReleaseW-1:0] release_cell;

  integer                      cycle;
  integer                      bank;
  integer                      errors;
  reg                          unknown;

  // ---------------------------------------------------------------------------
  // Netlist with idle inputs
  // ---------------------------------------------------------------------------

  dtm_pnr_read_sched u_read_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_req_valid({2 * Ports{1'b0}}),
      .rd_req      ({2 * Ports * RdReqW{1'b0}}),
      .rd_gnt      (rd_gnt),
      .wk_req_valid({Banks{1'b0}}),
      .wk_req      ({Banks * RdReqW{1'b0}}),
      .wk_gnt      (wk_gnt),
      .bank_rd     (bank_rd),
      .release_cell(release_cell)
  );

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  // Every flop starts at X. The reset is pulsed with the clock stopped, so
  // only the asynchronous reset can clear the state that is checked, and the
  // clock starts after the release.

  initial begin
    clk      = 1'b0;
    clock_on = 1'b0;
    wait (clock_on);
    forever #HalfPeriod clk = ~clk;
  end

  initial begin
    rst_n  = 1'b0;
    errors = 0;
    #ResetTime rst_n = 1'b1;
    #HalfPeriod clock_on = 1'b1;

    for (cycle = 0; cycle < IdleCycles; cycle = cycle + 1) begin
      if (cycle > 0) begin
        @(negedge clk);
      end

      // Grants and the valid bit of every bank read and release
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

    if (errors == 0) begin
      $display("TEST gate_reset_read_sched PASS");
    end else begin
      $display("TEST gate_reset_read_sched FAIL (%0d cycles with unknown outputs)", errors);
    end
    $finish;
  end

endmodule
