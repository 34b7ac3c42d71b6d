// =============================================================================
// tb_gate_reset_link_memory.v : link memory netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_link_memory;

  localparam integer HalfPeriod = 938;
  localparam integer ResetTime = 10 * HalfPeriod;
  localparam integer IdleCycles = 32;
  localparam integer Ports = 4;
  localparam integer Banks = 4;
  localparam integer LinkWrW = 19;
  localparam integer BankWrW = 17;
  localparam integer BankRdW = 26;
  localparam integer PtrRetW = 17;
  localparam integer WalkJobW = 22;
  localparam integer RdReqW = 25;

  reg                         clk;
  reg                         rst_n;
  reg                         clock_on;
  wire    [Ports*PtrRetW-1:0] ptr_ret;
  wire    [        Ports-1:0] walk_ready;
  wire    [        Banks-1:0] rel_ready;
  wire    [        Banks-1:0] wk_req_valid;
  wire    [ Banks*RdReqW-1:0] wk_req;
  wire    [        Banks-1:0] wk_free_valid;
  wire    [ Banks*RdReqW-1:0] wk_free;
  wire    [        Ports-1:0] ptr_ret_valid;

  integer                     cycle;
  integer                     errors;
  genvar port;

  // ---------------------------------------------------------------------------
  // Netlist with idle inputs
  // ---------------------------------------------------------------------------

  dtm_pnr_link_memory u_link_memory (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_wr      ({Banks * LinkWrW{1'b0}}),
      .bank_wr      ({Banks * BankWrW{1'b0}}),
      .bank_rd      ({Banks * BankRdW{1'b0}}),
      .ptr_ret      (ptr_ret),
      .walk_valid   ({Ports{1'b0}}),
      .walk_job     ({Ports * WalkJobW{1'b0}}),
      .walk_ready   (walk_ready),
      .rel_valid    ({Banks{1'b0}}),
      .rel_job      ({Banks * WalkJobW{1'b0}}),
      .rel_ready    (rel_ready),
      .wk_req_valid (wk_req_valid),
      .wk_req       (wk_req),
      .wk_gnt       ({Banks{1'b0}}),
      .wk_free_valid(wk_free_valid),
      .wk_free      (wk_free)
  );

  generate
    for (port = 0; port < Ports; port = port + 1) begin : g_valid
      assign ptr_ret_valid[port] = ptr_ret[port*PtrRetW+PtrRetW-1];
    end
  endgenerate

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

      // Pointer returns, walker valids and the two readies
      if ((^ptr_ret_valid === 1'bx) || (^walk_ready === 1'bx) || (^rel_ready === 1'bx) ||
          (^wk_req_valid === 1'bx) || (^wk_free_valid === 1'bx)) begin
        errors = errors + 1;
        $display("cycle %0d after reset: ptr_ret_valid=%b walk_ready=%b rel_ready=%b", cycle,
                 ptr_ret_valid, walk_ready, rel_ready);
        $display("  wk_req_valid=%b wk_free_valid=%b", wk_req_valid, wk_free_valid);
      end
    end

    if (errors == 0) begin
      $display("TEST gate_reset_link_memory PASS");
    end else begin
      $display("TEST gate_reset_link_memory FAIL (%0d cycles with unknown outputs)", errors);
    end
    $finish;
  end

endmodule
