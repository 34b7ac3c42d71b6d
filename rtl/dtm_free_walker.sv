// =============================================================================
// dtm_free_walker.sv : frees the cell chains of discarded and released packets
// =============================================================================

module dtm_free_walker #(
    parameter  dtm_pkg::cfg_t CFG        = dtm_pkg::FULL_CFG,
    parameter  type           cell_id_t  = logic,
    parameter  type           walk_job_t = logic,
    parameter  type           rd_req_t   = logic,
    localparam int unsigned   Ports      = CFG.ports,
    localparam int unsigned   Banks      = CFG.banks,
    localparam int unsigned   Chains     = dtm_pkg::walk_chains(CFG)
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      walk_valid    [ Ports],
    input  walk_job_t walk_job      [ Ports],
    output logic      walk_ready    [ Ports],
    input  logic      single_valid  [ Ports],
    input  walk_job_t single_job    [ Ports],
    input  logic      rel_valid     [ Banks],
    input  walk_job_t rel_job       [ Banks],
    output logic      rel_ready     [ Banks],
    output logic      wk_req_valid  [ Banks],
    output rd_req_t   wk_req        [ Banks],
    input  logic      wk_gnt        [ Banks],
    input  logic      ptr_valid     [ Banks],
    input  cell_id_t  ptr_next      [ Banks],
    input  logic      ptr_last      [ Banks],
    input  logic      read_free     [ Banks],
    output logic      wk_free_valid [ Banks],
    output rd_req_t   wk_free       [ Banks],
    output logic      rel_free_valid[ Banks],
    output rd_req_t   rel_free      [ Banks]
);

  localparam int unsigned Sources = Ports + Banks;
  localparam int unsigned Owners = dtm_pkg::walk_owners(CFG);
  localparam int unsigned OwnerW = dtm_pkg::clog2_min1(Owners);
  localparam int unsigned PoolBase = dtm_pkg::walk_source_base(CFG, Sources);
  localparam int unsigned PoolChains = dtm_pkg::walk_pool_chains(CFG);
  localparam int unsigned ReturnLat = 3;
  localparam int unsigned ReleaseDepth = 4;
  localparam int unsigned ReleaseCountW = $clog2(ReleaseDepth + 1);
  localparam int unsigned BankW = dtm_pkg::bank_w(CFG);
  localparam int unsigned ChainW = dtm_pkg::clog2_min1(Chains);
  localparam int unsigned CellsW = dtm_pkg::CELLS_W;
  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned PgW = dtm_pkg::PG_W;

  typedef enum logic [1:0] {
    CHAIN_IDLE,
    CHAIN_READY,
    CHAIN_OFFERED,
    CHAIN_WAIT
  } chain_state_e;

  // ---------------------------------------------------------------------------
  // Job sources
  // ---------------------------------------------------------------------------
  // Source s is port s or bank s - Ports and owns the chains from
  // walk_source_base up.
  // A chain job starts on the lowest idle chain of its source in the cycle it
  // is offered, and a job without cells is taken without a chain. One-cell
  // jobs skip the chains, discards on single_job and releases through the
  // release queue of their bank.

  chain_state_e              chain_state [ Chains];
  logic         [Chains-1:0] chain_idle;
  logic         [Chains-1:0] start;
  walk_job_t                 chain_job   [ Chains];
  logic                      src_valid   [Sources];
  walk_job_t                 src_job     [Sources];
  logic                      src_empty   [Sources];
  logic                      src_own_idle[Sources];
  logic                      src_pooled  [Sources];
  logic                      src_take    [Sources];
  logic                      rel_single  [  Banks];
  logic                      rel_queue_ok[  Banks];

  always_comb begin
    for (int i = 0; i < Chains; i++) begin
      chain_idle[i] = (chain_state[i] == CHAIN_IDLE);
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_port_source
    assign src_valid[p]  = walk_valid[p];
    assign src_job[p]    = walk_job[p];
    assign src_pooled[p] = 1'b0;
    assign walk_ready[p] = src_take[p];
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank_source
    assign rel_single[b]      = (rel_job[b].cells == CellsW'(1));
    assign src_valid[Ports+b] = rel_valid[b] && !rel_single[b];
    assign src_job[Ports+b]   = rel_job[b];
    assign rel_ready[b]       = rel_single[b] ? rel_valid[b] && rel_queue_ok[b] : src_take[Ports+b];
  end

  for (genvar s = 0; s < Sources; s++) begin : g_source
    localparam int unsigned Base = dtm_pkg::walk_source_base(CFG, s);
    localparam int unsigned Owned = dtm_pkg::walk_source_chains(CFG, s);

    logic [Owned-1:0] idle;
    logic [Owned-1:0] first_idle;

    assign idle            = chain_idle[Base+:Owned];
    assign first_idle      = idle & ~(idle - 1'b1);
    assign src_empty[s]    = (src_job[s].cells == '0);
    assign src_own_idle[s] = (idle != '0);
    assign src_take[s]     = src_valid[s] && (src_empty[s] || src_own_idle[s] || src_pooled[s]);

    assign start[Base+:Owned] = (src_take[s] && !src_empty[s]) ? first_idle : '0;

    for (genvar c = 0; c < Owned; c++) begin : g_chain_job
      assign chain_job[Base+c] = src_job[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Release pool
  // ---------------------------------------------------------------------------
  // A chain release whose bank has no idle chain of its own asks the pool.
  // One bank per cycle starts on the lowest idle pool chain, round robin.

  logic      [     Banks-1:0] pool_want;
  logic      [     Banks-1:0] pool_grant;
  logic      [     BankW-1:0] pool_bank;
  logic                       pool_asked;
  logic      [PoolChains-1:0] pool_idle;
  logic      [PoolChains-1:0] pool_first_idle;
  logic                       pool_take;
  walk_job_t                  pool_job;

  for (genvar b = 0; b < Banks; b++) begin : g_pool_want
    assign pool_want[b] = src_valid[Ports+b] && !src_empty[Ports+b] && !src_own_idle[Ports+b];
    assign src_pooled[Ports+b] = pool_grant[b] && pool_idle != '0;
  end

  dtm_rr_arb #(
      .N(Banks)
  ) u_pool_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pool_want),
      .advance    (pool_take),
      .grant      (pool_grant),
      .grant_idx  (pool_bank),
      .grant_valid(pool_asked)
  );

  assign pool_idle       = chain_idle[PoolBase+:PoolChains];
  assign pool_first_idle = pool_idle & ~(pool_idle - 1'b1);
  assign pool_take       = pool_asked && pool_idle != '0;
  assign pool_job        = rel_job[pool_bank];

  assign start[PoolBase+:PoolChains] = pool_take ? pool_first_idle : '0;

  for (genvar c = 0; c < PoolChains; c++) begin : g_pool_job
    assign chain_job[PoolBase+c] = pool_job;
  end

  // ---------------------------------------------------------------------------
  // Pointer returns
  // ---------------------------------------------------------------------------
  // Walker reads carry tag 0, because the read tag cannot name every chain.
  // Each bank keeps the chain of its grants instead until their pointers
  // return, ReturnLat cycles later, and hands the bank's return to it.

  logic     [ChainW-1:0] slot_idx [Banks];
  logic     [ChainW-1:0] gnt_chain[Banks] [ReturnLat];
  logic     [ Banks-1:0] ret_hit  [Chains];
  logic     [Chains-1:0] ret_valid;
  logic     [Chains-1:0] ret_last;
  cell_id_t              ret_next [Chains];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < Banks; b++) begin
        for (int h = 0; h < ReturnLat; h++) begin
          gnt_chain[b][h] <= '0;
        end
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        gnt_chain[b][0] <= slot_idx[b];
        for (int h = 1; h < ReturnLat; h++) begin
          gnt_chain[b][h] <= gnt_chain[b][h-1];
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Chains; i++) begin
      logic [$bits(cell_id_t)-1:0] next_bits;
      ret_valid[i] = 1'b0;
      ret_last[i]  = 1'b0;
      next_bits    = '0;
      for (int b = 0; b < Banks; b++) begin
        ret_hit[i][b] = ptr_valid[b] && gnt_chain[b][ReturnLat-1] == ChainW'(i);
        ret_valid[i] |= ret_hit[i][b];
        ret_last[i] |= ret_hit[i][b] && ptr_last[b];
        next_bits |= ret_hit[i][b] ? ptr_next[b] : '0;
      end
      ret_next[i] = next_bits;
    end
  end

  // ---------------------------------------------------------------------------
  // Chain requests
  // ---------------------------------------------------------------------------
  // A chain whose pointer returns this cycle offers the returned cell at once,
  // which keeps the loop from grant to grant at 4 cycles. A return to a chain
  // that is not waiting belongs to the last cell of its previous job.

  cell_id_t              chain_addr[Chains];
  logic     [CellsW-1:0] chain_left[Chains];
  logic     [ PortW-1:0] chain_src [Chains];
  logic     [   PgW-1:0] chain_pg  [Chains];
  logic     [Chains-1:0] ret_taken;
  logic     [Chains-1:0] ret_stale;
  logic     [Chains-1:0] want;
  cell_id_t              want_addr [Chains];

  always_comb begin
    for (int i = 0; i < Chains; i++) begin
      ret_taken[i] = ret_valid[i] && (chain_state[i] == CHAIN_WAIT);
      ret_stale[i] = ret_valid[i] && (chain_state[i] != CHAIN_WAIT);
      want[i]      = (chain_state[i] == CHAIN_READY) || (ret_taken[i] && !ret_last[i]);
      want_addr[i] = (chain_state[i] == CHAIN_READY) ? chain_addr[i] : ret_next[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Bank slots
  // ---------------------------------------------------------------------------
  // Each bank holds one chain request until the read scheduler grants it, and
  // refills in the cycle of the grant. The refill picks an owner round robin,
  // then one of its chains round robin, so that no owner's chains can crowd
  // out another owner at a busy bank.

  logic                 slot_valid[Banks];
  logic    [Chains-1:0] slot_chain[Banks];
  rd_req_t              slot_req  [Banks];
  logic                 slot_room [Banks];
  logic    [Owners-1:0] owner_want[Banks];
  logic    [Owners-1:0] owner_pick[Banks];
  logic    [OwnerW-1:0] owner_idx [Banks];
  logic    [Chains-1:0] bank_pick [Banks];
  logic    [ChainW-1:0] pick_idx  [Banks];
  logic                 pick_any  [Banks];
  logic                 take_chain[Banks];
  logic    [Chains-1:0] picked;
  logic    [Chains-1:0] granted;

  for (genvar b = 0; b < Banks; b++) begin : g_slot
    logic [Chains-1:0] bank_want;
    logic [ChainW-1:0] owner_chain[Owners];

    always_comb begin
      for (int i = 0; i < Chains; i++) begin
        bank_want[i] = want[i] && (want_addr[i].bank == BankW'(b));
      end
    end

    assign slot_room[b]  = !slot_valid[b] || wk_gnt[b];
    assign take_chain[b] = slot_room[b] && pick_any[b];

    // Chain pick within each owner
    for (genvar o = 0; o < Owners; o++) begin : g_owner
      localparam int unsigned Base = dtm_pkg::walk_source_base(CFG, o);
      localparam int unsigned Owned = dtm_pkg::walk_source_chains(CFG, o);
      localparam int unsigned LocalW = dtm_pkg::clog2_min1(Owned);

      logic [ Owned-1:0] local_pick;
      logic [LocalW-1:0] local_idx;

      dtm_rr_arb #(
          .N(Owned)
      ) u_chain_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (bank_want[Base+:Owned]),
          .advance    (take_chain[b] && owner_pick[b][o]),
          .grant      (local_pick),
          .grant_idx  (local_idx),
          .grant_valid(owner_want[b][o])
      );

      assign bank_pick[b][Base+:Owned] = owner_pick[b][o] ? local_pick : '0;
      assign owner_chain[o]            = ChainW'(Base) + ChainW'(local_idx);
    end

    dtm_rr_arb #(
        .N(Owners)
    ) u_owner_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (owner_want[b]),
        .advance    (take_chain[b]),
        .grant      (owner_pick[b]),
        .grant_idx  (owner_idx[b]),
        .grant_valid(pick_any[b])
    );

    assign pick_idx[b] = owner_chain[owner_idx[b]];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid[b] <= 1'b0;
        slot_chain[b] <= '0;
        slot_idx[b]   <= '0;
      end else if (take_chain[b]) begin
        slot_valid[b] <= 1'b1;
        slot_chain[b] <= bank_pick[b];
        slot_idx[b]   <= pick_idx[b];
      end else if (wk_gnt[b]) begin
        slot_valid[b] <= 1'b0;
        slot_chain[b] <= '0;
      end
    end

    always_ff @(posedge clk) begin
      if (take_chain[b]) begin
        slot_req[b]      <= '0;
        slot_req[b].addr <= want_addr[pick_idx[b]];
        slot_req[b].free <= 1'b1;
        slot_req[b].src  <= chain_src[pick_idx[b]];
        slot_req[b].pg   <= chain_pg[pick_idx[b]];
      end
    end

    assign wk_req_valid[b] = slot_valid[b];
    assign wk_req[b]       = slot_req[b];
  end

  always_comb begin
    picked  = '0;
    granted = '0;
    for (int b = 0; b < Banks; b++) begin
      picked |= take_chain[b] ? bank_pick[b] : '0;
      granted |= wk_gnt[b] ? slot_chain[b] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // One-cell discards
  // ---------------------------------------------------------------------------
  // Each discard arrives exactly one cycle after the grant of its cell, and a
  // bank is granted at most once per cycle, so a bank never sees two at once
  // and no discard waits.

  logic                          release_pop  [Banks];
  logic                          release_read [Banks];
  logic                          release_walk [Banks];
  logic                          release_empty[Banks];
  logic                          release_full [Banks];
  logic      [ReleaseCountW-1:0] release_count[Banks];
  walk_job_t                     release_head [Banks];
  logic      [        Ports-1:0] single_hit   [Banks];

  for (genvar b = 0; b < Banks; b++) begin : g_single
    walk_job_t single_pick;

    always_comb begin
      single_pick = '0;
      for (int p = 0; p < Ports; p++) begin
        single_hit[b][p] = single_valid[p] && (single_job[p].head.bank == BankW'(b));
        if (single_hit[b][p]) begin
          single_pick = single_pick | single_job[p];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wk_free_valid[b] <= 1'b0;
      end else begin
        wk_free_valid[b] <= (single_hit[b] != '0) || release_walk[b];
      end
    end

    always_ff @(posedge clk) begin
      if (single_hit[b] != '0) begin
        wk_free[b]      <= '0;
        wk_free[b].addr <= single_pick.head;
        wk_free[b].free <= 1'b1;
        wk_free[b].src  <= single_pick.src;
        wk_free[b].pg   <= single_pick.pg;
      end else if (release_walk[b]) begin
        wk_free[b]      <= '0;
        wk_free[b].addr <= release_head[b].head;
        wk_free[b].free <= 1'b1;
        wk_free[b].src  <= release_head[b].src;
        wk_free[b].pg   <= release_head[b].pg;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One-cell releases
  // ---------------------------------------------------------------------------
  // The head goes to the read list in a cycle without a read free, else to
  // the walker-list register in a cycle without a discard. It stalls only
  // while the bank has both, which its rows bound.


  for (genvar b = 0; b < Banks; b++) begin : g_release
    assign rel_queue_ok[b] = !release_full[b];
    assign release_read[b] = !release_empty[b] && !read_free[b];
    assign release_walk[b] = !release_empty[b] && read_free[b] && (single_hit[b] == '0);
    assign release_pop[b]  = release_read[b] || release_walk[b];

    dtm_fifo #(
        .T    (walk_job_t),
        .DEPTH(ReleaseDepth)
    ) u_release (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (rel_single[b] && rel_ready[b]),
        .push_data(rel_job[b]),
        .pop      (release_pop[b]),
        .head     (release_head[b]),
        .empty    (release_empty[b]),
        .full     (release_full[b]),
        .count    (release_count[b])
    );

    always_comb begin
      rel_free[b]      = '0;
      rel_free[b].addr = release_head[b].head;
      rel_free[b].free = 1'b1;
      rel_free[b].src  = release_head[b].src;
      rel_free[b].pg   = release_head[b].pg;
    end

    assign rel_free_valid[b] = release_read[b];
  end

  // ---------------------------------------------------------------------------
  // Chain state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Chains; i++) begin
        chain_state[i] <= CHAIN_IDLE;
        chain_left[i]  <= '0;
      end
    end else begin
      for (int i = 0; i < Chains; i++) begin
        if (start[i]) begin
          chain_state[i] <= CHAIN_READY;
          chain_left[i]  <= chain_job[i].cells;
        end else if (picked[i]) begin
          chain_state[i] <= CHAIN_OFFERED;
        end else if (granted[i]) begin
          chain_state[i] <= (chain_left[i] == CellsW'(1)) ? CHAIN_IDLE : CHAIN_WAIT;
          chain_left[i]  <= chain_left[i] - 1'b1;
        end else if (ret_taken[i]) begin
          chain_state[i] <= ret_last[i] ? CHAIN_IDLE : CHAIN_READY;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Chains; i++) begin
      if (start[i]) begin
        chain_addr[i] <= chain_job[i].head;
        chain_src[i]  <= chain_job[i].src;
        chain_pg[i]   <= chain_job[i].pg;
      end else if (ret_taken[i]) begin
        chain_addr[i] <= ret_next[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Job bookkeeping
  int unsigned              jobs_taken;
  int unsigned              jobs_done;
  int unsigned              jobs_entering;
  int unsigned              jobs_ending;
  int unsigned              jobs_queued;
  int unsigned              jobs_running;
  int unsigned              jobs_offered;
  int unsigned              bank_grants;
  logic        [CellsW-1:0] job_cells     [Chains];
  logic        [CellsW-1:0] job_freed     [Chains];
  logic        [Chains-1:0] grant_hist    [ReturnLat];

  always_comb begin
    jobs_entering = 0;
    jobs_ending   = 0;
    jobs_queued   = 0;
    jobs_running  = 0;
    jobs_offered  = 0;
    bank_grants   = 0;
    for (int p = 0; p < Ports; p++) begin
      jobs_entering += int'(walk_valid[p] && walk_ready[p]);
      jobs_entering += int'(single_valid[p]);
    end
    for (int b = 0; b < Banks; b++) begin
      jobs_entering += int'(rel_valid[b] && rel_ready[b]);
      jobs_offered += int'(wk_free_valid[b]);
      jobs_ending += int'(wk_free_valid[b]);
      jobs_queued += int'(release_count[b]);
      jobs_ending += int'(rel_free_valid[b]);
      bank_grants += int'(wk_gnt[b]);
    end
    for (int s = 0; s < Sources; s++) begin
      jobs_ending += int'(src_take[s] && src_empty[s]);
    end
    for (int i = 0; i < Chains; i++) begin
      jobs_running += int'(chain_state[i] != CHAIN_IDLE);
      jobs_ending += int'(granted[i] && chain_left[i] == CellsW'(1));
      jobs_ending += int'(ret_taken[i] && ret_last[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_taken <= 0;
      jobs_done  <= 0;
      for (int h = 0; h < ReturnLat; h++) begin
        grant_hist[h] <= '0;
      end
      for (int i = 0; i < Chains; i++) begin
        job_cells[i] <= '0;
        job_freed[i] <= '0;
      end
    end else begin
      jobs_taken <= jobs_taken + jobs_entering;
      jobs_done <= jobs_done + jobs_ending;
      grant_hist[0] <= granted;
      for (int h = 1; h < ReturnLat; h++) begin
        grant_hist[h] <= grant_hist[h-1];
      end
      for (int i = 0; i < Chains; i++) begin
        if (start[i]) begin
          job_cells[i] <= chain_job[i].cells;
          job_freed[i] <= '0;
        end else if (granted[i]) begin
          job_freed[i] <= job_freed[i] + 1'b1;
        end
      end
    end
  end

  a_jobs_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobs_taken == jobs_done + jobs_queued + jobs_running + jobs_offered)
  else $error("walker lost or duplicated a job");

  a_slot_chains_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(granted) == bank_grants)
  else $error("walker grants on two banks went to one chain");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (start & ~chain_idle) == '0)
  else $error("walker job started on a busy chain");

  // A source's chain job waits only while every chain of that source is busy
  logic source_idle[Sources];

  for (genvar s = 0; s < Sources; s++) begin : g_source_checks
    localparam int unsigned Base = dtm_pkg::walk_source_base(CFG, s);
    localparam int unsigned Owned = dtm_pkg::walk_source_chains(CFG, s);

    always_comb begin
      source_idle[s] = 1'b0;
      for (int c = 0; c < Owned; c++) begin
        source_idle[s] |= (chain_state[Base+c] == CHAIN_IDLE);
      end
    end

    a_take_valid :
    assert property (@(posedge clk) disable iff (!rst_n) src_take[s] |-> src_valid[s])
    else $error("walker took a job without valid from source %0d", s);

    a_start_onehot :
    assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(start[Base+:Owned]))
    else $error("source %0d started a job on two chains", s);
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank_checks
    logic        [$bits(rd_req_t)-1:0] req_bits;
    logic        [$bits(rd_req_t)-1:0] req_last;
    logic                              req_waiting;
    logic                              slot_holds_chain;
    logic                              slot_one;
    logic                              gnt_seen        [ReturnLat];
    int unsigned                       singles;
    logic                              single_seen;
    cell_id_t                          single_head;
    logic        [          PortW-1:0] single_src;
    logic        [  dtm_pkg::PG_W-1:0] single_pg;
    cell_id_t                          head_last;
    logic        [          PortW-1:0] src_last;
    logic        [  dtm_pkg::PG_W-1:0] pg_last;
    logic                              walk_seen;
    walk_job_t                         walk_last;
    int unsigned                       head_wait;

    assign req_bits = wk_req[b];
    assign slot_one = $onehot(slot_chain[b]);
    assign slot_holds_chain = slot_one && slot_chain[b][slot_idx[b]]
        && chain_state[slot_idx[b]] == CHAIN_OFFERED;

    // One-cell discards of this bank as the ports offered them. The free is
    // checked against this copy rather than single_pick, which also loads
    // wk_free.
    always_comb begin
      singles     = 0;
      single_head = '0;
      single_src  = '0;
      single_pg   = '0;
      for (int p = 0; p < Ports; p++) begin
        if (single_valid[p] && single_job[p].head.bank == BankW'(b)) begin
          singles++;
          single_head = single_job[p].head;
          single_src  = single_job[p].src;
          single_pg   = single_job[p].pg;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_waiting <= 1'b0;
        single_seen <= 1'b0;
        walk_seen   <= 1'b0;
        head_wait   <= 0;
        for (int h = 0; h < ReturnLat; h++) begin
          gnt_seen[h] <= 1'b0;
        end
      end else begin
        gnt_seen[0] <= wk_gnt[b];
        for (int h = 1; h < ReturnLat; h++) begin
          gnt_seen[h] <= gnt_seen[h-1];
        end
        req_waiting <= wk_req_valid[b] && !wk_gnt[b];
        single_seen <= (singles != 0);
        walk_seen   <= release_walk[b];
        head_wait   <= (release_empty[b] || release_pop[b]) ? 0 : head_wait + 1;
      end
    end

    always_ff @(posedge clk) begin
      req_last  <= req_bits;
      head_last <= single_head;
      src_last  <= single_src;
      pg_last   <= single_pg;
      walk_last <= release_head[b];
    end

    a_gnt_has_req :
    assert property (@(posedge clk) disable iff (!rst_n) wk_gnt[b] |-> wk_req_valid[b])
    else $error("walker granted on bank %0d without a request", b);

    a_req_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        wk_req_valid[b] |-> wk_req[b].addr.bank == BankW'(b))
    else $error("walker request on bank %0d names bank %0d", b, wk_req[b].addr.bank);

    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_waiting |-> wk_req_valid[b] && req_bits == req_last)
    else $error("walker request on bank %0d changed before its grant", b);

    a_slot_chain :
    assert property (@(posedge clk) disable iff (!rst_n) wk_req_valid[b] |-> slot_holds_chain)
    else $error("walker slot of bank %0d does not hold its chain", b);

    a_req_tag :
    assert property (@(posedge clk) disable iff (!rst_n) wk_req_valid[b] |-> wk_req[b].tag == '0)
    else $error("walker request on bank %0d carries tag %0d", b, wk_req[b].tag);

    a_bank_return :
    assert property (@(posedge clk) disable iff (!rst_n) ptr_valid[b] == gnt_seen[ReturnLat-1])
    else $error("pointer return of bank %0d does not follow its walker grant", b);

    a_release_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        rel_valid[b] && rel_single[b] |-> rel_job[b].head.bank == BankW'(b))
    else $error("one-cell release job of bank %0d names bank %0d", b, rel_job[b].head.bank);

    // A chain release waits only while the bank's own chains are busy and the
    // pool is full or starts another bank's job
    a_release_refused_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        rel_valid[b] && !rel_single[b] && !rel_ready[b] |-> !source_idle[Ports+b]
        && (pool_idle == '0 || pool_asked && !pool_grant[b]))
    else $error("chain release of bank %0d refused while a chain is idle for it", b);

    a_pool_own_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        pool_take && pool_grant[b] |-> !source_idle[Ports+b])
    else $error("bank %0d took a pool chain with a chain of its own idle", b);

    // Round robin of the pool over the banks that ask it
    int unsigned pool_passed;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pool_passed <= 0;
      end else if (!pool_want[b] || pool_take && pool_grant[b]) begin
        pool_passed <= 0;
      end else if (pool_take) begin
        pool_passed <= pool_passed + 1;
      end
    end

    a_pool_wait :
    assert property (@(posedge clk) disable iff (!rst_n) pool_passed < Banks)
    else $error("bank %0d passed over by %0d pool starts", b, pool_passed);

    // Round robin of the slot over the owners. An owner with a chain waiting
    // for the bank sees at most Owners - 1 refills of other owners.
    int unsigned slot_passed[Owners];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int o = 0; o < Owners; o++) begin
          slot_passed[o] <= 0;
        end
      end else begin
        for (int o = 0; o < Owners; o++) begin
          if (!owner_want[b][o] || take_chain[b] && owner_pick[b][o]) begin
            slot_passed[o] <= 0;
          end else if (take_chain[b]) begin
            slot_passed[o] <= slot_passed[o] + 1;
          end
        end
      end
    end

    for (genvar o = 0; o < Owners; o++) begin : g_owner_wait
      a_slot_wait :
      assert property (@(posedge clk) disable iff (!rst_n) slot_passed[o] < Owners)
      else $error("owner %0d waited %0d refills of bank %0d", o, slot_passed[o], b);
    end

    // One discard per bank and cycle, and one free per discard
    a_single_once :
    assert property (@(posedge clk) disable iff (!rst_n) singles <= 1)
    else $error("bank %0d offered %0d one-cell discards in one cycle", b, singles);

    a_free_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        wk_free_valid[b] == (single_seen || walk_seen) && !(single_seen && walk_seen))
    else $error("one-cell free on bank %0d does not follow its job", b);

    a_free_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        single_seen |-> wk_free[b].addr == head_last && wk_free[b].addr.bank == BankW'(b)
        && wk_free[b].free && wk_free[b].tag == '0 && wk_free[b].src == src_last
        && wk_free[b].pg == pg_last)
    else
      $error(
          "one-cell free on bank %0d is %0d/%0d src %0d pg %0d, job %0d/%0d src %0d pg %0d",
          b,
          wk_free[b].addr.bank,
          wk_free[b].addr.row,
          wk_free[b].src,
          wk_free[b].pg,
          head_last.bank,
          head_last.row,
          src_last,
          pg_last
      );

    // Release frees
    a_release_walk_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        walk_seen |-> wk_free[b].addr == walk_last.head && wk_free[b].free && wk_free[b].tag == '0
        && wk_free[b].src == walk_last.src && wk_free[b].pg == walk_last.pg
        && walk_last.cells == dtm_pkg::CELLS_W'(1))
    else $error("release free on the walker list of bank %0d does not match its job", b);

    // The head stalls only while the bank has a read free and a discard in
    // every cycle, which needs a distinct row of the bank per cycle.
    a_release_head_wait :
    assert property (@(posedge clk) disable iff (!rst_n) head_wait < CFG.bank_rows)
    else $error("release head of bank %0d waited %0d cycles", b, head_wait);

    a_release_free_slot :
    assert property (@(posedge clk) disable iff (!rst_n) rel_free_valid[b] |-> !read_free[b])
    else $error("release free on bank %0d meets a read free", b);

    a_release_free_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        rel_free_valid[b] |-> rel_free[b].addr.bank == BankW'(b) && rel_free[b].free
        && rel_free[b].tag == '0)
    else $error("release free on bank %0d names bank %0d", b, rel_free[b].addr.bank);
  end

  for (genvar p = 0; p < Ports; p++) begin : g_port_checks
    a_port_chain_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        walk_valid[p] |-> walk_job[p].cells != CellsW'(1))
    else $error("port %0d sent a one-cell job on the chain path", p);

    a_single_one_cell :
    assert property (@(posedge clk) disable iff (!rst_n)
        single_valid[p] |-> single_job[p].cells == CellsW'(1))
    else $error("port %0d one-cell discard names %0d cells", p, single_job[p].cells);

    a_port_refused_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        walk_valid[p] && !walk_ready[p] |-> !source_idle[p])
    else $error("port %0d chain job refused while a chain of the port is idle", p);
  end

  for (genvar i = 0; i < Chains; i++) begin : g_chain_checks
    logic [Banks-1:0] offered_on;
    logic             offered_one;

    always_comb begin
      for (int b = 0; b < Banks; b++) begin
        offered_on[b] = slot_valid[b] && slot_chain[b][i];
      end
    end

    assign offered_one = $onehot0(offered_on);

    a_offered_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        (chain_state[i] == CHAIN_OFFERED) == (offered_on != '0) && offered_one)
    else $error("chain %0d offered on %0d banks", i, $countones(offered_on));

    a_return_follows_grant :
    assert property (@(posedge clk) disable iff (!rst_n) ret_valid[i] == grant_hist[ReturnLat-1][i])
    else $error("chain %0d pointer return does not follow its grant", i);

    a_one_return :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ret_hit[i]))
    else $error("two pointer returns for chain %0d in one cycle", i);

    a_count_ends_at_flag :
    assert property (@(posedge clk) disable iff (!rst_n) ret_stale[i] |-> ret_last[i])
    else $error("chain %0d reached its cell count on a cell without the last flag", i);

    a_cells_per_job :
    assert property (@(posedge clk) disable iff (!rst_n) granted[i] |-> job_freed[i] < job_cells[i])
    else $error("chain %0d freed more cells than its job holds", i);

    a_start_chain_job :
    assert property (@(posedge clk) disable iff (!rst_n) start[i] |-> chain_job[i].cells > CellsW'(1))
    else $error("chain %0d started on a job of %0d cells", i, chain_job[i].cells);
  end

  a_pool_start_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start[PoolBase+:PoolChains]))
  else $error("walker started two pool chains in one cycle");

  initial begin
    assert (Chains == dtm_pkg::walk_source_base(CFG, Sources) + PoolChains)
    else $fatal(1, "walker chains do not match the chains of the sources");
  end
`endif

endmodule
