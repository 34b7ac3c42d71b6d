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
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [CellCountW-1:0]            queue_cells[Queues],
    input  logic [   Classes-1:0][WredW-1:0] wred_min,
    input  logic [   Classes-1:0][WredW-1:0] wred_max,
    input  logic [   Classes-1:0][WredW-1:0] wred_slope,
    input  logic [           3:0]            wred_weight,
    output logic                             wred_drop  [Queues],
    output logic                             wred_random[Queues],
    output logic [     WredW-1:0]            wred_prob  [Queues]
);

  localparam int unsigned FracW = 8;
  localparam int unsigned AvgW = CellCountW + FracW;
  localparam int unsigned QueueW = dtm_pkg::queue_w(CFG);
  localparam int unsigned CmpW = ((CellCountW > WredW) ? CellCountW : WredW) + 1;
  localparam int unsigned HalfW = WredW / 2;
  localparam int unsigned ClassW = dtm_pkg::CLASS_W;

  typedef logic [AvgW-1:0] avg_t;

  // ===========================================================================
  // Averaging sweep
  // ===========================================================================
  // One queue per cycle: sample and old average, then the shifted difference,
  // then the write-back. Consecutive stages hold different queues, so no
  // bypass is needed.

  avg_t                         avg          [Queues];
  logic        [    QueueW-1:0] sweep_index;
  logic        [    QueueW-1:0] sample_index;
  logic        [CellCountW-1:0] sample_cells;
  avg_t                         sample_avg;
  logic        [    QueueW-1:0] step_index;
  avg_t                         step_avg;
  logic signed [      AvgW+1:0] step_delta;
  avg_t                         step_new;

  assign step_new = avg_t'($signed({2'b00, step_avg}) + step_delta);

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
      sweep_index <= sweep_index + 1'b1;

      sample_index <= sweep_index;
      sample_cells <= queue_cells[sweep_index];
      sample_avg <= avg[sweep_index];

      step_index <= sample_index;
      step_avg <= sample_avg;
      step_delta <= ($signed(
          {2'b00, sample_cells, FracW'(0)}
      ) - $signed(
          {2'b00, sample_avg}
      )) >>> wred_weight;

      avg[step_index] <= step_new;
    end
  end

  // ===========================================================================
  // Thresholds per queue
  // ===========================================================================
  // The band and drop flags follow the registers within two cycles for every
  // queue, as the other admission registers do.

  logic drop_q  [Queues];
  logic random_q[Queues];

  always_ff @(posedge clk or negedge rst_n) begin
    logic        [CmpW-1:0] level;
    int unsigned            tc;

    if (!rst_n) begin
      for (int index = 0; index < Queues; index++) begin
        drop_q[index]      <= 1'b0;
        random_q[index]    <= 1'b0;
        wred_drop[index]   <= 1'b0;
        wred_random[index] <= 1'b0;
      end
    end else begin
      for (int index = 0; index < Queues; index++) begin
        tc    = index % Classes;
        level = CmpW'(avg[index][AvgW-1:FracW]);
        drop_q[index] <= wred_max[tc] != '0 && level >= CmpW'(wred_max[tc]);
        random_q[index] <= wred_max[tc] != '0 && level >= CmpW'(wred_min[tc]) &&
            level < CmpW'(wred_max[tc]);
      end

      for (int index = 0; index < Queues; index++) begin
        wred_drop[index]   <= drop_q[index];
        wred_random[index] <= random_q[index];
      end
    end
  end

  // ===========================================================================
  // Probability in the sweep
  // ===========================================================================
  // The new average of the write-back stage is carried two more stages: the
  // excess over WRED_MIN of its class, then one multiply by the slope, whose
  // result is kept per queue. The probability thus trails its average by the
  // same two cycles as the flags. When both operands are 8 bits or more the
  // product saturates anyway, so an 8 x 16 multiply suffices. An average
  // below WRED_MIN gives probability zero, so a lowered WRED_MIN cannot
  // raise a queue's probability before its next visit.

  logic [    QueueW-1:0] level_index;
  logic [CellCountW-1:0] level_cells;
  logic [    QueueW-1:0] over_min_index;
  logic [     WredW-1:0] over_min;
  logic [     WredW-1:0] over_min_slope;

  always_ff @(posedge clk or negedge rst_n) begin
    logic [  CmpW-1:0] level;
    logic [  CmpW-1:0] floor;
    logic [ClassW-1:0] tc;

    if (!rst_n) begin
      level_index    <= QueueW'(Queues - 3);
      level_cells    <= '0;
      over_min_index <= QueueW'(Queues - 4);
      over_min       <= '0;
      over_min_slope <= '0;
      for (int index = 0; index < Queues; index++) begin
        wred_prob[index] <= '0;
      end
    end else begin
      level_index <= step_index;
      level_cells <= step_new[AvgW-1:FracW];

      tc    = level_index[ClassW-1:0];
      level = CmpW'(level_cells);
      floor = CmpW'(wred_min[tc]);
      over_min_index            <= level_index;
      over_min                  <= (level >= floor) ? WredW'(level - floor) : '0;
      over_min_slope            <= wred_slope[tc];

      wred_prob[over_min_index] <= scaled(over_min, over_min_slope);
    end
  end

  function automatic logic [WredW-1:0] scaled(logic [WredW-1:0] excess, logic [WredW-1:0] slope);
    logic [      HalfW-1:0] narrow;
    logic [      WredW-1:0] wide;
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
  assert property (@(posedge clk) disable iff (!rst_n) step_avg <= avg_t'(dtm_pkg::total_cells(
      CFG
  )) << FracW)
  else $error("average depth above the buffer size");

  a_sweep_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_index == sweep_index - 1'b1 && step_index == sweep_index - QueueW'(2) &&
      level_index == sweep_index - QueueW'(3) && over_min_index == sweep_index - QueueW'(4))
  else $error("sweep stages out of step");
`endif

endmodule
