// =============================================================================
// dtm_reset_sync.sv : reset synchronizer, async assert, sync release
// =============================================================================

module dtm_reset_sync #(
    parameter int unsigned STAGES = 2,
    parameter int unsigned COPIES = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              rst_sync_n,
    output logic [COPIES-1:0] rst_copy_n
);

  logic [STAGES-1:0] chain;
  logic              last_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= '0;
    end else begin
      chain <= STAGES'({chain, 1'b1});
    end
  end

  assign rst_sync_n = chain[STAGES-1];

  // ---------------------------------------------------------------------------
  // Final-stage copies
  // ---------------------------------------------------------------------------
  // Each copy is a flop of the last stage with its own small load, so logic
  // that gates on reset can take a copy instead of the buffered reset tree.

  if (STAGES > 1) begin : g_last_in
    assign last_in = chain[STAGES-2];
  end else begin : g_last_in_one
    assign last_in = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_copy_n <= '0;
    end else begin
      rst_copy_n <= {COPIES{last_in}};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) rst_copy_n == {COPIES{rst_sync_n}})
  else $error("reset copy differs from the synchronized reset");
`endif

endmodule
