// =============================================================================
// dtm_reset_sync.sv : reset synchronizer, async assert, sync release
// =============================================================================

module dtm_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= '0;
    end else begin
      chain <= STAGES'({chain, 1'b1});
    end
  end

  assign rst_sync_n = chain[STAGES-1];

endmodule
