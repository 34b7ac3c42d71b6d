// =============================================================================
// dtm_qm_prefetch.sv : next descriptors of one queue in flops
// =============================================================================

module dtm_qm_prefetch #(
    parameter  type         desc_t = logic,
    parameter  int unsigned DEPTH  = 3,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  desc_t              push_desc,
    input  logic               pop,
    output logic               head_valid,
    output desc_t              head_desc,
    output logic  [CountW-1:0] count
);

  logic  [DEPTH-1:0] entry_valid;
  desc_t             entry_desc  [DEPTH];
  logic  [DEPTH-1:0] next_valid;
  desc_t             next_desc   [DEPTH];
  logic              placed;

  // ---------------------------------------------------------------------------
  // Shift on pop, fill the first empty entry on push
  // ---------------------------------------------------------------------------

  always_comb begin
    next_valid = entry_valid;
    next_desc  = entry_desc;
    if (pop) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        next_valid[i] = entry_valid[i+1];
        next_desc[i]  = entry_desc[i+1];
      end
      next_valid[DEPTH-1] = 1'b0;
    end
    placed = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (push && !placed && !next_valid[i]) begin
        next_valid[i] = 1'b1;
        next_desc[i]  = push_desc;
        placed        = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      entry_valid <= next_valid;
    end
  end

  always_ff @(posedge clk) begin
    entry_desc <= next_desc;
  end

  assign head_valid = entry_valid[0];
  assign head_desc  = entry_desc[0];

  always_comb begin
    count = '0;
    for (int i = 0; i < DEPTH; i++) begin
      count += CountW'(entry_valid[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> entry_valid[0])
  else $error("pop from empty prefetch");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !entry_valid[DEPTH-1] || pop)
  else $error("push into full prefetch");

  a_packed :
  assert property (@(posedge clk) disable iff (!rst_n) ((entry_valid + 1'b1) & entry_valid) == '0)
  else $error("prefetch entries not contiguous");
`endif

endmodule
