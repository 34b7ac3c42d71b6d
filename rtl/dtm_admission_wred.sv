// =============================================================================
// dtm_admission_wred.sv : queue depth averages and WRED probabilities
// =============================================================================

module dtm_admission_wred #(
    parameter  dtm_pkg::cfg_t CFG        = dtm_pkg::FULL_CFG,
    localparam int unsigned   Queues     = dtm_pkg::queues(CFG),
    localparam int unsigned   Classes    = dtm_pkg::CLASSES,
    localparam int unsigned   WredW      = dtm_pkg::WRED_W,
    localparam int unsigned   CellCountW = dtm_pkg::cell_count_w(CFG)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                [CellCountW-1:0] queue_cells[Queues],
    input  logic [Classes-1:0][     WredW-1:0] wred_min,
    input  logic [Classes-1:0][     WredW-1:0] wred_max,
    input  logic [Classes-1:0][     WredW-1:0] wred_slope,
    input  logic                [           3:0] wred_weight,
    output logic                                 wred_drop  [Queues],
    output logic                                 wred_random[Queues],
    output logic                [     WredW-1:0] wred_prob  [Queues]
);

  localparam int unsigned FracW = 8;
  localparam int unsigned AvgW = CellCountW + FracW;
  localparam int unsigned QueueW = dtm_pkg::queue_w(CFG);
  localparam int unsigned CmpW = ((CellCountW > WredW) ? CellCountW : WredW) + 1;
  localparam int unsigned HalfW = WredW / 2;

  typedef logic [AvgW-1:0] avg_t;

  // ===========================================================================
  // Averaging sweep
  // ===========================================================================
  // One queue per cycle: sample and old average, then the shifted difference,
  // then the write-back. Consecutive stages hold different queues, so no
  // bypass is needed.

  avg_t                    avg               [Queues];
  logic [      QueueW-1:0] sweep_index;
  logic [      QueueW-1:0] sample_index;
  logic [  CellCountW-1:0] sample_cells;
  avg_t                    sample_avg;
  logic [      QueueW-1:0] step_index;
  avg_t                    step_avg;
  logic signed [AvgW+1:0]  step_delta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index  <= '0;
      sample_index <= QueueW'(Queues - 1);
      sample_cells <= '0;
      sample_avg   <= '0;
      step_index   <= QueueW'(Queues - 2);
      step_avg     <= '0;
      step_delta   <= '0;
      for (int index = 0; index < Queues; index++) begin
        avg[index] <= '0;
      end
    end else begin
      sweep_index  <= sweep_index + 1'b1;

      sample_index <= sweep_index;
      sample_cells <= queue_cells[sweep_index];
      sample_avg   <= avg[sweep_index];

      step_index   <= sample_index;
      step_avg     <= sample_avg;
      step_delta   <= ($signed({2'b00, sample_cells, FracW'(0)}) -
                       $signed({2'b00, sample_avg})) >>> wred_weight;

      avg[step_index] <= avg_t'($signed({2'b00, step_avg}) + step_delta);
    end
  end

  // ===========================================================================
  // Probability per queue
  // ===========================================================================
  // Stage 1 compares the integer part of the average with the thresholds of
  // its class, stage 2 multiplies the excess by the slope. When both operands
  // are 8 bits or more the product saturates anyway, so one 8 x 16 multiply per
  // queue suffices.

  logic                        drop_q  [Queues];
  logic                        random_q[Queues];
  logic           [ WredW-1:0] excess_q[Queues];
  logic [Classes-1:0][WredW-1:0] slope_q;

  always_ff @(posedge clk or negedge rst_n) begin
    logic [CmpW-1:0] level;
    int unsigned     tc;

    if (!rst_n) begin
      for (int index = 0; index < Queues; index++) begin
        drop_q[index]      <= 1'b0;
        random_q[index]    <= 1'b0;
        excess_q[index]    <= '0;
        wred_drop[index]   <= 1'b0;
        wred_random[index] <= 1'b0;
        wred_prob[index]   <= '0;
      end
      slope_q <= '0;
    end else begin
      slope_q <= wred_slope;

      for (int index = 0; index < Queues; index++) begin
        tc    = index % Classes;
        level = CmpW'(avg[index][AvgW-1:FracW]);
        drop_q[index]   <= wred_max[tc] != '0 && level >= CmpW'(wred_max[tc]);
        random_q[index] <= wred_max[tc] != '0 && level >= CmpW'(wred_min[tc]) &&
            level < CmpW'(wred_max[tc]);
        excess_q[index] <= WredW'(level - CmpW'(wred_min[tc]));
      end

      for (int index = 0; index < Queues; index++) begin
        wred_drop[index]   <= drop_q[index];
        wred_random[index] <= random_q[index];
        wred_prob[index]   <= scaled(excess_q[index], slope_q[index%Classes]);
      end
    end
  end

  function automatic logic [WredW-1:0] scaled(logic [WredW-1:0] excess, logic [WredW-1:0] slope);
    logic [     HalfW-1:0] narrow;
    logic [     WredW-1:0] wide;
    logic [WredW+HalfW-1:0] product;
    if (excess[WredW-1:HalfW] != '0 && slope[WredW-1:HalfW] != '0) begin
      return '1;
    end
    if (excess[WredW-1:HalfW] == '0) begin
      narrow = excess[HalfW-1:0];
      wide   = slope;
    end else begin
      narrow = slope[HalfW-1:0];
      wide   = excess;
    end
    product = narrow * wide;
    return (product[WredW+HalfW-1:WredW] != '0) ? '1 : product[WredW-1:0];
  endfunction

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_avg_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_avg <= avg_t'(dtm_pkg::total_cells(CFG)) << FracW)
  else $error("average depth above the buffer size");

  a_sweep_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_index == sweep_index - 1'b1 && step_index == sweep_index - QueueW'(2))
  else $error("sweep stages out of step");
`endif

endmodule
