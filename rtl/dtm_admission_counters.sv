// =============================================================================
// dtm_admission_counters.sv : group, queue and descriptor usage counters
// =============================================================================

module dtm_admission_counters #(
    parameter  dtm_pkg::cfg_t CFG          = dtm_pkg::FULL_CFG,
    parameter  type           admit_t      = logic,
    parameter  type           release_t    = logic,
    parameter  type           rd_req_t     = logic,
    parameter  type           charge_ret_t = logic,
    localparam int unsigned   Ports        = CFG.ports,
    localparam int unsigned   Banks        = CFG.banks,
    localparam int unsigned   Slices       = dtm_pkg::slices(CFG),
    localparam int unsigned   Queues       = dtm_pkg::queues(CFG),
    localparam int unsigned   PGS          = dtm_pkg::PGS,
    localparam int unsigned   CellCountW   = dtm_pkg::cell_count_w(CFG)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  admit_t                                  admit           [           Ports],
    input  release_t                                release_cell    [           Banks],
    input  logic                                    wk_free_valid   [           Banks],
    input  rd_req_t                                 wk_free         [           Banks],
    input  logic                                    rel_free_valid  [           Banks],
    input  rd_req_t                                 rel_free        [           Banks],
    input  charge_ret_t                             charge_ret      [           Ports],
    input  logic                                    deq_valid       [           Ports],
    input  logic        [      CellCountW-1:0]      shared_size,
    input  logic        [             PGS-1:0][2:0] pg_dt_shift,
    input  logic        [dtm_pkg::CLASSES-1:0][2:0] queue_dt_shift,
    input  logic        [                15:0]      slice_desc_limit,
    input  logic        [                15:0]      port_desc_limit,
    input  logic        [                15:0]      desc_reserve,
    output logic        [      CellCountW-1:0]      min_used        [           Ports][PGS],
    output logic        [      CellCountW-1:0]      shared_used     [           Ports][PGS],
    output logic        [      CellCountW-1:0]      headroom_used   [           Ports][PGS],
    output logic        [      CellCountW-1:0]      queue_cells     [          Queues],
    output logic        [      CellCountW-1:0]      slice_descs     [          Slices],
    output logic        [      CellCountW-1:0]      port_descs      [           Ports],
    output logic                                    slice_open      [          Slices],
    output logic                                    port_open       [           Ports],
    output logic                                    desc_low,
    output logic        [      CellCountW-1:0]      shared_total,
    output logic        [      CellCountW-1:0]      pg_limit        [             PGS],
    output logic        [      CellCountW-1:0]      class_limit     [dtm_pkg::CLASSES]
);

  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned SumW = dtm_pkg::CELLS_W + $clog2(2 * Ports + 1) + 1;
  localparam int unsigned DeltaW = SumW + 1;
  localparam int unsigned WideW = ((CellCountW > SumW) ? CellCountW : SumW) + 3;
  localparam int unsigned DescSumW = $clog2(4 * Ports + 3) + 1;
  localparam int unsigned DescDeltaW = DescSumW + 1;
  localparam int unsigned DescWideW = CellCountW + 2;
  localparam int unsigned PortSumW = CellCountW + dtm_pkg::PG_W;
  localparam int unsigned TotalW = PortSumW + PortW;
  localparam int unsigned LimitW = ((CellCountW > 16) ? CellCountW : 16) + 2;
  localparam int unsigned SliceCapacity = dtm_pkg::slice_descs(CFG);
  localparam int unsigned CellsW = dtm_pkg::CELLS_W;
  localparam int unsigned WalkW = $clog2(2 * Banks + 1);
  localparam int unsigned RetW = $clog2((1 << CellsW) + 3 * Banks);
  localparam int unsigned NarrowW = RetW + 3;

  typedef logic [CellCountW-1:0] count_t;
  typedef logic signed [NarrowW-1:0] narrow_t;

  // ===========================================================================
  // Carry-save sums
  // ===========================================================================
  // A sum of several events is built as levels of full adders, three rows in
  // and two out, and ends in one carry-propagate add. Its depth then grows
  // with the logarithm of the row count whatever the mapper does with it. A
  // subtracted term enters as its complement, and a constant row adds back
  // one for each such term. Rows from count on must be zero.

  localparam int unsigned MaxTerms = 2 * ((Ports > Banks) ? Ports : Banks) + 2;
  localparam int unsigned TreeW = SumW + 2;

  typedef logic [TreeW-1:0] tree_t;

  function automatic tree_t carry_save_sum(input tree_t terms[MaxTerms], input int unsigned count);
    tree_t       rows[MaxTerms];
    tree_t       first;
    tree_t       second;
    tree_t       third;
    int unsigned left;
    int unsigned kept;

    rows = terms;
    left = count;
    while (left > 2) begin
      kept = 0;
      for (int unsigned row = 0; row < left; row += 3) begin
        if (row + 3 <= left) begin
          first        = rows[row];
          second       = rows[row+1];
          third        = rows[row+2];
          rows[kept]   = first ^ second ^ third;
          rows[kept+1] = ((first & second) | (first & third) | (second & third)) << 1;
          kept         = kept + 2;
        end else begin
          for (int unsigned rest = row; rest < left; rest++) begin
            rows[kept] = rows[rest];
            kept       = kept + 1;
          end
        end
      end
      left = kept;
    end
    return rows[0] + rows[1];
  endfunction

  // ===========================================================================
  // Walker frees
  // ===========================================================================
  // Walker frees are counted per group in a stage of their own ahead of stage
  // A and enter the group sums as a registered term. This keeps their compares
  // and count off the paths from charge_ret and release_cell, the tightest of
  // the unit. A walker free therefore reaches the counters one cycle after a
  // release of the same cycle.

  logic [WalkW-1:0] walker_ret  [Ports][PGS];
  logic [WalkW-1:0] walker_ret_d[Ports][PGS];

  always_comb begin
    tree_t hits[MaxTerms];

    for (int port = 0; port < Ports; port++) begin
      for (int pg = 0; pg < PGS; pg++) begin
        hits = '{default: '0};
        for (int bank = 0; bank < Banks; bank++) begin
          hits[bank] = tree_t'(wk_free_valid[bank] &&
              wk_free[bank].src == PortW'(port) && wk_free[bank].pg == dtm_pkg::PG_W'(pg));
          hits[Banks+bank] = tree_t'(rel_free_valid[bank] &&
              rel_free[bank].src == PortW'(port) && rel_free[bank].pg == dtm_pkg::PG_W'(pg));
        end
        walker_ret_d[port][pg] = WalkW'(carry_save_sum(hits, 2 * Banks));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        for (int pg = 0; pg < PGS; pg++) begin
          walker_ret[port][pg] <= '0;
        end
      end
    end else begin
      walker_ret <= walker_ret_d;
    end
  end

  // Only the group of a walker free is counted
  // verilator lint_off UNUSEDSIGNAL
  rd_req_t wk_free_unused [Banks];
  rd_req_t rel_free_unused[Banks];
  assign wk_free_unused  = wk_free;
  assign rel_free_unused = rel_free;
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Stage A: per-counter event sums
  // ===========================================================================
  // Admits and end-of-packet returns of a group come from its own ingress port
  // only, so a group sums one port's terms, the bank releases and the counted
  // walker frees. A port
  // admits at most one frame per cycle, so its charge is kept once per port
  // and taken apart by group in stage B.

  admit_t                       charge       [ Ports];
  logic        [      RetW-1:0] group_ret    [ Ports] [PGS];
  logic signed [    DeltaW-1:0] queue_delta  [Queues];
  logic signed [DescDeltaW-1:0] port_delta   [ Ports];
  logic signed [DescDeltaW-1:0] slice_delta  [Slices];

  logic        [      RetW-1:0] group_ret_d  [ Ports] [PGS];
  logic signed [    DeltaW-1:0] queue_delta_d[Queues];
  logic signed [DescDeltaW-1:0] port_delta_d [ Ports];
  logic signed [DescDeltaW-1:0] slice_delta_d[Slices];

  // Group sums
  always_comb begin
    tree_t terms[MaxTerms];

    for (int port = 0; port < Ports; port++) begin
      for (int pg = 0; pg < PGS; pg++) begin
        terms    = '{default: '0};
        terms[0] = tree_t'(walker_ret[port][pg]);
        terms[1] = (charge_ret[port].valid && charge_ret[port].pg == dtm_pkg::PG_W'(pg)) ?
            tree_t'(charge_ret[port].buf_cells) : '0;
        for (int bank = 0; bank < Banks; bank++) begin
          terms[2+bank] = tree_t'(release_cell[bank].valid && release_cell[bank].buf_cell &&
              release_cell[bank].src == PortW'(port) &&
              release_cell[bank].pg == dtm_pkg::PG_W'(pg));
        end
        group_ret_d[port][pg] = RetW'(carry_save_sum(terms, Banks + 2));
      end
    end
  end

  // Queue cells are read for a port at most once per cycle, because the read
  // scheduler grants a port once per cycle, so a queue takes one read term.
  logic                        port_read      [Ports];
  logic [dtm_pkg::CLASS_W-1:0] port_read_class[Ports];

  always_comb begin
    for (int dst = 0; dst < Ports; dst++) begin
      port_read[dst]       = 1'b0;
      port_read_class[dst] = '0;
      for (int bank = 0; bank < Banks; bank++) begin
        if (release_cell[bank].valid && release_cell[bank].queue_cell &&
            release_cell[bank].dst == PortW'(dst)) begin
          port_read[dst]       = 1'b1;
          port_read_class[dst] = port_read_class[dst] | release_cell[bank].tc;
        end
      end
    end
  end

  // Queue sums, admits less returns
  always_comb begin
    tree_t                       terms[MaxTerms];
    logic [PortW-1:0]            dst;
    logic [dtm_pkg::CLASS_W-1:0] tc;

    for (int index = 0; index < Queues; index++) begin
      {dst, tc} = (PortW + dtm_pkg::CLASS_W)'(index);
      terms     = '{default: '0};
      for (int port = 0; port < Ports; port++) begin
        terms[port] = (admit[port].valid && admit[port].targets[dst] && admit[port].tc == tc) ?
            tree_t'(admit[port].cells) : '0;
        terms[Ports+port] = ~((charge_ret[port].valid && charge_ret[port].targets[dst] &&
            charge_ret[port].tc == tc) ? tree_t'(charge_ret[port].queue_cells) : '0);
      end
      terms[2*Ports]   = ~tree_t'(port_read[dst] && port_read_class[dst] == tc);
      terms[2*Ports+1] = tree_t'(Ports + 1);

      queue_delta_d[index] = DeltaW'(carry_save_sum(terms, 2 * Ports + 2));
    end
  end

  // Descriptor sums, one descriptor per admitted target
  always_comb begin
    tree_t               admits [MaxTerms];
    tree_t               returns[MaxTerms];
    tree_t               pair   [MaxTerms];
    logic [DescSumW-1:0] admit_sum;
    logic [DescSumW-1:0] return_sum;
    logic [DescSumW-1:0] admit_count [Ports];
    logic [DescSumW-1:0] return_count[Ports];

    for (int target = 0; target < Ports; target++) begin
      admits     = '{default: '0};
      returns    = '{default: '0};
      returns[0] = tree_t'(deq_valid[target]);
      for (int port = 0; port < Ports; port++) begin
        admits[port] = tree_t'(admit[port].valid && admit[port].targets[target]);
        returns[1+port] = tree_t'(charge_ret[port].valid && charge_ret[port].desc &&
                                  charge_ret[port].targets[target]);
      end
      admit_sum  = DescSumW'(carry_save_sum(admits, Ports));
      return_sum = DescSumW'(carry_save_sum(returns, Ports + 1));
      port_delta_d[target] = $signed({1'b0, admit_sum}) - $signed({1'b0, return_sum});
      admit_count[target]  = admit_sum;
      return_count[target] = return_sum;
    end

    for (int slice = 0; slice < Slices; slice++) begin
      pair    = '{default: '0};
      pair[0] = tree_t'(admit_count[2*slice]);
      pair[1] = tree_t'(admit_count[2*slice+1]);
      pair[2] = ~tree_t'(return_count[2*slice]);
      pair[3] = ~tree_t'(return_count[2*slice+1]);
      pair[4] = tree_t'(2);
      slice_delta_d[slice] = DescDeltaW'(carry_save_sum(pair, 5));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        charge[port] <= '0;
        for (int pg = 0; pg < PGS; pg++) begin
          group_ret[port][pg] <= '0;
        end
        port_delta[port] <= '0;
      end
      for (int index = 0; index < Queues; index++) begin
        queue_delta[index] <= '0;
      end
      for (int slice = 0; slice < Slices; slice++) begin
        slice_delta[slice] <= '0;
      end
    end else begin
      charge      <= admit;
      group_ret   <= group_ret_d;
      queue_delta <= queue_delta_d;
      port_delta  <= port_delta_d;
      slice_delta <= slice_delta_d;
    end
  end

  // ===========================================================================
  // Stage B: counter update
  // ===========================================================================

  logic signed [    WideW-1:0] min_next     [ Ports] [PGS];
  logic signed [    WideW-1:0] shared_next  [ Ports] [PGS];
  logic signed [    WideW-1:0] headroom_next[ Ports] [PGS];
  logic signed [    WideW-1:0] queue_next   [Queues];
  logic signed [DescWideW-1:0] port_next    [ Ports];
  logic signed [DescWideW-1:0] slice_next   [Slices];

  // Returns are taken from headroom first, then shared use, then the minimum,
  // after the admits of the same cycle. A return of one cycle is below
  // 2^RetW cells, so a pool it can empty holds fewer than 2^RetW cells. The
  // borrows from headroom and shared use are therefore found from the low
  // RetW bits of the counters, and each counter takes one wide add of a
  // narrow signed term.
  always_comb begin
    logic    [CellsW-1:0] cells;
    logic    [CellsW-1:0] min_charge;
    logic    [CellsW-1:0] shared_charge;
    logic    [CellsW-1:0] headroom_charge;
    narrow_t              returned;
    narrow_t              headroom_low;
    narrow_t              shared_low;
    narrow_t              headroom_short;
    narrow_t              shared_short;
    logic                 headroom_empty;
    logic                 shared_empty;
    narrow_t              min_step;
    narrow_t              shared_step;
    narrow_t              headroom_step;

    for (int port = 0; port < Ports; port++) begin
      for (int pg = 0; pg < PGS; pg++) begin
        cells = (charge[port].valid && charge[port].pg == dtm_pkg::PG_W'(pg)) ?
            charge[port].cells : '0;
        min_charge = charge[port].to_min ? cells : '0;
        headroom_charge = charge[port].to_headroom ? cells : '0;
        shared_charge = (charge[port].to_min || charge[port].to_headroom) ? '0 : cells;

        returned = narrow_t'(group_ret[port][pg]);
        headroom_low = narrow_t'(headroom_used[port][pg][RetW-1:0]);
        shared_low = narrow_t'(shared_used[port][pg][RetW-1:0]);
        headroom_short = headroom_low + narrow_t'(headroom_charge) - returned;
        shared_short   = headroom_low + narrow_t'(headroom_charge) + shared_low +
            narrow_t'(shared_charge) - returned;
        headroom_empty = headroom_used[port][pg][CellCountW-1:RetW] == '0 &&
            headroom_short[NarrowW-1];
        shared_empty = headroom_empty && shared_used[port][pg][CellCountW-1:RetW] == '0 &&
            shared_short[NarrowW-1];

        headroom_step = narrow_t'(headroom_charge) - returned;
        shared_step   = headroom_empty ? (narrow_t'(shared_charge) + headroom_short) :
            narrow_t'(shared_charge);
        min_step = shared_empty ? (narrow_t'(min_charge) + shared_short) : narrow_t'(min_charge);

        headroom_next[port][pg] = headroom_empty ? '0 :
            $signed(WideW'(headroom_used[port][pg])) + WideW'(headroom_step);
        shared_next[port][pg] = shared_empty ? '0 :
            $signed(WideW'(shared_used[port][pg])) + WideW'(shared_step);
        min_next[port][pg] = $signed(WideW'(min_used[port][pg])) + WideW'(min_step);
      end
    end

    for (int index = 0; index < Queues; index++) begin
      queue_next[index] = $signed(WideW'(queue_cells[index])) + WideW'(queue_delta[index]);
    end

    for (int port = 0; port < Ports; port++) begin
      port_next[port] = $signed(DescWideW'(port_descs[port])) + DescWideW'(port_delta[port]);
    end

    for (int slice = 0; slice < Slices; slice++) begin
      slice_next[slice] = $signed(DescWideW'(slice_descs[slice])) + DescWideW'(slice_delta[slice]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        for (int pg = 0; pg < PGS; pg++) begin
          min_used[port][pg]      <= '0;
          shared_used[port][pg]   <= '0;
          headroom_used[port][pg] <= '0;
        end
        port_descs[port] <= '0;
      end
      for (int index = 0; index < Queues; index++) begin
        queue_cells[index] <= '0;
      end
      for (int slice = 0; slice < Slices; slice++) begin
        slice_descs[slice] <= '0;
      end
    end else begin
      for (int port = 0; port < Ports; port++) begin
        for (int pg = 0; pg < PGS; pg++) begin
          min_used[port][pg]      <= count_t'(min_next[port][pg]);
          shared_used[port][pg]   <= count_t'(shared_next[port][pg]);
          headroom_used[port][pg] <= count_t'(headroom_next[port][pg]);
        end
        port_descs[port] <= count_t'(port_next[port]);
      end
      for (int index = 0; index < Queues; index++) begin
        queue_cells[index] <= count_t'(queue_next[index]);
      end
      for (int slice = 0; slice < Slices; slice++) begin
        slice_descs[slice] <= count_t'(slice_next[slice]);
      end
    end
  end

  // ===========================================================================
  // Descriptor limits and reserve
  // ===========================================================================

  logic desc_low_d;

  always_comb begin
    for (int slice = 0; slice < Slices; slice++) begin
      slice_open[slice] = LimitW'(slice_descs[slice]) < LimitW'(slice_desc_limit);
    end
    for (int port = 0; port < Ports; port++) begin
      port_open[port] = LimitW'(port_descs[port]) < LimitW'(port_desc_limit);
    end

    desc_low_d = 1'b0;
    for (int slice = 0; slice < Slices; slice++) begin
      if (LimitW'(slice_descs[slice]) + LimitW'(desc_reserve) > LimitW'(SliceCapacity)) begin
        desc_low_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_low <= 1'b0;
    end else begin
      desc_low <= desc_low_d;
    end
  end

  // ===========================================================================
  // Stages C and D: shared pool and dynamic thresholds
  // ===========================================================================
  // The pool total is summed from the group counters over two stages. Shared
  // admits of the last two cycles are added from the admit events so that
  // they reach the thresholds as early as the other counters. Returns reach
  // them two cycles later, which only makes the pool look fuller. The free
  // count is one sum of the size and the negated terms, so the second stage
  // holds a single carry chain ahead of the shift.

  logic   [PortSumW-1:0] port_shared    [Ports];
  logic   [PortSumW-1:0] port_shared_d  [Ports];
  logic   [    SumW-1:0] admit_recent;
  logic   [    SumW-1:0] admit_recent_d;
  logic   [    SumW-1:0] admit_older;
  logic   [  TotalW-1:0] total_d;
  count_t                free_cells_d;

  always_comb begin
    tree_t shared_admits[MaxTerms];

    for (int port = 0; port < Ports; port++) begin
      port_shared_d[port] = '0;
      for (int pg = 0; pg < PGS; pg++) begin
        port_shared_d[port] = port_shared_d[port] + PortSumW'(shared_used[port][pg]);
      end
    end

    shared_admits = '{default: '0};
    for (int port = 0; port < Ports; port++) begin
      shared_admits[port] = (admit[port].valid && !admit[port].to_min && !admit[port].to_headroom) ?
          tree_t'(admit[port].cells) : '0;
    end
    admit_recent_d = SumW'(carry_save_sum(shared_admits, Ports));
  end

  // The reported total is the sum of the group counters alone, so admits and
  // returns reach it with the same lag.
  logic [TotalW-1:0] settled_d;

  always_comb begin
    logic [TotalW+1:0] free_wide;

    settled_d = '0;
    for (int port = 0; port < Ports; port++) begin
      settled_d = settled_d + TotalW'(port_shared[port]);
    end
    total_d = settled_d + TotalW'(admit_recent) + TotalW'(admit_older);

    free_wide = (TotalW + 2)'(shared_size) - (TotalW + 2)'(admit_recent) -
        (TotalW + 2)'(admit_older);
    for (int port = 0; port < Ports; port++) begin
      free_wide = free_wide - (TotalW + 2)'(port_shared[port]);
    end
    free_cells_d = free_wide[TotalW+1] ? '0 : count_t'(free_wide);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        port_shared[port] <= '0;
      end
      admit_recent <= '0;
      admit_older  <= '0;
      shared_total <= '0;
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
      shared_total <= count_t'(settled_d);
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
  logic   desc_underflow;
  logic   desc_overflow;
  logic   foreign_return;
  longint shared_sum;
  longint shared_admits;

  always_comb begin
    group_underflow = 1'b0;
    group_overflow  = 1'b0;
    queue_underflow = 1'b0;
    queue_overflow  = 1'b0;
    desc_underflow  = 1'b0;
    desc_overflow   = 1'b0;
    foreign_return  = 1'b0;
    shared_sum      = 0;
    shared_admits   = 0;

    for (int port = 0; port < Ports; port++) begin
      if (admit[port].valid && !admit[port].to_min && !admit[port].to_headroom) begin
        shared_admits = shared_admits + longint'(admit[port].cells);
      end
      if (charge_ret[port].valid && charge_ret[port].src != PortW'(port)) begin
        foreign_return = 1'b1;
      end
      for (int pg = 0; pg < PGS; pg++) begin
        if (min_next[port][pg] < 0 || shared_next[port][pg] < 0 || headroom_next[port][pg] < 0) begin
          group_underflow = 1'b1;
        end
        if (longint'(min_next[port][pg]) > CountMax ||
            longint'(shared_next[port][pg]) > CountMax ||
            longint'(headroom_next[port][pg]) > CountMax) begin
          group_overflow = 1'b1;
        end
        shared_sum = shared_sum + longint'(shared_used[port][pg]);
      end
      if (port_next[port] < 0) begin
        desc_underflow = 1'b1;
      end
      if (longint'(port_next[port]) > CountMax) begin
        desc_overflow = 1'b1;
      end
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
        desc_underflow = 1'b1;
      end
      if (longint'(slice_next[slice]) > CountMax) begin
        desc_overflow = 1'b1;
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
  a_desc_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !desc_underflow)
  else $error("descriptor counter underflow");
  a_desc_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !desc_overflow)
  else $error("descriptor counter overflow");
  logic [Ports-1:0] reads_seen;
  logic             read_twice;

  always_comb begin
    reads_seen = '0;
    read_twice = 1'b0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (release_cell[bank].valid && release_cell[bank].queue_cell) begin
        if (reads_seen[release_cell[bank].dst]) begin
          read_twice = 1'b1;
        end
        reads_seen[release_cell[bank].dst] = 1'b1;
      end
    end
  end

  a_one_read_per_port :
  assert property (@(posedge clk) disable iff (!rst_n) !read_twice)
  else $error("two queue cells of one port released in a cycle");

  a_own_return :
  assert property (@(posedge clk) disable iff (!rst_n) !foreign_return)
  else $error("charge return names another ingress port");

  logic walker_odd;

  always_comb begin
    walker_odd = 1'b0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (wk_free_valid[bank] && (!wk_free[bank].free || wk_free[bank].tag != '0)) begin
        walker_odd = 1'b1;
      end
      if (rel_free_valid[bank] && (!rel_free[bank].free || rel_free[bank].tag != '0)) begin
        walker_odd = 1'b1;
      end
    end
  end

  a_walker_free_form :
  assert property (@(posedge clk) disable iff (!rst_n) !walker_odd)
  else $error("walker free without its free flag or with a tag");

  // Model of the pool total from the group counters and the admit events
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
  assert property (@(posedge clk) disable iff (!rst_n) longint'(total_d) == shared_expected)
  else $error("pool total differs from shared use plus recent shared admits");

  a_slice_is_two_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_descs[0] == port_descs[0] + port_descs[1])
  else $error("slice descriptors differ from its two ports");
`endif

endmodule
