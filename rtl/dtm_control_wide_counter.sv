// =============================================================================
// dtm_control_wide_counter.sv : 64-bit event counter in two halves
// =============================================================================

module dtm_control_wide_counter #(
    parameter int unsigned IncW = 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic [IncW-1:0] inc,
    output logic [    31:0] low,
    output logic [    31:0] high,
    output logic            carry
);

  logic [32:0] low_sum;

  if (IncW > 32) begin : g_width_check
    $error("IncW %0d exceeds the low half", IncW);
  end

  // The carry out of the low half reaches the high half one cycle later, so
  // each half is one 32-bit carry chain. The value is {high + carry, low}.
  assign low_sum = {1'b0, low} + 33'(inc);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low   <= '0;
      high  <= '0;
      carry <= 1'b0;
    end else begin
      low   <= low_sum[31:0];
      carry <= low_sum[32];
      high  <= high + 32'(carry);
    end
  end

`ifndef SYNTHESIS
  a_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) !(carry && high == '1))
  else $error("64-bit counter wrapped");
`endif

endmodule
