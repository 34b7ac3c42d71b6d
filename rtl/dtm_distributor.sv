// =============================================================================
// dtm_distributor.sv : bank choice, free-row lists and link writes
// =============================================================================

module dtm_distributor #(
    parameter  dtm_pkg::cfg_t CFG        = dtm_pkg::FULL_CFG,
    parameter  type           wr_req_t   = logic,
    parameter  type           cell_id_t  = logic,
    parameter  type           bank_wr_t  = logic,
    parameter  type           link_wr_t  = logic,
    parameter  type           bank_rd_t  = logic,
    parameter  type           rd_req_t   = logic,
    localparam int unsigned   Ports      = CFG.ports,
    localparam int unsigned   Banks      = CFG.banks,
    localparam int unsigned   CellCountW = dtm_pkg::cell_count_w(CFG)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      wr_req_valid  [Ports],
    input  wr_req_t                   wr_req        [Ports],
    output logic                      wr_gnt_valid  [Ports],
    output cell_id_t                  wr_gnt_cell   [Ports],
    output bank_wr_t                  bank_wr       [Banks],
    output link_wr_t                  link_wr       [Banks],
    input  bank_rd_t                  bank_rd       [Banks],
    input  logic                      wk_free_valid [Banks],
    input  rd_req_t                   wk_free       [Banks],
    input  logic                      rel_free_valid[Banks],
    input  rd_req_t                   rel_free      [Banks],
    output logic     [CellCountW-1:0] free_cells
);

  localparam int unsigned Rows = CFG.bank_rows;
  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned BankW = dtm_pkg::bank_w(CFG);
  localparam int unsigned RowW = dtm_pkg::row_w(CFG);
  localparam int unsigned OccW = $clog2(Rows + 1);
  localparam int unsigned RankW = $clog2(((Ports > Banks) ? Ports : Banks) + 1);
  localparam int unsigned CountN = (Ports > Banks) ? Ports : Banks;
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned SpreadCells = (Banks / 2 < 7) ? Banks / 2 : 7;

  if (Banks < Ports) begin : g_config_check
    $error("dtm_distributor needs at least as many banks as ports");
  end

  // Population count as a balanced tree of adders. The ranks are on the
  // grant path, and a plain count is mapped as a carry chain across all bits.
  function automatic logic [RankW-1:0] count_ones(logic [CountN-1:0] bits);
    logic [RankW-1:0] partial[CountN];
    for (int i = 0; i < CountN; i++) begin
      partial[i] = RankW'(bits[i]);
    end
    for (int width = 1; width < CountN; width = width * 2) begin
      for (int i = 0; i + width < CountN; i = i + 2 * width) begin
        partial[i] = partial[i] + partial[i+width];
      end
    end
    return partial[0];
  endfunction

  // Population count in one-hot form, as a tree of one-hot sums. It is
  // shallower than the adder tree, and the rank compare becomes an AND-OR.
  function automatic logic [CountN:0] count_onehot(logic [CountN-1:0] bits);
    logic [CountN:0] partial[CountN];
    logic [CountN:0] sum;
    for (int i = 0; i < CountN; i++) begin
      partial[i]    = '0;
      partial[i][0] = !bits[i];
      partial[i][1] = bits[i];
    end
    for (int width = 1; width < CountN; width = width * 2) begin
      for (int i = 0; i + width < CountN; i = i + 2 * width) begin
        sum = '0;
        for (int low = 0; low <= width; low++) begin
          for (int high = 0; high <= width && low + high <= CountN; high++) begin
            sum[low+high] = sum[low+high] | (partial[i][low] & partial[i+width][high]);
          end
        end
        partial[i] = sum;
      end
    end
    return partial[0];
  endfunction

  // ===========================================================================
  // Bank free lists
  // ===========================================================================

  logic [Banks-1:0] bank_pop;
  logic [Banks-1:0] bank_avail;
  logic [Banks-1:0] bank_avail_two;
  logic [ RowW-1:0] bank_head  [Banks];
  logic [ OccW-1:0] bank_occ   [Banks];
  logic [Banks-1:0] bank_read_free;
  logic [Banks-1:0] bank_free;
  logic [ RowW-1:0] bank_free_row[Banks];
  logic [Banks-1:0] bank_walk_free;

  // A release free comes only in a cycle without a read free of its bank, so
  // both share the read list
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign bank_read_free[bank] = bank_rd[bank].valid && bank_rd[bank].free;
    assign bank_free[bank]      = bank_read_free[bank] || rel_free_valid[bank];
    assign bank_free_row[bank]  = bank_read_free[bank] ? bank_rd[bank].row : rel_free[bank].addr.row;
    assign bank_walk_free[bank] = wk_free_valid[bank];

    dtm_distributor_bank #(
        .Rows         (Rows),
        .PrefetchDepth(PrefetchDepth)
    ) u_bank (
        .clk            (clk),
        .rst_n          (rst_n),
        .pop            (bank_pop[bank]),
        .committed      (bank_wr[bank].valid),
        .free_valid     (bank_free[bank]),
        .free_row       (bank_free_row[bank]),
        .walk_free_valid(bank_walk_free[bank]),
        .walk_free_row  (wk_free[bank].addr.row),
        .avail          (bank_avail[bank]),
        .avail_two      (bank_avail_two[bank]),
        .head_row       (bank_head[bank]),
        .occupancy      (bank_occ[bank])
    );
  end

  // ===========================================================================
  // Bank ranking
  // ===========================================================================
  // bank_ahead[b][i] is set when bank i ranks ahead of bank b. Occupancy is
  // compared one stage ahead of the match, which then sees grants and frees
  // up to two cycles late. Ties go to the lower bank number.

  logic [Banks-1:0] bank_ahead  [Banks];
  logic [Banks-1:0] bank_before [Banks];
  logic [Banks-1:0] bank_recent;
  logic [Banks-1:0] bank_ct_write;
  logic [Banks-1:0] bank_ct_write_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < Banks; bank++) begin
        bank_ahead[bank] <= '0;
      end
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        for (int other = 0; other < Banks; other++) begin
          bank_ahead[bank][other] <= (bank_occ[other] < bank_occ[bank]) ||
                                     ((bank_occ[other] == bank_occ[bank]) && (other < bank));
        end
      end
    end
  end

  // Banks given a cut-through cell in the previous cycle go behind the others
  // The rule reads a flop loaded with the bank writes, so it adds one gate
  // level to the flop-driven bank side and stays off the request ranks. Only
  // cut-through cells count, because only their reads follow the writes.
  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      bank_recent[bank] = bank_ct_write[bank];
    end
    for (int bank = 0; bank < Banks; bank++) begin
      for (int other = 0; other < Banks; other++) begin
        bank_before[bank][other] = (bank_recent[other] == bank_recent[bank]) ?
            bank_ahead[bank][other] : bank_recent[bank];
      end
    end
  end

  // ===========================================================================
  // Port order
  // ===========================================================================
  // port_ahead[p][q] is set when port q comes before port p in this cycle's
  // order. The order rotates by one port every cycle, which is a diagonal
  // shift of the matrix.

  logic [Ports-1:0] port_ahead[Ports];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        for (int other = 0; other < Ports; other++) begin
          port_ahead[port][other] <= (other < port);
        end
      end
    end else begin
      for (int port = 0; port < Ports; port++) begin
        for (int other = 0; other < Ports; other++) begin
          port_ahead[port][other] <= port_ahead[(port+Ports-1)%Ports][(other+Ports-1)%Ports];
        end
      end
    end
  end

  // ===========================================================================
  // Spreading
  // ===========================================================================
  // Every cell after the first avoids the banks of its packet's latest
  // SpreadCells cells. A spread request (a multicast cell after the first, a
  // withheld cell or a cell holding a reservation) is not ranked. Port p is
  // offered the OfferLevels banks (p + t), (p + t + 2) and so on in cycle t.
  // Offers are taken level by level, and within one level every port is
  // offered a different bank, so a waiting request reserves the first allowed
  // offer that no port took at a lower level. A ranked cell after the first
  // reserves beside its rank and drops the reservation when its rank is
  // granted. A reservation is granted the next cycle and keeps the bank out
  // of the rank match, so no search over ports is needed.

  localparam int unsigned OfferLevels = (Banks > 2) ? Banks / 2 : 1;

  logic [      Ports-1:0] spread_req;
  logic [      BankW-1:0] history_bank [Ports] [SpreadCells];
  logic [SpreadCells-1:0] history_valid[Ports];
  logic [      Banks-1:0] spread_mask  [Ports];
  logic [      Banks-1:0] offer_base;
  logic [      Ports-1:0] resv_wait;
  logic [      Ports-1:0] resv_take;
  logic [      Banks-1:0] resv_pick    [Ports];
  logic [      Ports-1:0] resv_valid;
  logic [      Banks-1:0] resv_bank    [Ports];
  logic [      Banks-1:0] offer_pick   [Ports];
  logic [      Banks-1:0] claim_mask;
  logic [      Ports-1:0] req_apart;
  logic [      Ports-1:0] port_gnt;
  logic [      Ports-1:0] withheld;
  logic [      Ports-1:0] apart_waived;
  logic [      Ports-1:0] resv_ct;
  logic [      Ports-1:0] resv_hold;
  logic [      Ports-1:0] hold_next;
  logic [      Banks-1:0] ct_claim_mask;
  logic [      Banks-1:0] hold_mask;
  logic [      Banks-1:0] offer_allowed[Ports];

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      spread_mask[port] = '0;
      for (int age = 0; age < SpreadCells; age++) begin
        if (history_valid[port][age]) begin
          spread_mask[port][history_bank[port][age]] = 1'b1;
        end
      end
    end
  end

  // A stored cell is not kept apart while no allowed bank holds two
  // prefetched rows, because it could then wait for as long as the other
  // banks stay full. The waiver is registered, a cycle late, to keep the
  // prefetch counts off the request ranks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apart_waived <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        apart_waived[port] <= ((bank_avail_two & ~spread_mask[port]) == '0);
      end
    end
  end

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      req_apart[port]  = !wr_req[port].first && !apart_waived[port];
      spread_req[port] = (wr_req[port].mcast && !wr_req[port].first) ||
                         (withheld[port] && !apart_waived[port]) || resv_valid[port];
      resv_wait[port]  = wr_req_valid[port] && !wr_gnt_valid[port] && !resv_valid[port] &&
                         (spread_req[port] || req_apart[port]);
    end
  end

  // Cut-through gap
  // A cut-through reservation whose bank took a cut-through cell in the
  // previous cycle is held for one cycle and keeps its bank, which no other
  // request may reserve meanwhile, but is not granted. A cut-through request is not offered, and
  // does not fill, a bank that a cut-through reservation claims, because its
  // own reservation would write that bank in the next cycle. Both masks come
  // from flops, so neither the offer levels nor the ranks start later.
  always_comb begin
    ct_claim_mask = '0;
    hold_mask     = '0;
    for (int port = 0; port < Ports; port++) begin
      if (resv_valid[port] && resv_ct[port]) ct_claim_mask = ct_claim_mask | resv_bank[port];
      if (resv_hold[port]) hold_mask = hold_mask | resv_bank[port];
    end
    for (int port = 0; port < Ports; port++) begin
      offer_allowed[port] = wr_req[port].ct ? ~(spread_mask[port] | ct_claim_mask) :
                                              ~(spread_mask[port] | hold_mask);
    end
  end

  // Offer slots
  // Slot s holds port (s - t) mod Banks, so slot s is offered bank
  // (s + 2k) mod Banks at level k whatever the cycle. The port vectors are
  // rotated into the slots once and the picks rotated back once, which keeps
  // the levels to a few gates each.
  logic [Banks-1:0] slot_wait;
  logic [Banks-1:0] slot_allowed[Banks];
  logic [Banks-1:0] slot_left   [OfferLevels+1];
  logic [Banks-1:0] bank_left   [OfferLevels+1];
  logic [Banks-1:0] slot_take   [OfferLevels];
  logic [Banks-1:0] slot_pick   [Banks];

  always_comb begin
    for (int slot = 0; slot < Banks; slot++) begin
      slot_wait[slot]    = 1'b0;
      slot_allowed[slot] = '0;
      for (int port = 0; port < Ports; port++) begin
        if (offer_base[(slot+Banks-port)%Banks]) begin
          slot_wait[slot]    = slot_wait[slot] | resv_wait[port];
          slot_allowed[slot] = slot_allowed[slot] | offer_allowed[port];
        end
      end
      slot_allowed[slot] = slot_allowed[slot] & bank_avail_two;
    end
  end

  // Level chain
  always_comb begin
    slot_left[0] = slot_wait;
    bank_left[0] = '1;
    for (int level = 0; level < OfferLevels; level++) begin
      for (int slot = 0; slot < Banks; slot++) begin
        slot_take[level][slot] = slot_left[level][slot] &&
                                 slot_allowed[slot][(slot+2*level)%Banks] &&
                                 bank_left[level][(slot+2*level)%Banks];
      end
      for (int slot = 0; slot < Banks; slot++) begin
        slot_left[level+1][slot] = slot_left[level][slot] && !slot_take[level][slot];
        bank_left[level+1][(slot+2*level)%Banks] = bank_left[level][(slot+2*level)%Banks] &&
                                                   !slot_take[level][slot];
      end
    end
    for (int slot = 0; slot < Banks; slot++) begin
      slot_pick[slot] = '0;
      for (int level = 0; level < OfferLevels; level++) begin
        slot_pick[slot][(slot+2*level)%Banks] = slot_take[level][slot];
      end
    end
  end

  // Picks back to the ports
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      offer_pick[port] = '0;
      for (int slot = 0; slot < Banks; slot++) begin
        if (offer_base[(slot+Banks-port)%Banks]) begin
          offer_pick[port] = offer_pick[port] | slot_pick[slot];
        end
      end
    end
  end

  // Fill by occupancy
  // A waiting stored or cut-through cell reserves the least-occupied bank it
  // may use that holds two prefetched rows, unless another port took that
  // bank as its offer or a waiting cell ahead in port order wants it too, and
  // then it reserves its own offer. The wanted banks and their overlaps come
  // from flops, so only a bank check and a select follow the offer levels.
  // Occupancy alone orders the banks, because the spreading rule covers the
  // ranked writes of one cycle.
  logic [Ports-1:0] fill_wait;
  logic [Banks-1:0] fill_free [Ports];
  logic [Banks-1:0] fill_want [Ports];
  logic [Ports-1:0] fill_same [Ports];
  logic [Ports-1:0] fill_clash;
  logic [Ports-1:0] fill_ok;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      fill_wait[port] = resv_wait[port] && !(wr_req[port].mcast && !wr_req[port].first);
      fill_free[port] = offer_allowed[port] & bank_avail_two;
      for (int bank = 0; bank < Banks; bank++) begin
        fill_want[port][bank] = fill_free[port][bank] &&
                                ((fill_free[port] & bank_ahead[bank]) == '0);
      end
    end
    for (int port = 0; port < Ports; port++) begin
      for (int other = 0; other < Ports; other++) begin
        fill_same[port][other] = port_ahead[port][other] &&
                                 ((fill_want[other] & fill_want[port]) != '0);
      end
      fill_clash[port] = (fill_same[port] & fill_wait) != '0;
      fill_ok[port]    = fill_wait[port] && !fill_clash[port] &&
                         ((fill_want[port] & (bank_left[OfferLevels] | offer_pick[port])) != '0);
      resv_pick[port]  = fill_ok[port] ? fill_want[port] : offer_pick[port];
      resv_take[port]  = fill_ok[port] || (offer_pick[port] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_base <= Banks'(1);
      for (int port = 0; port < Ports; port++) begin
        resv_valid[port] <= 1'b0;
        resv_bank[port]  <= '0;
        resv_ct[port]    <= 1'b0;
        resv_hold[port]  <= 1'b0;
      end
    end else begin
      offer_base <= {offer_base[Banks-2:0], offer_base[Banks-1]};
      for (int port = 0; port < Ports; port++) begin
        resv_valid[port] <= (resv_take[port] && !port_gnt[port]) || resv_hold[port];
        resv_bank[port]  <= resv_hold[port] ? resv_bank[port] : resv_pick[port];
        resv_ct[port]    <= wr_req[port].ct;
        resv_hold[port]  <= hold_next[port];
      end
    end
  end

  always_comb begin
    claim_mask = '0;
    for (int port = 0; port < Ports; port++) begin
      if (resv_valid[port]) begin
        claim_mask = claim_mask | resv_bank[port];
      end
    end
  end

  // Banks of the packet's latest cells, restarted by every first cell
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        history_valid[port] <= '0;
        for (int age = 0; age < SpreadCells; age++) begin
          history_bank[port][age] <= '0;
        end
      end
    end else begin
      for (int port = 0; port < Ports; port++) begin
        if (wr_gnt_valid[port]) begin
          for (int age = 1; age < SpreadCells; age++) begin
            history_bank[port][age]  <= history_bank[port][age-1];
            history_valid[port][age] <= history_valid[port][age-1] && !wr_req[port].first;
          end
          history_bank[port][0]  <= wr_gnt_cell[port].bank;
          history_valid[port][0] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Request side
  // ===========================================================================

  logic [Ports-1:0] req_active;
  logic [Ports-1:0] req_link;
  logic [Ports-1:0] link_lose;
  logic [Ports-1:0] req_eligible;
  logic [Ports-1:0] req_ranked;
  logic [RankW-1:0] req_rank[Ports];
  logic [ CountN:0] req_rank_onehot[Ports];

  // A port granted last cycle still shows the old request, so it sits out.
  // A spread request goes only with its reservation.
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      req_active[port] = wr_req_valid[port] && !wr_gnt_valid[port] &&
                         (!spread_req[port] || resv_valid[port]);
      req_link[port] = req_active[port] && wr_req[port].prev_valid;
    end
  end

  // Link bank arbitration in port order
  // The link bank of a request is the bank of the port's last granted cell,
  // taken from the history flops rather than from prev. Its compare with
  // every other port, ANDed with the port order, is registered from the next
  // history and order, so only the requests remain on the request path.
  logic [BankW-1:0] link_bank_next[Ports];
  logic [Ports-1:0] link_ahead    [Ports];

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      link_bank_next[port] = wr_gnt_valid[port] ? wr_gnt_cell[port].bank : history_bank[port][0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        for (int other = 0; other < Ports; other++) begin
          link_ahead[port][other] <= (other < port);
        end
      end
    end else begin
      for (int port = 0; port < Ports; port++) begin
        for (int other = 0; other < Ports; other++) begin
          link_ahead[port][other] <= port_ahead[(port+Ports-1)%Ports][(other+Ports-1)%Ports] &&
                                     (link_bank_next[other] == link_bank_next[port]);
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      link_lose[port] = 1'b0;
      for (int other = 0; other < Ports; other++) begin
        if (req_link[other] && link_ahead[port][other]) begin
          link_lose[port] = 1'b1;
        end
      end
      req_eligible[port] = req_active[port] && !(req_link[port] && link_lose[port]);
      req_ranked[port]   = req_eligible[port] && !spread_req[port];
    end
  end

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      req_rank[port]        = count_ones(CountN'(req_ranked & port_ahead[port]));
      req_rank_onehot[port] = count_onehot(CountN'(req_ranked & port_ahead[port]));
    end
  end

  // ===========================================================================
  // Bank side
  // ===========================================================================
  // The bank side comes from flops only, so the cell at every rank is formed
  // while the request ranks are still being counted.

  logic     [Banks-1:0] bank_open;
  logic     [RankW-1:0] bank_rank  [Banks];
  logic     [ CountN:0] bank_rank_onehot[Banks];
  logic     [Banks-1:0] bank_at_rank[Banks];
  logic     [RankW-1:0] open_count;
  cell_id_t             rank_cell  [Banks];

  assign bank_open  = bank_avail & ~claim_mask;
  assign open_count = count_ones(CountN'(bank_open));

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      bank_rank[bank] = count_ones(CountN'(bank_open & bank_before[bank]));
    end
  end

  // Ranks in one-hot form for the match, binary for the assertions
  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      bank_rank_onehot[bank] = count_onehot(CountN'(bank_open & bank_before[bank]));
      for (int rank = 0; rank < Banks; rank++) begin
        bank_at_rank[bank][rank] = bank_open[bank] && bank_rank_onehot[bank][rank];
      end
    end
  end

  always_comb begin
    for (int rank = 0; rank < Banks; rank++) begin
      rank_cell[rank] = '0;
      for (int bank = 0; bank < Banks; bank++) begin
        if (bank_at_rank[bank][rank]) begin
          rank_cell[rank].bank = rank_cell[rank].bank | BankW'(bank);
          rank_cell[rank].row  = rank_cell[rank].row | bank_head[bank];
        end
      end
    end
  end

  // ===========================================================================
  // Match
  // ===========================================================================
  // The k-th ranked port in port order takes the k-th open bank in rank
  // order. A spread request that won its link bank takes its reserved bank
  // unless the reservation is held. A held reservation still takes part in
  // the link arbitration, because gating it there lengthened the request side.
  // The ranks are dense, so the ranked ports take exactly the banks whose
  // rank is below the count of ranked ports.

  logic     [Banks-1:0] match        [Ports];
  logic     [Banks-1:0] rank_hit     [Ports];
  logic     [Banks-1:0] rank_kept    [Ports];
  logic     [Ports-1:0] spread_gnt;
  logic     [RankW-1:0] ranked_count;
  logic     [Ports-1:0] req_withheld;
  cell_id_t             port_cell    [Ports];
  cell_id_t             spread_cell  [Ports];
  cell_id_t             ranked_cell  [Ports];
  bank_wr_t             bank_wr_d    [Banks];
  link_wr_t             link_wr_d    [Banks];

  assign ranked_count = count_ones(CountN'(req_ranked));

  // A ranked cell after the first is withheld when the bank at its rank holds
  // one of its packet's latest cells. The rule is ANDed into the match per
  // bank from the history flops, so it adds no gate after the rank compare.
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      for (int bank = 0; bank < Banks; bank++) begin
        rank_hit[port][bank]  = (bank_at_rank[bank] & req_rank_onehot[port][Banks-1:0]) != '0;
        rank_kept[port][bank] = !(req_apart[port] && spread_mask[port][bank]);
      end
      req_withheld[port] = req_ranked[port] && ((rank_hit[port] & ~rank_kept[port]) != '0);
    end
  end

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      for (int bank = 0; bank < Banks; bank++) begin
        match[port][bank] = (req_ranked[port] && rank_hit[port][bank] && rank_kept[port][bank]) ||
                            (req_eligible[port] && spread_req[port] && !resv_hold[port] &&
                             resv_bank[port][bank]);
      end
    end
  end

  // Cell of each port, picked by its rank or its reservation
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      spread_gnt[port]  = req_eligible[port] && spread_req[port] && !resv_hold[port];
      spread_cell[port] = '0;
      for (int bank = 0; bank < Banks; bank++) begin
        if (resv_bank[port][bank]) begin
          spread_cell[port].bank = spread_cell[port].bank | BankW'(bank);
          spread_cell[port].row  = spread_cell[port].row | bank_head[bank];
        end
      end
      port_gnt[port]  = spread_gnt[port] ||
                        (req_ranked[port] && ((rank_hit[port] & rank_kept[port]) != '0));
      ranked_cell[port] = '0;
      for (int rank = 0; rank < Banks; rank++) begin
        if (req_rank_onehot[port][rank]) begin
          ranked_cell[port].bank = ranked_cell[port].bank | rank_cell[rank].bank;
          ranked_cell[port].row  = ranked_cell[port].row | rank_cell[rank].row;
        end
      end
      port_cell[port] = spread_req[port] ? spread_cell[port] : ranked_cell[port];
    end
  end

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      bank_pop[bank] = 1'b0;
      for (int port = 0; port < Ports; port++) begin
        bank_pop[bank] = bank_pop[bank] | match[port][bank];
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      bank_wr_d[bank]       = '0;
      bank_wr_d[bank].valid = bank_pop[bank];
      bank_wr_d[bank].row   = bank_head[bank];
      for (int port = 0; port < Ports; port++) begin
        if (match[port][bank]) begin
          bank_wr_d[bank].port   = bank_wr_d[bank].port | PortW'(port);
          bank_wr_d[bank].first  = bank_wr_d[bank].first | wr_req[port].first;
          bank_wr_d[bank].last   = bank_wr_d[bank].last | wr_req[port].last;
          bank_wr_d[bank].mcast  = bank_wr_d[bank].mcast | wr_req[port].mcast;
          bank_wr_d[bank].copies = bank_wr_d[bank].copies | wr_req[port].copies;
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      bank_ct_write_d[bank] = 1'b0;
      for (int port = 0; port < Ports; port++) begin
        if (match[port][bank] && wr_req[port].ct) bank_ct_write_d[bank] = bank_pop[bank];
      end
    end
  end

  // Holds of the next cycle
  // The hold is registered from the writes of this cycle, because the request
  // side starts from it and an AND-OR over the banks there failed timing.
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      hold_next[port] = resv_take[port] && !port_gnt[port] && wr_req[port].ct &&
                        ((resv_pick[port] & bank_ct_write_d) != '0);
    end
  end

  // Link writes of the granted ports that carry a previous cell
  // The row and next cell are taken from the winner of the link bank, known
  // before the ranks, and only the valid bit waits for the grant.
  always_comb begin
    for (int link = 0; link < Banks; link++) begin
      link_wr_d[link] = '0;
      for (int port = 0; port < Ports; port++) begin
        if (req_link[port] && !link_lose[port] && (history_bank[port][0] == BankW'(link))) begin
          link_wr_d[link].valid = link_wr_d[link].valid | port_gnt[port];
          link_wr_d[link].row   = link_wr_d[link].row | wr_req[port].prev.row;
          link_wr_d[link].next  = link_wr_d[link].next | port_cell[port];
        end
      end
    end
  end

  // A withheld request goes through the offers until it is granted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      withheld <= '0;
    end else begin
      withheld <= (withheld | req_withheld) & ~port_gnt;
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        wr_gnt_valid[port] <= 1'b0;
        wr_gnt_cell[port]  <= '0;
      end
      for (int bank = 0; bank < Banks; bank++) begin
        bank_wr[bank] <= '0;
        link_wr[bank] <= '0;
      end
      bank_ct_write <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        wr_gnt_valid[port] <= port_gnt[port];
        wr_gnt_cell[port]  <= port_cell[port];
      end
      for (int bank = 0; bank < Banks; bank++) begin
        bank_wr[bank] <= bank_wr_d[bank];
        link_wr[bank] <= link_wr_d[bank];
      end
      bank_ct_write <= bank_ct_write_d;
    end
  end

  // ===========================================================================
  // Free cell count
  // ===========================================================================

  logic [Banks-1:0] bank_committed;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      bank_committed[bank] = bank_wr[bank].valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_cells <= CellCountW'(Banks * Rows);
    end else begin
      free_cells <= free_cells + CellCountW'($countones(bank_free)) +
          CellCountW'($countones(bank_walk_free)) - CellCountW'($countones(bank_committed));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned TotalRows = Banks * Rows;

  // Reference allocation map
  bit          row_allocated  [Banks][Rows];
  int unsigned allocated_rows;
  int unsigned double_alloc;
  int unsigned bad_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < Banks; bank++) begin
        for (int row = 0; row < Rows; row++) begin
          row_allocated[bank][row] <= 1'b0;
        end
      end
      allocated_rows <= 0;
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        if (bank_free[bank]) begin
          row_allocated[bank][bank_free_row[bank]] <= 1'b0;
        end
        if (bank_walk_free[bank]) begin
          row_allocated[bank][wk_free[bank].addr.row] <= 1'b0;
        end
        if (bank_wr[bank].valid) begin
          row_allocated[bank][bank_wr[bank].row] <= 1'b1;
        end
      end
      allocated_rows <= allocated_rows + $countones(bank_committed) - $countones(bank_free) -
          $countones(bank_walk_free);
    end
  end

  always_comb begin
    double_alloc = 0;
    bad_free     = 0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (bank_wr[bank].valid && row_allocated[bank][bank_wr[bank].row]) begin
        double_alloc++;
      end
      if (bank_free[bank] && !row_allocated[bank][bank_free_row[bank]]) begin
        bad_free++;
      end
      if (bank_walk_free[bank] && !row_allocated[bank][wk_free[bank].addr.row]) begin
        bad_free++;
      end
      if (bank_free[bank] && bank_walk_free[bank] && bank_free_row[bank] == wk_free[bank].addr.row) begin
        bad_free++;
      end
    end
  end

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(free_cells) + allocated_rows == TotalRows)
  else
    $error(
        "free cells %0d plus allocated %0d differ from %0d", free_cells, allocated_rows, TotalRows
    );
  a_no_double_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) double_alloc == 0)
  else $error("row granted while still allocated");
  a_no_bad_free :
  assert property (@(posedge clk) disable iff (!rst_n) bad_free == 0)
  else $error("free of a row that is not allocated");

  for (genvar bank = 0; bank < Banks; bank++) begin : g_walk_free_assert
    a_walk_free_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        wk_free_valid[bank] |-> wk_free[bank].addr.bank == BankW'(bank))
    else $error("walker free on bank %0d names bank %0d", bank, wk_free[bank].addr.bank);

    a_release_free_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        rel_free_valid[bank] |-> rel_free[bank].addr.bank == BankW'(bank))
    else $error("release free on bank %0d names bank %0d", bank, rel_free[bank].addr.bank);

    a_release_free_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rel_free_valid[bank] && bank_read_free[bank]))
    else $error("release free and read free on bank %0d in one cycle", bank);
  end

  // Grants against bank and link writes
  // The ingress still holds the granted request in the grant cycle, so its
  // prev field is checked here.
  int unsigned grants;
  int unsigned bank_writes;
  int unsigned link_needed;
  int unsigned link_writes;
  int unsigned bad_grant;
  int unsigned link_clash;

  always_comb begin
    grants      = 0;
    bank_writes = 0;
    link_needed = 0;
    link_writes = 0;
    bad_grant   = 0;
    link_clash  = 0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (bank_wr[bank].valid) bank_writes++;
      if (link_wr[bank].valid) link_writes++;
    end
    for (int port = 0; port < Ports; port++) begin
      if (wr_gnt_valid[port]) begin
        grants++;
        if (!bank_wr[wr_gnt_cell[port].bank].valid ||
            bank_wr[wr_gnt_cell[port].bank].port != PortW'(port) ||
            bank_wr[wr_gnt_cell[port].bank].row != wr_gnt_cell[port].row) begin
          bad_grant++;
        end
        if (wr_req[port].prev_valid) begin
          link_needed++;
          if (!link_wr[wr_req[port].prev.bank].valid ||
              link_wr[wr_req[port].prev.bank].row != wr_req[port].prev.row ||
              link_wr[wr_req[port].prev.bank].next != wr_gnt_cell[port]) begin
            link_clash++;
          end
        end
      end
    end
  end

  a_one_write_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) grants == bank_writes && bad_grant == 0)
  else $error("grants and bank writes disagree");
  a_one_link_write_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_needed == link_writes && link_clash == 0)
  else $error("link writes disagree with grants");

  // Expected grant count
  // One port per requested link bank wins it. The ranked winners are granted
  // up to the number of open banks, less those withheld, and every spread
  // winner that is not held is granted.
  int unsigned expect_grants;
  int unsigned link_banks;
  int unsigned link_winners;

  always_comb begin
    automatic logic        [Banks-1:0] links_used = '0;
    automatic int unsigned             ranked = 0;
    automatic int unsigned             spread = 0;
    automatic int unsigned             held = 0;
    link_winners = 0;
    for (int port = 0; port < Ports; port++) begin
      if (req_link[port]) begin
        links_used[wr_req[port].prev.bank] = 1'b1;
      end
      if (req_link[port] && req_eligible[port]) begin
        link_winners++;
      end
      if (req_eligible[port] && spread_req[port]) begin
        spread += int'(!resv_hold[port]);
      end else if (req_eligible[port]) begin
        ranked++;
      end
      if (req_withheld[port]) begin
        held++;
      end
    end
    link_banks = $countones(links_used);
    expect_grants = spread + ((ranked < $countones(bank_open)) ? ranked : $countones(bank_open)) -
        held;
  end

  // One-hot ranks against the binary counts
  logic rank_form_bad;

  always_comb begin
    rank_form_bad = 1'b0;
    for (int bank = 0; bank < Banks; bank++) begin
      for (int rank = 0; rank < Banks; rank++) begin
        if (bank_at_rank[bank][rank] != (bank_open[bank] && bank_rank[bank] == RankW'(rank))) begin
          rank_form_bad = 1'b1;
        end
      end
    end
    for (int port = 0; port < Ports; port++) begin
      for (int rank = 0; rank <= CountN; rank++) begin
        if (req_rank_onehot[port][rank] != (req_rank[port] == RankW'(rank))) rank_form_bad = 1'b1;
      end
    end
  end

  a_rank_forms :
  assert property (@(posedge clk) disable iff (!rst_n) !rank_form_bad)
  else $error("one-hot ranks differ from the binary counts");

  logic link_ahead_bad;

  always_comb begin
    link_ahead_bad = 1'b0;
    for (int port = 0; port < Ports; port++) begin
      for (int other = 0; other < Ports; other++) begin
        if (link_ahead[port][other] != (port_ahead[port][other] &&
                                        history_bank[other][0] == history_bank[port][0])) begin
          link_ahead_bad = 1'b1;
        end
      end
    end
  end

  a_link_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) !link_ahead_bad)
  else $error("registered link-bank order differs from the history and port order");

  a_link_winners :
  assert property (@(posedge clk) disable iff (!rst_n) link_winners == link_banks)
  else $error("%0d link banks requested, %0d winners", link_banks, link_winners);

  logic [Banks-1:0] bank_matched;

  always_comb begin
    bank_matched = '0;
    for (int port = 0; port < Ports; port++) begin
      bank_matched = bank_matched | match[port];
    end
  end

  a_pop_matched :
  assert property (@(posedge clk) disable iff (!rst_n) bank_pop == bank_matched)
  else $error("bank pops differ from the matched banks");

  a_grant_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(port_gnt) == expect_grants)
  else $error("granted %0d of %0d possible", $countones(port_gnt), expect_grants);

  // Spreading
  a_claim_has_row :
  assert property (@(posedge clk) disable iff (!rst_n) (claim_mask & ~bank_avail) == '0)
  else $error("reserved bank without a prefetched row");

  a_offer_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(offer_base))
  else $error("bank offer rotation lost its bit");

  // Waiting requests of the last cycle
  // Kept in flops because the simulator stops with an internal error on
  // $stable of a type-parameter array element.
  logic    req_waiting_q[Ports];
  wr_req_t req_last_q   [Ports];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        req_waiting_q[port] <= 1'b0;
      end
    end else begin
      for (int port = 0; port < Ports; port++) begin
        req_waiting_q[port] <= wr_req_valid[port] && !wr_gnt_valid[port];
        req_last_q[port]    <= wr_req[port];
      end
    end
  end

  // Every row of a bank is allocated, being written or free in one place
  for (genvar bank = 0; bank < Banks; bank++) begin : g_rows_assert
    logic row_misplaced;

    always_comb begin
      row_misplaced = 1'b0;
      for (int row = 0; row < Rows; row++) begin
        if (int'(row_allocated[bank][row]) +
            int'(bank_wr[bank].valid && bank_wr[bank].row == RowW'(row)) +
            int'(g_bank[bank].u_bank.free_seen[row]) != 1) begin
          row_misplaced = 1'b1;
        end
      end
    end

    a_rows_placed :
    assert property (@(posedge clk) disable iff (!rst_n) !row_misplaced)
    else $error("bank %0d row lost or held twice", bank);
  end

  // Bank and port orders, reservations
  // The bank order is all clear out of reset, while no bank holds a
  // prefetched row.
  logic             bank_order_bad;
  logic             port_order_bad;
  logic             resv_shared;

  always_comb begin
    bank_order_bad = 1'b0;
    port_order_bad = 1'b0;
    resv_shared    = 1'b0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (bank_ahead[bank][bank]) bank_order_bad = 1'b1;
      for (int other = bank + 1; other < Banks; other++) begin
        if (bank_ahead[bank][other] == bank_ahead[other][bank] && bank_avail != '0) begin
          bank_order_bad = 1'b1;
        end
      end
    end
    for (int port = 0; port < Ports; port++) begin
      if (port_ahead[port][port]) port_order_bad = 1'b1;
      for (int other = port + 1; other < Ports; other++) begin
        if (port_ahead[port][other] == port_ahead[other][port]) port_order_bad = 1'b1;
        if (resv_valid[port] && resv_valid[other] && resv_bank[port] == resv_bank[other]) begin
          resv_shared = 1'b1;
        end
      end
    end
  end

  a_bank_order :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_order_bad)
  else $error("bank order is not strict");

  // Spreading rule: a ranked write goes to a bank written last cycle only
  // when every open bank that was not is taken too
  logic [Banks-1:0] ranked_pop;
  logic             fresh_left;

  always_comb begin
    fresh_left = 1'b0;
    for (int bank = 0; bank < Banks; bank++) begin
      ranked_pop[bank] = bank_open[bank] && bank_rank[bank] < ranked_count;
      if (bank_open[bank] && !bank_recent[bank] && !ranked_pop[bank]) fresh_left = 1'b1;
    end
  end

  a_recent_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      fresh_left |-> (ranked_pop & bank_recent) == '0)
  else $error("ranked write into a bank written last cycle while another bank was open");

  // Cut-through gap: a reservation never writes a cut-through cell into a
  // bank given one in the previous cycle, and a ranked write does so only
  // when no other open bank was left at its rank
  logic [Banks-1:0] ct_repeat;

  assign ct_repeat = bank_ct_write_d & bank_ct_write;

  a_ct_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ct_repeat & ~ranked_pop) == '0 && (!fresh_left || ct_repeat == '0))
  else $error("cut-through cells written to one bank in consecutive cycles");

  logic hold_form_bad;

  always_comb begin
    hold_form_bad = 1'b0;
    for (int port = 0; port < Ports; port++) begin
      if (resv_hold[port] != (resv_valid[port] && resv_ct[port] &&
                              ((resv_bank[port] & bank_ct_write) != '0))) begin
        hold_form_bad = 1'b1;
      end
    end
  end

  a_hold_form :
  assert property (@(posedge clk) disable iff (!rst_n) !hold_form_bad)
  else $error("registered hold differs from the reservation and its bank's last write");
  a_port_order :
  assert property (@(posedge clk) disable iff (!rst_n) !port_order_bad)
  else $error("port order is not strict");
  a_resv_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !resv_shared)
  else $error("two ports reserved one bank");

  // Reservations not granted this cycle, held ones included
  logic resv_lost;
  assign resv_lost = (resv_valid & ~port_gnt) != '0;

  // Banks of each port's packet so far, and the bank at each request's rank,
  // found apart from the rank mask
  logic [Banks-1:0] packet_banks  [Ports];
  logic [Ports-1:0] rank_in_packet;
  logic [Ports-1:0] allowed_rows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowed_rows_q <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        allowed_rows_q[port] <= ((bank_avail_two & ~packet_banks[port]) != '0);
      end
    end
  end

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      packet_banks[port]   = '0;
      rank_in_packet[port] = 1'b0;
      for (int age = 0; age < SpreadCells; age++) begin
        if (history_valid[port][age]) packet_banks[port][history_bank[port][age]] = 1'b1;
      end
      for (int bank = 0; bank < Banks; bank++) begin
        if (bank_open[bank] && bank_rank[bank] == req_rank[port] && packet_banks[port][bank]) begin
          rank_in_packet[port] = 1'b1;
        end
      end
    end
  end

  // Cycles each request has waited, and whether a cause outside the pace
  // bound came up meanwhile: a bank short of two rows, a lost or held
  // reservation, a lost link bank, no open bank at the request's rank, or an
  // allowed bank kept from a cut-through request by the cut-through gap
  logic [Ports-1:0] wait_cause;
  logic [Ports-1:0] wait_excused;
  logic [      2:0] wait_age    [Ports];
  logic [Ports-1:0] ct_denied;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      ct_denied[port]  = wr_req[port].ct &&
                         ((~packet_banks[port] & bank_avail_two & ct_claim_mask) != '0);
      wait_cause[port] = (bank_avail_two != '1) || resv_lost ||
                         (req_link[port] && link_lose[port]) ||
                         (req_ranked[port] && req_rank[port] >= open_count) || ct_denied[port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_excused <= '0;
      for (int port = 0; port < Ports; port++) begin
        wait_age[port] <= '0;
      end
    end else begin
      for (int port = 0; port < Ports; port++) begin
        if (wr_req_valid[port] && !wr_gnt_valid[port] && !port_gnt[port]) begin
          wait_age[port]     <= (wait_age[port] == '1) ? wait_age[port] : wait_age[port] + 1'b1;
          wait_excused[port] <= wait_excused[port] || wait_cause[port];
        end else begin
          wait_age[port]     <= '0;
          wait_excused[port] <= 1'b0;
        end
      end
    end
  end

  // Least-occupied bank each waiting cell may use, found from the packet's
  // banks, and whether another port was offered or reserved it
  logic [Banks-1:0] fill_best [Ports];
  logic [Ports-1:0] fill_taken;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      automatic logic [Banks-1:0] usable = bank_avail_two & ~packet_banks[port] &
                                           ~(wr_req[port].ct ? ct_claim_mask : hold_mask);
      fill_best[port]  = '0;
      fill_taken[port] = 1'b0;
      for (int bank = 0; bank < Banks; bank++) begin
        if (usable[bank] && ((usable & bank_ahead[bank]) == '0)) fill_best[port][bank] = 1'b1;
      end
      for (int other = 0; other < Ports; other++) begin
        if (other != port && (((resv_pick[other] | offer_pick[other]) & fill_best[port]) != '0)) begin
          fill_taken[port] = 1'b1;
        end
      end
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_port_assert
    a_resv_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) resv_valid[port] |-> $onehot(
        resv_bank[port]
    ))
    else $error("port %0d reservation names no single bank", port);
    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_waiting_q[port] |-> wr_req_valid[port] && (wr_req[port] == req_last_q[port]))
    else $error("port %0d dropped or changed its write request before the grant", port);
    a_gnt_requested :
    assert property (@(posedge clk) disable iff (!rst_n) wr_gnt_valid[port] |-> wr_req_valid[port])
    else $error("grant to port %0d without a request", port);
    a_gnt_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) wr_gnt_valid[port] |=> !wr_gnt_valid[port])
    else $error("grants to port %0d in consecutive cycles", port);
    a_match_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match[port]))
    else $error("port %0d matched to two banks", port);
    a_cell_matched :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_gnt[port] ? match[port][port_cell[port].bank] &&
                         port_cell[port].row == bank_head[port_cell[port].bank]
                       : match[port] == '0)
    else $error("port %0d cell differs from its matched bank", port);
    a_spread :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_gnt_valid[port] && spread_req[port] |-> !spread_mask[port][wr_gnt_cell[port].bank])
    else $error("port %0d multicast cell granted a bank of its packet's latest cells", port);
    a_spread_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_gnt[port] && spread_req[port] |-> resv_valid[port])
    else $error("port %0d multicast cell granted without a reservation", port);

    // Cells of a stored packet kept apart
    a_link_history :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid[port] && wr_req[port].prev_valid |->
        history_valid[port][0] && (wr_req[port].prev.bank == history_bank[port][0]))
    else $error("port %0d previous cell is not its last granted cell", port);
    a_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_gnt[port] && !wr_req[port].first && allowed_rows_q[port] |->
        !packet_banks[port][port_cell[port].bank])
    else $error("port %0d cell granted a bank of its packet's latest cells", port);
    a_withheld_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_withheld[port] == (req_ranked[port] && !wr_req[port].first &&
                               allowed_rows_q[port] && rank_in_packet[port]))
    else $error("port %0d withheld against the bank at its rank", port);

    // A request is granted by its third cycle while nothing outside the pace
    // bound held it, so grants to a port are at most 4 cycles apart
    a_grant_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid[port] && !wr_gnt_valid[port] && (wait_age[port] >= 3'd2) &&
        !wait_excused[port] && !wait_cause[port] |-> port_gnt[port])
    else $error("port %0d request waited %0d cycles without a cause", port, wait_age[port]);

    // With every bank holding two rows, some offer of two consecutive cycles
    // is allowed and free, so a request that found none is not left waiting as
    // a spread request in the next cycle. A reservation that loses its link
    // bank reserves again and can take a second offer, which the bound does
    // not cover, so those cycles are left out, and so are held reservations
    // and the cycles in which the cut-through gap keeps a cut-through request
    // off an allowed bank.
    a_spread_pace :
    assert property (@(posedge clk) disable iff (!rst_n)
        resv_wait[port] && !resv_take[port] && (bank_avail_two == '1) && !resv_lost &&
        !ct_denied[port] |=>
        !(spread_req[port] && resv_wait[port] && !resv_take[port] && (bank_avail_two == '1) &&
          !resv_lost && !ct_denied[port]))
    else $error("port %0d spread request found no offer in two cycles", port);

    // A withheld cell without a reservation stays off its link bank. A
    // waiting stored cell reserves the least-occupied bank it may use unless
    // another port took it or a waiting cell ahead in port order wants it.
    a_withheld_link :
    assert property (@(posedge clk) disable iff (!rst_n)
        withheld[port] && !apart_waived[port] && !resv_valid[port] |-> !req_link[port] &&
        !port_gnt[port])
    else $error("port %0d withheld cell without a reservation holds its link bank", port);
    a_fill_least :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_wait[port] && !fill_clash[port] && fill_best[port] != '0 && !fill_taken[port] |->
        resv_pick[port] == fill_best[port])
    else $error("port %0d waiting cell did not reserve the least-occupied bank it may use", port);
    a_fill_allowed :
    assert property (@(posedge clk) disable iff (!rst_n)
        resv_take[port] |-> (resv_pick[port] & packet_banks[port]) == '0)
    else $error("port %0d reserved a bank of its packet's latest cells", port);

    c_fill_moved :
    cover property (@(posedge clk) disable iff (!rst_n)
        fill_ok[port] && offer_pick[port] != '0 && resv_pick[port] != offer_pick[port]);
    c_fill_clash :
    cover property (@(posedge clk) disable iff (!rst_n) fill_wait[port] && fill_clash[port]);
    c_withheld :
    cover property (@(posedge clk) disable iff (!rst_n) req_withheld[port]);
    c_ct_hold :
    cover property (@(posedge clk) disable iff (!rst_n) resv_hold[port]);
    c_ct_denied :
    cover property (@(posedge clk) disable iff (!rst_n) resv_wait[port] && ct_denied[port]);
    c_withheld_granted :
    cover property (@(posedge clk) disable iff (!rst_n) withheld[port] && port_gnt[port]);
  end
`endif

endmodule
