// =============================================================================
// dtm_rr_arb.sv : round-robin arbiter with one-hot grant
// =============================================================================

module dtm_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N <= 2) ? 1 : $clog2(N)
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic [   N-1:0] req,
    input  logic            advance,
    output logic [   N-1:0] grant,
    output logic [IdxW-1:0] grant_idx,
    output logic            grant_valid
);

  // Priority pointer: the requester at or after next_ptr wins
  logic [N-1:0] mask;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;
  logic [IdxW-1:0] next_ptr;

  // ---------------------------------------------------------------------------
  // Two fixed-priority pickers, masked and plain
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int i = 0; i < N; i++) begin
      mask[i] = (IdxW'(i) >= next_ptr);
    end
  end

  assign masked_req   = req & mask;
  assign masked_grant = masked_req & ~(masked_req - 1'b1);
  assign plain_grant  = req & ~(req - 1'b1);
  assign grant        = (masked_req != '0) ? masked_grant : plain_grant;
  assign grant_valid  = (req != '0);

  always_comb begin
    grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_idx = IdxW'(i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pointer update
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_ptr <= '0;
    end else if (advance && grant_valid) begin
      next_ptr <= (grant_idx == IdxW'(N - 1)) ? '0 : grant_idx + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("grant not one-hot");
  a_grant_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("grant without request");
`endif

endmodule
