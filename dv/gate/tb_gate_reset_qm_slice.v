// =============================================================================
// tb_gate_reset_qm_slice.v : queue-manager slice netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_qm_slice;

  localparam integer HalfPeriod = 938;
  localparam integer ResetTime = 10 * HalfPeriod;
  localparam integer IdleCycles = 32;
  localparam integer Ports = 4;
  localparam integer Classes = 8;
  localparam integer ClassW = 3;
  localparam integer LenW = 14;
  localparam integer EnqReqW = 46;
  localparam integer DescW = 42;

  reg                          clk;
  reg                          rst_n;
  reg                          clock_on;
  wire    [       2*Ports-1:0] stream_ack;
  wire    [     2*Classes-1:0] q_ready;
  wire    [2*Classes*LenW-1:0] q_len;
  wire    [     2*Classes-1:0] q_backlog;
  wire    [               1:0] deq_desc_valid;
  wire    [       2*DescW-1:0] deq_desc;

  integer                      cycle;
  integer                      errors;

  // ---------------------------------------------------------------------------
  // Netlist of slice 0 with idle inputs
  // ---------------------------------------------------------------------------
  // Only slice 0 is instantiated. The two slice netlists are the same size,
  // and both together would take Icarus past the 3 GB that one run may use
  // here.

  dtm_pnr_qm_slice_0 u_qm_slice_0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .stream_valid  ({Ports{1'b0}}),
      .stream_head   ({Ports * EnqReqW{1'b0}}),
      .stream_ack    (stream_ack),
      .q_ready       (q_ready),
      .q_len         (q_len),
      .q_backlog     (q_backlog),
      .deq_valid     (2'b00),
      .deq_tc        ({2 * ClassW{1'b0}}),
      .deq_desc_valid(deq_desc_valid),
      .deq_desc      (deq_desc)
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

      // Stream acknowledges, queue flags and descriptor valids
      if ((^stream_ack === 1'bx) || (^q_ready === 1'bx) || (^q_backlog === 1'bx) ||
          (^deq_desc_valid === 1'bx)) begin
        errors = errors + 1;
        $display("cycle %0d after reset: stream_ack=%b q_ready=%b q_backlog=%b deq_desc_valid=%b",
                 cycle, stream_ack, q_ready, q_backlog, deq_desc_valid);
      end
    end

    if (errors == 0) begin
      $display("TEST gate_reset_qm_slice PASS");
    end else begin
      $display("TEST gate_reset_qm_slice FAIL (%0d cycles with unknown outputs)", errors);
    end
    $finish;
  end

endmodule
