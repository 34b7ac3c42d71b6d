// =============================================================================
// dtm_fifo.sv : synchronous first-word-fall-through FIFO in flops
// =============================================================================

module dtm_fifo #(
    parameter  type         T           = logic,
    parameter  int unsigned DEPTH       = 4,
    parameter  bit          EARLY_WRITE = 1'b0,
    localparam int unsigned PtrW        = (DEPTH <= 2) ? 1 : $clog2(DEPTH),
    localparam int unsigned CountW      = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push,
    input  T                  push_data,
    input  logic              pop,
    output T                  head,
    output logic              empty,
    output logic              full,
    output logic [CountW-1:0] count
);

  T                store  [DEPTH];
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;

  // ---------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------

  function automatic logic [PtrW-1:0] ptr_inc(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= ptr_inc(wr_ptr);
      end
      if (pop) begin
        rd_ptr <= ptr_inc(rd_ptr);
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  // With EARLY_WRITE the free slot at the write pointer takes push_data in
  // every cycle, so a late push moves only the pointer and the count. A push
  // into a full FIFO is then not allowed, also with a pop.
  always_ff @(posedge clk) begin
    if (EARLY_WRITE ? !full : push) begin
      store[wr_ptr] <= push_data;
    end
  end

  assign head  = store[rd_ptr];
  assign empty = (count == '0);
  assign full  = (count == CountW'(DEPTH));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop)
  else $error("push into full FIFO");
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("pop from empty FIFO");

  if (EARLY_WRITE) begin : g_early_write_checks
    a_early_write_room :
    assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
    else $error("push into full FIFO with early write");
  end
`endif

endmodule
