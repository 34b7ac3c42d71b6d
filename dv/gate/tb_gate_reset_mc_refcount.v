// =============================================================================
// tb_gate_reset_mc_refcount.v : reference-count netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_mc_refcount;

  localparam integer HalfPeriod = 938;
  localparam integer ResetTime = 10 * HalfPeriod;
  localparam integer IdleCycles = 32;
  localparam integer Ports = 4;
  localparam integer Banks = 4;
  localparam integer BankWrW = 17;
  localparam integer WalkJobW = 22;

  reg                          clk;
  reg                          rst_n;
  reg                          clock_on;
  wire    [         Ports-1:0] mc_done_ready;
  wire    [         Banks-1:0] rel_valid;
  wire    [Banks*WalkJobW-1:0] rel_job;

  integer                      cycle;
  integer                      errors;

  // ---------------------------------------------------------------------------
  // Netlist with idle inputs
  // ---------------------------------------------------------------------------

  dtm_pnr_mc_refcount u_mc_refcount (
      .clk          (clk),
      .rst_n        (rst_n),
      .bank_wr      ({Banks * BankWrW{1'b0}}),
      .mc_done_valid({Ports{1'b0}}),
      .mc_done      ({Ports * WalkJobW{1'b0}}),
      .mc_done_ready(mc_done_ready),
      .rel_valid    (rel_valid),
      .rel_job      (rel_job),
      .rel_ready    ({Banks{1'b0}})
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

      // Release valids and the done ready
      if ((^mc_done_ready === 1'bx) || (^rel_valid === 1'bx)) begin
        errors = errors + 1;
        $display("cycle %0d after reset: mc_done_ready=%b rel_valid=%b", cycle, mc_done_ready,
                 rel_valid);
      end
    end

    if (errors == 0) begin
      $display("TEST gate_reset_mc_refcount PASS");
    end else begin
      $display("TEST gate_reset_mc_refcount FAIL (%0d cycles with unknown outputs)", errors);
    end
    $finish;
  end

endmodule
