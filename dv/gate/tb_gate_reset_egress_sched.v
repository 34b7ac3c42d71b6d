// =============================================================================
// tb_gate_reset_egress_sched.v : egress scheduler netlists leave reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_egress_sched;

  localparam integer HalfPeriod = 938;
  localparam integer ResetTime = 10 * HalfPeriod;
  localparam integer IdleCycles = 32;
  localparam integer Ports = 4;
  localparam integer Classes = 8;
  localparam integer ClassW = 3;
  localparam integer LenW = 14;
  localparam integer CfgW = 4563;

  reg                        clk;
  reg                        rst_n;
  reg                        clock_on;
  wire    [       Ports-1:0] deq_valid;
  wire    [Ports*ClassW-1:0] deq_tc;
  wire    [       Ports-1:0] port_urgent;

  integer                    cycle;
  integer                    errors;

  // ---------------------------------------------------------------------------
  // Netlists with idle inputs
  // ---------------------------------------------------------------------------
  // The index selects the port's configuration fields, so each port has its
  // own netlist and all four are instantiated.

  `define EGRESS_SCHED_PORT(index)                                            \
  dtm_pnr_egress_sched_``index u_egress_sched_``index (                       \
      .clk        (clk),                                                      \
      .rst_n      (rst_n),                                                    \
      .q_ready    ({Classes{1'b0}}),                                          \
      .q_len      ({Classes * LenW{1'b0}}),                                   \
      .q_backlog  ({Classes{1'b0}}),                                          \
      .pause      ({Classes{1'b0}}),                                          \
      .egr_ready  (1'b0),                                                     \
      .deq_valid  (deq_valid[index]),                                         \
      .deq_tc     (deq_tc[ClassW*index+:ClassW]),                             \
      .port_urgent(port_urgent[index]),                                       \
      .cfg_commit (1'b0),                                                     \
      .cfg        ({CfgW{1'b0}})                                              \
  );

  `EGRESS_SCHED_PORT(0)
  `EGRESS_SCHED_PORT(1)
  `EGRESS_SCHED_PORT(2)
  `EGRESS_SCHED_PORT(3)

  `undef EGRESS_SCHED_PORT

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

      // Dequeue valids and the urgency flags
      if ((^deq_valid === 1'bx) || (^port_urgent === 1'bx)) begin
        errors = errors + 1;
        $display("cycle %0d after reset: deq_valid=%b port_urgent=%b", cycle, deq_valid,
                 port_urgent);
      end
    end

    if (errors == 0) begin
      $display("TEST gate_reset_egress_sched PASS");
    end else begin
      $display("TEST gate_reset_egress_sched FAIL (%0d cycles with unknown outputs)", errors);
    end
    $finish;
  end

endmodule
