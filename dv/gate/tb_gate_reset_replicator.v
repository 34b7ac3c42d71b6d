// =============================================================================
// tb_gate_reset_replicator.v : replicator netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_replicator;

  localparam integer HalfPeriod = 938;
  localparam integer ResetTime = 10 * HalfPeriod;
  localparam integer IdleCycles = 32;
  localparam integer Ports = 4;
  localparam integer HdrW = 37;
  localparam integer AdmReqW = 36;
  localparam integer EnqReqW = 46;
  localparam integer GtReqW = 13;
  localparam integer CfgW = 4563;

  reg                         clk;
  reg                         rst_n;
  reg                         clock_on;
  wire    [        Ports-1:0] adm_req_valid;
  wire    [Ports*AdmReqW-1:0] adm_req;
  wire    [        Ports-1:0] enq_ready;
  wire    [        Ports-1:0] stream_valid;
  wire    [Ports*EnqReqW-1:0] stream_head;
  wire                        gt_rsp_valid;
  wire    [        Ports-1:0] gt_rsp;

  integer                     cycle;
  integer                     errors;

  // ---------------------------------------------------------------------------
  // Netlist with idle inputs
  // ---------------------------------------------------------------------------

  dtm_pnr_replicator u_replicator (
      .clk          (clk),
      .rst_n        (rst_n),
      .hdr_valid    ({Ports{1'b0}}),
      .hdr          ({Ports * HdrW{1'b0}}),
      .adm_req_valid(adm_req_valid),
      .adm_req      (adm_req),
      .enq_valid    ({Ports{1'b0}}),
      .enq_req      ({Ports * EnqReqW{1'b0}}),
      .enq_ready    (enq_ready),
      .stream_valid (stream_valid),
      .stream_head  (stream_head),
      .stream_ack   ({Ports * Ports{1'b0}}),
      .gt_req_valid (1'b0),
      .gt_req       ({GtReqW{1'b0}}),
      .gt_rsp_valid (gt_rsp_valid),
      .gt_rsp       (gt_rsp),
      .cfg          ({CfgW{1'b0}})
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

      // Valids and the enqueue ready
      if ((^adm_req_valid === 1'bx) || (^enq_ready === 1'bx) || (^stream_valid === 1'bx) ||
          (gt_rsp_valid !== 1'b0 && gt_rsp_valid !== 1'b1)) begin
        errors = errors + 1;
        $display(
            "cycle %0d after reset: adm_req_valid=%b enq_ready=%b stream_valid=%b gt_rsp_valid=%b",
            cycle, adm_req_valid, enq_ready, stream_valid, gt_rsp_valid);
      end
    end

    if (errors == 0) begin
      $display("TEST gate_reset_replicator PASS");
    end else begin
      $display("TEST gate_reset_replicator FAIL (%0d cycles with unknown outputs)", errors);
    end
    $finish;
  end

endmodule
