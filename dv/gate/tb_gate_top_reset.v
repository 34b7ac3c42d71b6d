// =============================================================================
// tb_gate_top_reset.v : reduced-build netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_top_reset;

  `include "gate_ports.vh"

  localparam integer HalfPeriod = 938;
  localparam integer ResetTime = 10 * HalfPeriod;
  localparam integer IdleCycles = 64;
  localparam integer ReadTimeout = 64;
  localparam integer AddrW = SAxilAraddrWidth;
  localparam integer DataW = SAxilRdataWidth;

  localparam [AddrW-1:0] RegId = 16'h0000;
  localparam [AddrW-1:0] RegIntStatus = 16'h000C;
  localparam [AddrW-1:0] RegFreeCells = 16'h0014;
  localparam [DataW-1:0] BlockId = 32'h44544D02;

  reg                         clk;
  reg                         rst_n;
  reg                         clock_on;

  wire [SAxisTreadyWidth-1:0] s_axis_tready;
  wire [MAxisTvalidWidth-1:0] m_axis_tvalid;
  wire [ MAxisTdataWidth-1:0] m_axis_tdata;
  wire [ MAxisTkeepWidth-1:0] m_axis_tkeep;
  wire [ MAxisTlastWidth-1:0] m_axis_tlast;
  wire [ MAxisTuserWidth-1:0] m_axis_tuser;
  wire [     XoffTxWidth-1:0] xoff_tx;
  wire                        s_axil_awready;
  wire                        s_axil_wready;
  wire                        s_axil_bvalid;
  wire [ SAxilBrespWidth-1:0] s_axil_bresp;
  wire                        s_axil_arready;
  wire                        s_axil_rvalid;
  wire [           DataW-1:0] s_axil_rdata;
  wire [ SAxilRrespWidth-1:0] s_axil_rresp;
  wire                        irq;

  reg                         arvalid;
  reg  [           AddrW-1:0] araddr;
  reg                         rready;

  integer                     cycle;
  integer                     wait_cycles;
  integer                     errors;
  reg  [           DataW-1:0] rdata;

  // ---------------------------------------------------------------------------
  // Netlist with idle traffic inputs
  // ---------------------------------------------------------------------------

  dtm_top_reduced u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid ({SAxisTvalidWidth{1'b0}}),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  ({SAxisTdataWidth{1'b0}}),
      .s_axis_tkeep  ({SAxisTkeepWidth{1'b0}}),
      .s_axis_tlast  ({SAxisTlastWidth{1'b0}}),
      .s_axis_tuser  ({SAxisTuserWidth{1'b0}}),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready ({MAxisTreadyWidth{1'b1}}),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .pause_rx      ({PauseRxWidth{1'b0}}),
      .xoff_tx       (xoff_tx),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr ({AddrW{1'b0}}),
      .s_axil_awprot ({SAxilAwprotWidth{1'b0}}),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  ({DataW{1'b0}}),
      .s_axil_wstrb  ({SAxilWstrbWidth{1'b0}}),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (araddr),
      .s_axil_arprot ({SAxilArprotWidth{1'b0}}),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------

  task check_known;
    input [8*16-1:0] phase;
    begin
      if (^{s_axis_tready, m_axis_tvalid, xoff_tx, s_axil_awready, s_axil_wready,
            s_axil_arready, s_axil_bvalid, s_axil_rvalid, irq} === 1'bx) begin
        errors = errors + 1;
        $display("%0s cycle %0d: s_axis_tready=%b m_axis_tvalid=%b xoff_tx=%b", phase, cycle,
                 s_axis_tready, m_axis_tvalid, xoff_tx);
        $display("%0s cycle %0d: awready=%b wready=%b arready=%b bvalid=%b rvalid=%b irq=%b",
                 phase, cycle, s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid,
                 s_axil_rvalid, irq);
      end
    end
  endtask

  // One AXI4-Lite read, with every control output checked while it waits
  task read_reg;
    input [AddrW-1:0] addr;
    output [DataW-1:0] value;
    begin
      @(negedge clk);
      arvalid = 1'b1;
      araddr  = addr;
      rready  = 1'b1;
      wait_cycles = 0;
      @(posedge clk);
      while (s_axil_arready !== 1'b1 && wait_cycles < ReadTimeout) begin
        wait_cycles = wait_cycles + 1;
        @(posedge clk);
      end
      @(negedge clk);
      arvalid = 1'b0;
      while (s_axil_rvalid !== 1'b1 && wait_cycles < ReadTimeout) begin
        check_known("read");
        wait_cycles = wait_cycles + 1;
        @(negedge clk);
      end
      value = s_axil_rdata;
      if (wait_cycles >= ReadTimeout) begin
        errors = errors + 1;
        $display("read of %h: no response in %0d cycles", addr, ReadTimeout);
      end else if (s_axil_rresp !== 2'b00 || ^value === 1'bx) begin
        errors = errors + 1;
        $display("read of %h: rresp=%b rdata=%h", addr, s_axil_rresp, value);
      end
      @(posedge clk);
      #1 rready = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  // Every flop and macro word starts at X. The reset is pulsed with the clock
  // stopped, so only the asynchronous resets clear the control state, and the
  // clock starts after the release.

  initial begin
    clk      = 1'b0;
    clock_on = 1'b0;
    wait (clock_on);
    forever #HalfPeriod clk = ~clk;
  end

  initial begin
    rst_n   = 1'b0;
    arvalid = 1'b0;
    araddr  = {AddrW{1'b0}};
    rready  = 1'b0;
    errors  = 0;
    cycle   = 0;
    #ResetTime check_known("reset");
    rst_n = 1'b1;
    #HalfPeriod clock_on = 1'b1;

    // Idle cycles
    for (cycle = 0; cycle < IdleCycles; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("idle");
    end

    // Status registers
    read_reg(RegId, rdata);
    if (rdata !== BlockId) begin
      errors = errors + 1;
      $display("ID read %h, expected %h", rdata, BlockId);
    end
    read_reg(RegIntStatus, rdata);
    read_reg(RegFreeCells, rdata);
    for (cycle = 0; cycle < 8; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("after reads");
    end

    if (errors == 0) begin
      $display("TEST gate_top_reset PASS");
    end else begin
      $display("TEST gate_top_reset FAIL (%0d unknown or wrong samples)", errors);
    end
    $finish;
  end

endmodule
