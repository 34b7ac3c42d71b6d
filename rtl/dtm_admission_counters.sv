// =============================================================================
// dtm_admission_counters.sv : group, queue and slice usage counters
// =============================================================================

module dtm_admission_counters #(
    parameter  dtm_pkg::cfg_t CFG          = dtm_pkg::FULL_CFG,
    parameter  type           admit_t      = logic,
    parameter  type           release_t    = logic,
    parameter  type           charge_ret_t = logic,
    localparam int unsigned   Ports        = CFG.ports,
    localparam int unsigned   Banks        = CFG.banks,
    localparam int unsigned   Slices       = dtm_pkg::slices(CFG),
    localparam int unsigned   Queues       = dtm_pkg::queues(CFG),
    localparam int unsigned   Groups       = CFG.ports * dtm_pkg::PGS,
    localparam int unsigned   CellCountW   = dtm_pkg::cell_count_w(CFG)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  admit_t                                  admit           [           Ports],
    input  release_t                                release_cell    [           Banks],
    input  charge_ret_t                             charge_ret      [           Ports],
    input  logic                                    deq_valid       [           Ports],
    input  logic        [      CellCountW-1:0]      shared_size,
    input  logic        [    dtm_pkg::PGS-1:0][2:0] pg_dt_shift,
    input  logic        [dtm_pkg::CLASSES-1:0][2:0] queue_dt_shift,
    input  logic        [                15:0]      slice_desc_limit,
    output logic        [      CellCountW-1:0]      min_used        [          Groups],
    output logic        [      CellCountW-1:0]      shared_used     [          Groups],
    output logic        [      CellCountW-1:0]      queue_cells     [          Queues],
    output logic        [      CellCountW-1:0]      slice_descs     [          Slices],
    output logic                                    slice_open      [          Slices],
    output logic        [      CellCountW-1:0]      pg_limit        [    dtm_pkg::PGS],
    output logic        [      CellCountW-1:0]      class_limit     [dtm_pkg::CLASSES]
);

  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned PGS = dtm_pkg::PGS;
  localparam int unsigned GroupW = PortW + dtm_pkg::PG_W;
  localparam int unsigned SumW = dtm_pkg::CELLS_W + $clog2(2 * Ports + Banks) + 1;
  localparam int unsigned DeltaW = SumW + 1;
  localparam int unsigned WideW = ((CellCountW > SumW) ? CellCountW : SumW) + 2;
  localparam int unsigned DescSumW = $clog2(4 * Ports + 3) + 1;
  localparam int unsigned DescDeltaW = DescSumW + 1;
  localparam int unsigned DescWideW = CellCountW + 2;
  localparam int unsigned PortSumW = CellCountW + dtm_pkg::PG_W;
  localparam int unsigned TotalW = PortSumW + PortW;
  localparam int unsigned LimitW = (CellCountW > 16) ? CellCountW : 16;

  typedef logic [CellCountW-1:0] count_t;

  // ===========================================================================
  // Stage A: per-counter event sums
  // ===========================================================================
  // Every source is gathered into each counter as a masked term of one sum, so
  // each sum maps to a carry-save tree and a single carry chain.

  logic        [      SumW-1:0] min_add       [Groups];
  logic signed [    DeltaW-1:0] shared_delta  [Groups];
  logic signed [    DeltaW-1:0] queue_delta   [Queues];
  logic signed [DescDeltaW-1:0] slice_delta   [Slices];

  logic        [      SumW-1:0] min_add_d     [Groups];
  logic signed [    DeltaW-1:0] shared_delta_d[Groups];
  logic signed [    DeltaW-1:0] queue_delta_d [Queues];
  logic signed [DescDeltaW-1:0] slice_delta_d [Slices];

  // Group sums
  always_comb begin
    logic [SumW-1:0] min_sum;
    logic [SumW-1:0] shared_sum;
    logic [SumW-1:0] return_sum;

    for (int group = 0; group < Groups; group++) begin
      min_sum    = '0;
      shared_sum = '0;
      return_sum = '0;

      for (int port = 0; port < Ports; port++) begin
        min_sum = min_sum + ((admit[port].valid && admit[port].to_min &&
            {admit[port].src, admit[port].pg} == GroupW'(group)) ?
            SumW'(admit[port].cells) : '0);
        shared_sum = shared_sum + ((admit[port].valid && !admit[port].to_min &&
            {admit[port].src, admit[port].pg} == GroupW'(group)) ?
            SumW'(admit[port].cells) : '0);
        return_sum = return_sum + ((charge_ret[port].valid &&
            {charge_ret[port].src, charge_ret[port].pg} == GroupW'(group)) ?
            SumW'(charge_ret[port].buf_cells) : '0);
      end

      for (int bank = 0; bank < Banks; bank++) begin
        return_sum = return_sum + SumW'(release_cell[bank].valid && release_cell[bank].buf_cell &&
            {release_cell[bank].src, release_cell[bank].pg} == GroupW'(group));
      end

      min_add_d[group]      = min_sum;
      shared_delta_d[group] = $signed({1'b0, shared_sum}) - $signed({1'b0, return_sum});
    end
  end

  // Queue sums
  always_comb begin
    logic [SumW-1:0] admit_sum;
    logic [SumW-1:0] return_sum;
    logic [PortW-1:0] dst;
    logic [dtm_pkg::CLASS_W-1:0] tc;

    for (int index = 0; index < Queues; index++) begin
      {dst, tc}  = (PortW + dtm_pkg::CLASS_W)'(index);
      admit_sum  = '0;
      return_sum = '0;

      for (int port = 0; port < Ports; port++) begin
        admit_sum = admit_sum + ((admit[port].valid && admit[port].targets[dst] &&
            admit[port].tc == tc) ? SumW'(admit[port].cells) : '0);
        return_sum = return_sum + ((charge_ret[port].valid && charge_ret[port].targets[dst] &&
            charge_ret[port].tc == tc) ? SumW'(charge_ret[port].queue_cells) : '0);
      end

      for (int bank = 0; bank < Banks; bank++) begin
        return_sum = return_sum + SumW'(release_cell[bank].valid && release_cell[bank].queue_cell &&
            release_cell[bank].dst == dst && release_cell[bank].tc == tc);
      end

      queue_delta_d[index] = $signed({1'b0, admit_sum}) - $signed({1'b0, return_sum});
    end
  end

  // Slice sums
  always_comb begin
    logic [DescSumW-1:0] admit_sum;
    logic [DescSumW-1:0] return_sum;

    for (int slice = 0; slice < Slices; slice++) begin
      admit_sum  = '0;
      return_sum = DescSumW'(deq_valid[2*slice]) + DescSumW'(deq_valid[2*slice+1]);

      for (int port = 0; port < Ports; port++) begin
        admit_sum = admit_sum +
            DescSumW'(admit[port].valid && admit[port].targets[2*slice]) +
            DescSumW'(admit[port].valid && admit[port].targets[2*slice+1]);
        return_sum = return_sum +
            DescSumW'(charge_ret[port].valid && charge_ret[port].desc &&
                      charge_ret[port].targets[2*slice]) +
            DescSumW'(charge_ret[port].valid && charge_ret[port].desc &&
                      charge_ret[port].targets[2*slice+1]);
      end

      slice_delta_d[slice] = $signed({1'b0, admit_sum}) - $signed({1'b0, return_sum});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < Groups; group++) begin
        min_add[group]      <= '0;
        shared_delta[group] <= '0;
      end
      for (int index = 0; index < Queues; index++) begin
        queue_delta[index] <= '0;
      end
      for (int slice = 0; slice < Slices; slice++) begin
        slice_delta[slice] <= '0;
      end
    end else begin
      min_add      <= min_add_d;
      shared_delta <= shared_delta_d;
      queue_delta  <= queue_delta_d;
      slice_delta  <= slice_delta_d;
    end
  end

  // ===========================================================================
  // Stage B: counter update
  // ===========================================================================

  logic signed [    WideW-1:0] min_next   [Groups];
  logic signed [    WideW-1:0] shared_next[Groups];
  logic signed [    WideW-1:0] queue_next [Queues];
  logic signed [DescWideW-1:0] slice_next [Slices];

  // Returns are taken from shared use first and the rest from the minimum,
  // after the admits of the same cycle are added.
  // The three candidate sums are formed in parallel and one is picked by the
  // sign of the shared result, to keep a single carry chain in the stage.
  always_comb begin
    logic signed [WideW-1:0] used_min;
    logic signed [WideW-1:0] used_shared;
    logic signed [WideW-1:0] added_min;
    logic signed [WideW-1:0] delta;
    logic signed [WideW-1:0] shared_left;
    logic signed [WideW-1:0] min_kept;
    logic signed [WideW-1:0] min_borrowed;

    for (int group = 0; group < Groups; group++) begin
      used_min     = $signed(WideW'(min_used[group]));
      used_shared  = $signed(WideW'(shared_used[group]));
      added_min    = $signed(WideW'(min_add[group]));
      delta        = WideW'(shared_delta[group]);

      shared_left  = used_shared + delta;
      min_kept     = used_min + added_min;
      min_borrowed = used_min + added_min + used_shared + delta;

      if (shared_left[WideW-1]) begin
        shared_next[group] = '0;
        min_next[group]    = min_borrowed;
      end else begin
        shared_next[group] = shared_left;
        min_next[group]    = min_kept;
      end
    end

    for (int index = 0; index < Queues; index++) begin
      queue_next[index] = $signed(WideW'(queue_cells[index])) + WideW'(queue_delta[index]);
    end

    for (int slice = 0; slice < Slices; slice++) begin
      slice_next[slice] = $signed(DescWideW'(slice_descs[slice])) + DescWideW'(slice_delta[slice]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < Groups; group++) begin
        min_used[group]    <= '0;
        shared_used[group] <= '0;
      end
      for (int index = 0; index < Queues; index++) begin
        queue_cells[index] <= '0;
      end
      for (int slice = 0; slice < Slices; slice++) begin
        slice_descs[slice] <= '0;
      end
    end else begin
      for (int group = 0; group < Groups; group++) begin
        min_used[group]    <= count_t'(min_next[group]);
        shared_used[group] <= count_t'(shared_next[group]);
      end
      for (int index = 0; index < Queues; index++) begin
        queue_cells[index] <= count_t'(queue_next[index]);
      end
      for (int slice = 0; slice < Slices; slice++) begin
        slice_descs[slice] <= count_t'(slice_next[slice]);
      end
    end
  end

  // Slice limit
  always_comb begin
    for (int slice = 0; slice < Slices; slice++) begin
      slice_open[slice] = LimitW'(slice_descs[slice]) < LimitW'(slice_desc_limit);
    end
  end

  // ===========================================================================
  // Stages C and D: shared pool and dynamic thresholds
  // ===========================================================================
  // shared_total is summed from the group counters over two stages, because
  // the split of returns between shared and minimum is only known in stage B.
  // Shared admits of the last two cycles are added from the admit events so
  // that they reach the thresholds as early as the other counters. Returns
  // reach them two cycles later, which only makes the pool look fuller.

  logic   [PortSumW-1:0] port_shared    [Ports];
  logic   [PortSumW-1:0] port_shared_d  [Ports];
  logic   [    SumW-1:0] admit_recent;
  logic   [    SumW-1:0] admit_recent_d;
  logic   [    SumW-1:0] admit_older;
  logic   [  TotalW-1:0] shared_total;
  count_t                free_cells_d;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      port_shared_d[port] = '0;
      for (int pg = 0; pg < PGS; pg++) begin
        port_shared_d[port] = port_shared_d[port] + PortSumW'(shared_used[port*PGS+pg]);
      end
    end

    admit_recent_d = '0;
    for (int port = 0; port < Ports; port++) begin
      admit_recent_d = admit_recent_d +
          ((admit[port].valid && !admit[port].to_min) ? SumW'(admit[port].cells) : '0);
    end
  end

  always_comb begin
    logic [TotalW:0] free_wide;

    shared_total = TotalW'(admit_recent) + TotalW'(admit_older);
    for (int port = 0; port < Ports; port++) begin
      shared_total = shared_total + TotalW'(port_shared[port]);
    end

    free_wide    = (TotalW + 1)'(shared_size) - (TotalW + 1)'(shared_total);
    free_cells_d = free_wide[TotalW] ? '0 : count_t'(free_wide);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        port_shared[port] <= '0;
      end
      admit_recent <= '0;
      admit_older  <= '0;
      for (int pg = 0; pg < PGS; pg++) begin
        pg_limit[pg] <= '0;
      end
      for (int tc = 0; tc < dtm_pkg::CLASSES; tc++) begin
        class_limit[tc] <= '0;
      end
    end else begin
      port_shared  <= port_shared_d;
      admit_recent <= admit_recent_d;
      admit_older  <= admit_recent;
      for (int pg = 0; pg < PGS; pg++) begin
        pg_limit[pg] <= free_cells_d >> pg_dt_shift[pg];
      end
      for (int tc = 0; tc < dtm_pkg::CLASSES; tc++) begin
        class_limit[tc] <= free_cells_d >> queue_dt_shift[tc];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam longint CountMax = (longint'(1) << CellCountW) - 1;

  logic   group_underflow;
  logic   group_overflow;
  logic   queue_underflow;
  logic   queue_overflow;
  logic   slice_underflow;
  logic   slice_overflow;
  longint shared_sum;
  longint shared_admits;

  always_comb begin
    group_underflow = 1'b0;
    group_overflow  = 1'b0;
    queue_underflow = 1'b0;
    queue_overflow  = 1'b0;
    slice_underflow = 1'b0;
    slice_overflow  = 1'b0;
    shared_sum      = 0;
    shared_admits   = 0;

    for (int port = 0; port < Ports; port++) begin
      if (admit[port].valid && !admit[port].to_min) begin
        shared_admits = shared_admits + longint'(admit[port].cells);
      end
    end

    for (int group = 0; group < Groups; group++) begin
      if (min_next[group] < 0 || shared_next[group] < 0) begin
        group_underflow = 1'b1;
      end
      if (longint'(min_next[group]) > CountMax || longint'(shared_next[group]) > CountMax) begin
        group_overflow = 1'b1;
      end
      shared_sum = shared_sum + longint'(shared_used[group]);
    end

    for (int index = 0; index < Queues; index++) begin
      if (queue_next[index] < 0) begin
        queue_underflow = 1'b1;
      end
      if (longint'(queue_next[index]) > CountMax) begin
        queue_overflow = 1'b1;
      end
    end

    for (int slice = 0; slice < Slices; slice++) begin
      if (slice_next[slice] < 0) begin
        slice_underflow = 1'b1;
      end
      if (longint'(slice_next[slice]) > CountMax) begin
        slice_overflow = 1'b1;
      end
    end
  end

  a_group_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !group_underflow)
  else $error("group counter underflow");
  a_group_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !group_overflow)
  else $error("group counter overflow");
  a_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_underflow)
  else $error("queue counter underflow");
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_overflow)
  else $error("queue counter overflow");
  a_slice_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !slice_underflow)
  else $error("slice counter underflow");
  a_slice_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !slice_overflow)
  else $error("slice counter overflow");

  // Model of shared_total from the group counters and the admit events
  longint shared_admits_last;
  longint shared_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_admits_last <= 0;
      shared_expected    <= 0;
    end else begin
      shared_admits_last <= shared_admits;
      shared_expected    <= shared_sum + shared_admits + shared_admits_last;
    end
  end

  a_shared_total :
  assert property (@(posedge clk) disable iff (!rst_n) longint'(shared_total) == shared_expected)
  else $error("shared_total differs from shared use plus recent shared admits");
`endif

endmodule
