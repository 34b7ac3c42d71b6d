// =============================================================================
// gate_reset.vh : clock, reset and idle cycles of reset testbenches
// =============================================================================
// Included at the top of a testbench module that declares the string Test
// before it and a task check_outputs after it. The task counts a cycle with
// unknown outputs in errors.

localparam integer HalfPeriod = 938;
localparam integer ResetTime = 10 * HalfPeriod;
localparam integer IdleCycles = 32;

// -----------------------------------------------------------------------------
// Reduced build
// -----------------------------------------------------------------------------
// Port widths come from gate_ports.vh, written from the netlist. A field is
// read from an array port at the port width over its count, and the wire is
// declared as count times that width, so a count that does not divide the
// port fails the port width check of the compile.

localparam integer Ports   = 4;
localparam integer Banks   = 4;
localparam integer Classes = 8;

reg     clk;
reg     rst_n;
reg     clock_on;
integer cycle;
integer errors;

// -----------------------------------------------------------------------------
// Clock and reset
// -----------------------------------------------------------------------------
// Every flop and macro word starts at X. The reset is pulsed with the clock
// stopped, so only the asynchronous reset can clear the state that is
// checked, and the clock starts after the release.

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
    check_outputs;
  end

  if (errors == 0) begin
    $display("TEST %0s PASS", Test);
  end else begin
    $display("TEST %0s FAIL (%0d cycles with unknown outputs)", Test, errors);
  end
  $finish;
end
