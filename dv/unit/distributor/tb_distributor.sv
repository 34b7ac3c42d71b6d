// =============================================================================
// tb_distributor.sv : distributor unit testbench
// =============================================================================

module tb_distributor;

`ifdef DTM_TB_REDUCED
  localparam dtm_pkg::cfg_t CFG = dtm_pkg::REDUCED_CFG;
`else
  localparam dtm_pkg::cfg_t CFG = dtm_pkg::FULL_CFG;
`endif
  import dtm_pkg::*;
  `include "dtm_types.svh"

  localparam int unsigned TotalCells = Banks * Rows;
  localparam int unsigned History = 32;
  localparam int unsigned CountLag = 5;
  localparam int unsigned RankLag = 4;
  localparam int unsigned SettleWindow = 16;
  localparam int unsigned GrantWait = 3;
  localparam int unsigned ReadDelay = 3;
  // Banks a multicast cell must avoid: those of its packet's previous seven
  // cells, or of half the bank count in a build with fewer than 14 banks
  localparam int unsigned SpreadCells = (Banks / 2 < 7) ? Banks / 2 : 7;
  // A spread request reserves within two cycles of being seen and is granted
  // the cycle after, so its grant is seen at most 3 cycles after the request
  // and 4 after the previous grant of its port
  localparam int unsigned SpreadWait = 4;
  // A cell withheld from its ranked bank has reserved beside its rank or
  // reserves in the next cycle, so it waits no longer than a spread request
  localparam int unsigned ApartWait = SpreadWait;

  // ---------------------------------------------------------------------------
  // Clock, reset and unit
  // ---------------------------------------------------------------------------

  logic                      clk;
  logic                      rst_n;
  logic                      wr_req_valid [Ports];
  wr_req_t                   wr_req       [Ports];
  logic                      wr_gnt_valid [Ports];
  cell_id_t                  wr_gnt_cell  [Ports];
  bank_wr_t                  bank_wr      [Banks];
  link_wr_t                  link_wr      [Banks];
  bank_rd_t                  bank_rd      [Banks];
  logic                      wk_free_valid[Banks];
  rd_req_t                   wk_free      [Banks];
  logic                      rel_free_valid[Banks];
  rd_req_t                   rel_free     [Banks];
  logic     [CellCountW-1:0] free_cells;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  dtm_distributor #(
      .CFG      (CFG),
      .wr_req_t (wr_req_t),
      .cell_id_t(cell_id_t),
      .bank_wr_t(bank_wr_t),
      .link_wr_t(link_wr_t),
      .bank_rd_t(bank_rd_t),
      .rd_req_t (rd_req_t)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_req_valid (wr_req_valid),
      .wr_req       (wr_req),
      .wr_gnt_valid (wr_gnt_valid),
      .wr_gnt_cell  (wr_gnt_cell),
      .bank_wr      (bank_wr),
      .link_wr      (link_wr),
      .bank_rd      (bank_rd),
      .wk_free_valid(wk_free_valid),
      .wk_free      (wk_free),
      .rel_free_valid(rel_free_valid),
      .rel_free     (rel_free),
      .free_cells   (free_cells)
  );

  // ---------------------------------------------------------------------------
  // Row model
  // ---------------------------------------------------------------------------

  bit          row_used      [  Banks] [ Rows];
  int unsigned row_granted_at[  Banks] [ Rows];
  int unsigned row_pos       [  Banks] [ Rows];
  int unsigned row_list      [  Banks] [    $];
  int unsigned fresh_next    [  Banks];
  bit          fresh_order   [  Banks];
  int unsigned used_hist     [History] [Banks];
  int unsigned free_hist     [History];
  int unsigned used_total;

  function automatic int unsigned used_rows(input int b);
    return row_list[b].size();
  endfunction

  task automatic model_reset();
    for (int b = 0; b < Banks; b++) begin
      for (int r = 0; r < Rows; r++) row_used[b][r] = 1'b0;
      row_list[b].delete();
      fresh_next[b]  = 0;
      fresh_order[b] = 1'b1;
    end
    for (int h = 0; h < History; h++) begin
      for (int b = 0; b < Banks; b++) used_hist[h][b] = 0;
      free_hist[h] = TotalCells;
    end
    used_total = 0;
  endtask

  task automatic model_allocate(input int b, input int r, input int unsigned when);
    row_used[b][r]       = 1'b1;
    row_granted_at[b][r] = when;
    row_pos[b][r]        = row_list[b].size();
    row_list[b].push_back(r);
    used_total++;
  endtask

  task automatic model_free(input int b, input int r);
    int unsigned position;
    int unsigned last_row;
    position = row_pos[b][r];
    last_row = row_list[b][row_list[b].size()-1];
    row_list[b][position] = last_row;
    row_pos[b][last_row] = position;
    void'(row_list[b].pop_back());
    row_used[b][r] = 1'b0;
    used_total--;
  endtask

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  string       test_name;
  int unsigned seed;
  int unsigned cycle;
  int unsigned cycle_limit;
  int unsigned reset_cycle;
  bit          in_reset;
  bit          trace;

  // Ingress models
  bit          req_on            [Ports];
  wr_req_t     req               [Ports];
  int unsigned req_since         [Ports];
  int unsigned cells_left        [Ports];
  bit          chain_on          [Ports];
  cell_id_t    chain_last        [Ports];
  int unsigned last_grant        [Ports];
  bit          granted_now       [Ports];
  cell_id_t    granted_cell      [Ports];
  bit          pkt_mcast         [Ports];
  bit          pkt_ct            [Ports];
  int unsigned pkt_copies        [Ports];
  int unsigned pkt_cells         [Ports];
  int unsigned pkt_banks         [Ports] [$];

  // Traffic policy
  int unsigned load_pct;
  int unsigned prev_mode;
  int unsigned max_cells;
  int unsigned free_pct;
  int unsigned read_pct;
  int unsigned target_used;
  bit          check_wait;
  bit          auto_reads;
  bit          port_enable       [Ports];
  int unsigned alloc_limit;
  int unsigned mcast_pct;
  int unsigned walk_pct;
  bit          ct_only;

  // Reads and walker frees driven toward the unit
  bank_rd_t    rd_drive          [Banks];
  bit          walk_drive_valid  [Banks];
  rd_req_t     walk_drive        [Banks];
  bit          rel_drive_valid   [Banks];
  rd_req_t     rel_drive         [Banks];
  bit          written_before    [Banks];
  int unsigned ct_written_at     [Banks];

  // Statistics
  int unsigned grants_total;
  int unsigned full_grant_cycles;
  int unsigned rank_checks;
  int unsigned last_row_hits;
  int unsigned conflict_cycle;
  int unsigned max_wait_seen;
  int unsigned spread_grants;
  int unsigned max_spread_wait;
  int unsigned apart_grants;
  int unsigned apart_late;
  int unsigned walk_frees;
  int unsigned release_frees;
  int unsigned paired_frees;
  int          watched_port;
  int unsigned watched_cells;
  int unsigned watched_apart;
  int unsigned ct_gap_checks;
  int unsigned ct_gap_two;
  int unsigned ct_mixed_cycles;
  int unsigned ct_withheld_cycles;
  int unsigned ct_same_offer;

  localparam int unsigned PrevNone = 0;
  localparam int unsigned PrevChain = 1;

  function automatic bit spread_request(input int p);
    return req[p].mcast && !req[p].first;
  endfunction

  // A unicast cell after the first, kept out of its packet's latest banks
  function automatic bit apart_request(input int p);
    return !req[p].first && !req[p].mcast;
  endfunction

  function automatic bit in_latest_banks(input int p, input int b);
    int unsigned newest;
    newest = pkt_banks[p].size();
    for (int unsigned k = 1; k <= SpreadCells && k <= newest; k++) begin
      if (pkt_banks[p][newest-k] == b) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic string cell_text(input cell_id_t id);
    return $sformatf("%0d/%0d", id.bank, id.row);
  endfunction

  task automatic fail(input string reason);
    $display("TEST %s FAIL: %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1, "test failed");
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle checks
  // ---------------------------------------------------------------------------

  function automatic int unsigned hist_free(input int unsigned at);
    return free_hist[at%History];
  endfunction

  function automatic bit bank_settled(input int b);
    for (int unsigned k = 1; k <= SettleWindow; k++) begin
      if (Rows - used_hist[(cycle-k)%History][b] < 2) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Every bank held free rows well above its prefetch over the whole window,
  // so every bank had a prefetched row in this cycle
  function automatic bit all_banks_roomy();
    for (int b = 0; b < Banks; b++) begin
      for (int unsigned k = 1; k <= SettleWindow; k++) begin
        if (Rows - used_hist[(cycle-k)%History][b] < 8) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic check_cycle();
    int bank_port   [Banks];
    int link_port   [Banks];
    int grant_count;
    int requesting;
    int free_before;
    int free_low;
    int free_high;
    int count;
    bit settled     [Banks];
    bit conflict;

    for (int b = 0; b < Banks; b++) begin
      bank_port[b] = -1;
      link_port[b] = -1;
    end
    grant_count = 0;

    // Grants
    for (int p = 0; p < Ports; p++) begin
      granted_now[p] = 1'b0;
      if ($isunknown(wr_gnt_valid[p])) fail($sformatf("wr_gnt_valid[%0d] unknown", p));
      if (!wr_gnt_valid[p]) continue;
      if (!req_on[p] || req_since[p] >= cycle) begin
        fail($sformatf("grant to port %0d without an earlier request", p));
      end
      if (cycle < last_grant[p] + 2) fail($sformatf("port %0d granted in consecutive cycles", p));
      if ($isunknown(
              wr_gnt_cell[p]
          ) || wr_gnt_cell[p].bank >= Banks || wr_gnt_cell[p].row >= Rows) begin
        fail($sformatf("port %0d granted bad cell %s", p, cell_text(wr_gnt_cell[p])));
      end
      begin
        int b;
        int r;
        b = int'(wr_gnt_cell[p].bank);
        r = int'(wr_gnt_cell[p].row);
        if (row_used[b][r]) fail($sformatf("bank %0d row %0d granted while allocated", b, r));
        if (bank_port[b] != -1) fail($sformatf("bank %0d granted to two ports", b));
        if (spread_request(p)) begin
          int unsigned newest;
          newest = pkt_banks[p].size();
          for (int unsigned k = 1; k <= SpreadCells && k <= newest; k++) begin
            if (pkt_banks[p][newest-k] == b) begin
              fail($sformatf(
                   "port %0d multicast cell %0d in bank %0d, which holds its cell %0d",
                   p,
                   pkt_cells[p],
                   b,
                   pkt_cells[p] - k
                   ));
            end
          end
        end
        if (apart_request(p) && in_latest_banks(p, b)) begin
          bit other_free;
          other_free = 1'b0;
          for (int other = 0; other < Banks; other++) begin
            if (!in_latest_banks(p, other) && bank_settled(other)) other_free = 1'b1;
          end
          if (other_free) begin
            fail($sformatf("port %0d stored cell %0d in bank %0d, which holds one of its latest %0d",
                           p, pkt_cells[p], b, SpreadCells));
          end
        end
        if (fresh_order[b] && r != int'(fresh_next[b])) begin
          fail($sformatf("bank %0d handed out row %0d, fresh counter at %0d", b, r, fresh_next[b]));
        end
        bank_port[b] = p;
      end
      if (req[p].prev_valid) begin
        int link_bank;
        link_bank = int'(req[p].prev.bank);
        if (link_port[link_bank] != -1) begin
          fail($sformatf(
               "ports %0d and %0d granted with prev in link bank %0d",
               link_port[link_bank],
               p,
               link_bank
               ));
        end
        link_port[link_bank] = p;
      end
      granted_now[p]  = 1'b1;
      granted_cell[p] = wr_gnt_cell[p];
      if (trace) begin
        $display("cycle %0d grant port %0d bank %0d row %0d used %0d", cycle, p,
                 wr_gnt_cell[p].bank, wr_gnt_cell[p].row, used_rows(wr_gnt_cell[p].bank));
      end
      grant_count++;
    end

    // Bank writes
    for (int b = 0; b < Banks; b++) begin
      if ($isunknown(bank_wr[b].valid)) fail($sformatf("bank_wr[%0d].valid unknown", b));
      if (bank_wr[b].valid !== (bank_port[b] != -1)) begin
        fail($sformatf("bank_wr[%0d].valid %0b without matching grant", b, bank_wr[b].valid));
      end
      if (bank_port[b] != -1) begin
        int p;
        p = bank_port[b];
        if (bank_wr[b].first !== req[p].first || bank_wr[b].last !== req[p].last ||
            bank_wr[b].mcast !== req[p].mcast || bank_wr[b].copies !== req[p].copies) begin
          fail($sformatf(
               "bank_wr[%0d] first %0b last %0b mcast %0b copies %0d, port %0d asked %0b %0b %0b %0d",
               b,
               bank_wr[b].first,
               bank_wr[b].last,
               bank_wr[b].mcast,
               bank_wr[b].copies,
               p,
               req[p].first,
               req[p].last,
               req[p].mcast,
               req[p].copies
               ));
        end
        if (bank_wr[b].port !== PortW'(p) || bank_wr[b].row !== wr_gnt_cell[p].row) begin
          fail($sformatf(
               "bank_wr[%0d] port %0d row %0d, grant port %0d row %0d",
               b,
               bank_wr[b].port,
               bank_wr[b].row,
               p,
               wr_gnt_cell[p].row
               ));
        end
      end
    end

    // Cut-through gap. With at most as many ports as banks, every bank holding
    // a prefetched row leaves another bank open for every cut-through cell,
    // so no bank takes cut-through cells in consecutive cycles.
    if (cycle >= reset_cycle + SettleWindow + 2 && all_banks_roomy()) begin
      for (int b = 0; b < Banks; b++) begin
        if (bank_port[b] == -1 || !pkt_ct[bank_port[b]]) continue;
        ct_gap_checks++;
        if (written_before[b]) begin
          fail($sformatf("bank %0d given cut-through cells in consecutive cycles, port %0d now",
                         b, bank_port[b]));
        end
        if (ct_written_at[b] + 2 == cycle) ct_gap_two++;
      end
    end

    // Pointer writes
    for (int b = 0; b < Banks; b++) begin
      if ($isunknown(link_wr[b].valid)) fail($sformatf("link_wr[%0d].valid unknown", b));
      if (link_wr[b].valid !== (link_port[b] != -1)) begin
        fail($sformatf(
             "link_wr[%0d].valid %0b, expected %0b", b, link_wr[b].valid, link_port[b] != -1));
      end
      if (link_port[b] != -1) begin
        int p;
        p = link_port[b];
        if (link_wr[b].row !== req[p].prev.row || link_wr[b].next !== wr_gnt_cell[p]) begin
          string seen_next;
          string want_next;
          seen_next = cell_text(link_wr[b].next);
          want_next = cell_text(wr_gnt_cell[p]);
          fail($sformatf(
               "link_wr[%0d] row %0d next %s, expected row %0d next %s",
               b,
               link_wr[b].row,
               seen_next,
               req[p].prev.row,
               want_next
               ));
        end
      end
    end

    // Bank ranking: no chosen bank may be beaten by an unchosen, settled bank
    // over the whole window of counts the unit may have ranked with. Grants of
    // multicast cells after the first are not ranked. A request that lost link
    // arbitration may have held a bank, by its rank or by a multicast
    // reservation, so after a conflict each request left waiting may leave one
    // better bank unused.
    for (int b = 0; b < Banks; b++) settled[b] = bank_settled(b);
    if (grant_count > 0 && cycle >= reset_cycle + SettleWindow + 2) begin
      bit beater  [Banks];
      int beaters;
      int waiting;
      beaters = 0;
      waiting = 0;
      for (int b = 0; b < Banks; b++) beater[b] = 1'b0;
      for (int p = 0; p < Ports; p++) waiting += int'(req_on[p] && !granted_now[p]);
      rank_checks++;
      for (int b = 0; b < Banks; b++) begin
        if (bank_port[b] == -1 || spread_request(bank_port[b])) continue;
        // A stored cell that waited may have gone through the offers
        if (apart_request(bank_port[b]) && cycle - req_since[bank_port[b]] >= 2) continue;
        for (int other = 0; other < Banks; other++) begin
          bit beaten;
          bit kept_apart;
          if (bank_port[other] != -1 || !settled[other]) continue;
          // A stored cell withheld from a bank of its packet leaves it unused
          kept_apart = 1'b0;
          for (int p = 0; p < Ports; p++) begin
            if (req_on[p] && !granted_now[p] && apart_request(p) && in_latest_banks(p, other)) begin
              kept_apart = 1'b1;
            end
          end
          if (kept_apart) continue;
          // A bank written in the cycle before ranks behind one that was not
          if (written_before[other] && !written_before[b]) continue;
          beaten = 1'b1;
          for (int unsigned k = 1; k <= RankLag; k++) begin
            if (used_hist[(cycle-k)%History][other] >= used_hist[(cycle-k)%History][b]) begin
              beaten = 1'b0;
            end
          end
          if (beaten && !beater[other]) begin
            beater[other] = 1'b1;
            beaters++;
          end
          if (beaten && (cycle >= conflict_cycle + RankLag + 2 || beaters > waiting)) begin
            fail($sformatf(
                 "bank %0d chosen (%0d used) over bank %0d (%0d used)",
                 b,
                 used_hist[(cycle-1)%History][b],
                 other,
                 used_hist[(cycle-1)%History][other]
                 ));
          end
        end
      end
    end

    // The watched port's cell against the least-occupied bank it may use,
    // from the model's counts, which the unit's have caught up with
    if (watched_port >= 0 && granted_now[watched_port]) begin
      int p;
      int b;
      int best;
      int least;
      p     = watched_port;
      b     = int'(granted_cell[p].bank);
      best  = -1;
      least = 0;
      for (int other = 0; other < Banks; other++) begin
        if (used_rows(other) < used_rows(least)) least = other;
        if (!req[p].first && in_latest_banks(p, other)) continue;
        if (best == -1 || used_rows(other) < used_rows(best)) best = other;
      end
      watched_cells++;
      if (best != -1 && used_rows(best) > used_rows(least)) watched_apart++;
      if (best == -1 || used_rows(b) != used_rows(best)) begin
        fail($sformatf("port %0d cell %0d in bank %0d (%0d used), least-occupied allowed bank %0d (%0d used)",
                       p, pkt_cells[p], b, used_rows(b), best, (best == -1) ? 0 : used_rows(best)));
      end
    end

    // Free count, allowing the register lag
    free_before = int'(TotalCells - used_total);
    free_low    = free_before - grant_count;
    free_high   = free_before;
    for (int unsigned k = 1; k <= CountLag; k++) begin
      if (cycle >= k) begin
        if (int'(hist_free(cycle - k)) < free_low) free_low = int'(hist_free(cycle - k));
        if (int'(hist_free(cycle - k)) > free_high) free_high = int'(hist_free(cycle - k));
      end
    end
    if ($isunknown(free_cells) || int'(free_cells) < free_low || int'(free_cells) > free_high) begin
      fail($sformatf("free_cells %0d outside model range %0d..%0d", free_cells, free_low, free_high
           ));
    end

    // Last free row of a bank taken while another row of it is freed
    for (int b = 0; b < Banks; b++) begin
      if (bank_port[b] != -1 && used_rows(
              b
          ) == Rows - 1 && rd_drive[b].valid && rd_drive[b].free) begin
        last_row_hits++;
      end
    end

    // Commit grants, then frees of this cycle
    for (int p = 0; p < Ports; p++) begin
      if (!granted_now[p]) continue;
      model_allocate(granted_cell[p].bank, granted_cell[p].row, cycle);
      if (fresh_order[granted_cell[p].bank]) fresh_next[granted_cell[p].bank]++;
      last_grant[p] = cycle;
      grants_total++;
      if (spread_request(p)) begin
        spread_grants++;
        if (cycle - req_since[p] > max_spread_wait) max_spread_wait = cycle - req_since[p];
      end else if (apart_request(p)) begin
        apart_grants++;
        if (cycle - req_since[p] >= 2) apart_late++;
      end
      if (!spread_request(p) && cycle - req_since[p] > max_wait_seen) begin
        max_wait_seen = cycle - req_since[p];
      end
    end
    if (grant_count == Ports) full_grant_cycles++;
    for (int b = 0; b < Banks; b++) begin
      if (rd_drive[b].valid && rd_drive[b].free) begin
        if (!row_used[b][rd_drive[b].row]) fail("testbench freed a free row");
        model_free(b, rd_drive[b].row);
        fresh_order[b] = 1'b0;
      end
      if (rel_drive_valid[b]) begin
        if (!row_used[b][rel_drive[b].addr.row]) fail("testbench released a free row");
        model_free(b, rel_drive[b].addr.row);
        fresh_order[b] = 1'b0;
        release_frees++;
      end
      if (walk_drive_valid[b]) begin
        if (!row_used[b][walk_drive[b].addr.row]) fail("testbench walker freed a free row");
        model_free(b, walk_drive[b].addr.row);
        fresh_order[b] = 1'b0;
        walk_frees++;
        if (rd_drive[b].valid && rd_drive[b].free) paired_frees++;
      end
    end
    for (int b = 0; b < Banks; b++) begin
      used_hist[cycle%History][b] = used_rows(b);
      written_before[b] = (bank_port[b] != -1) && pkt_ct[bank_port[b]];
      if (written_before[b]) ct_written_at[b] = cycle;
    end
    free_hist[cycle%History] = TotalCells - used_total;

    // Waiting is allowed only for link conflicts or missing rows
    conflict = 1'b0;
    requesting = 0;
    for (int p = 0; p < Ports; p++) begin
      if (!req_on[p]) continue;
      requesting++;
      for (int other = p + 1; other < Ports; other++) begin
        if (req_on[other] && req[p].prev_valid && req[other].prev_valid &&
            req[p].prev.bank == req[other].prev.bank) begin
          conflict = 1'b1;
        end
      end
    end
    if (conflict) conflict_cycle = cycle;
    count = 0;
    for (int b = 0; b < Banks; b++) count += int'(settled[b]);
    if (check_wait && cycle >= conflict_cycle + RankLag + 2 && count == Banks) begin
      for (int p = 0; p < Ports; p++) begin
        if (req_on[p] && !granted_now[p] && spread_request(
                p
            ) && cycle - req_since[p] >= SpreadWait &&
                cycle >= reset_cycle + SettleWindow + 2) begin
          fail($sformatf(
               "spread request of port %0d waited %0d cycles with rows free", p, cycle - req_since[p]));
        end
        if (req_on[p] && !granted_now[p] && apart_request(p) && cycle - req_since[p] >= ApartWait &&
            cycle >= reset_cycle + SettleWindow + 2) begin
          fail($sformatf(
               "stored cell of port %0d waited %0d cycles with rows free", p, cycle - req_since[p]));
        end
        if (req_on[p] && !granted_now[p] && !spread_request(
                p
            ) && !apart_request(
                p
            ) && cycle - req_since[p] >= GrantWait && cycle >= reset_cycle + SettleWindow + 2) begin
          fail($sformatf(
               "port %0d waited %0d cycles with rows free and no conflict", p, cycle - req_since[p]
               ));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic new_request(input int p);
    if (cells_left[p] == 0) begin
      cells_left[p] = $urandom_range(1, max_cells);
      chain_on[p]   = 1'b0;
    end
    if (!chain_on[p]) begin
      pkt_mcast[p]  = ($urandom_range(99) < mcast_pct);
      pkt_ct[p]     = $urandom_range(1);
      if (ct_only) pkt_ct[p] = 1'b1;
      pkt_copies[p] = pkt_mcast[p] ? $urandom_range(2, Ports) : 1;
      pkt_cells[p]  = 0;
      pkt_banks[p].delete();
    end
    req_on[p]     = 1'b1;
    req_since[p]  = cycle;
    req[p]        = '0;
    req[p].first  = (pkt_cells[p] == 0);
    req[p].last   = (cells_left[p] == 1);
    req[p].mcast  = pkt_mcast[p];
    req[p].ct     = pkt_ct[p];
    req[p].copies = (PortW + 1)'(pkt_copies[p]);
    case (prev_mode)
      PrevChain: begin
        req[p].prev_valid = chain_on[p];
        req[p].prev       = chain_last[p];
      end
      default: ;
    endcase
  endtask

  function automatic int unsigned pending_requests();
    int unsigned count;
    count = 0;
    for (int p = 0; p < Ports; p++) count += int'(req_on[p]);
    return count;
  endfunction

  // Granted cells extend their chain, idle ports may start a new request
  task automatic update_ports();
    for (int p = 0; p < Ports; p++) begin
      if (granted_now[p]) begin
        req_on[p]     = 1'b0;
        chain_on[p]   = 1'b1;
        chain_last[p] = granted_cell[p];
        pkt_banks[p].push_back(int'(granted_cell[p].bank));
        pkt_cells[p]++;
        if (cells_left[p] > 0) cells_left[p]--;
        if (cells_left[p] == 0) chain_on[p] = 1'b0;
      end
    end
    for (int p = 0; p < Ports; p++) begin
      if (!req_on[p] && port_enable[p] && $urandom_range(
              99
          ) < load_pct && used_total + pending_requests() < alloc_limit) begin
        new_request(p);
      end
    end
  endtask

  // Frees and plain reads of rows allocated long enough ago
  task automatic update_reads();
    int unsigned free_chance;
    int unsigned walk_chance;
    free_chance = free_pct;
    walk_chance = walk_pct;
    if (used_total > target_used) free_chance = 90;
    if (used_total > target_used && walk_pct > 0) walk_chance = 50;
    for (int b = 0; b < Banks; b++) begin
      rd_drive[b]      = '0;
      rd_drive[b].port = PortW'($urandom);
      rd_drive[b].tag  = TAG_W'($urandom);
      rd_drive[b].src  = PortW'($urandom);
      rd_drive[b].pg   = PG_W'($urandom);
      rd_drive[b].tc   = CLASS_W'($urandom);
      rd_drive[b].row  = RowW'($urandom);
      if (used_rows(b) == 0) continue;
      if ($urandom_range(99) < free_chance) begin
        int unsigned r;
        r = row_list[b][$urandom_range(used_rows(b)-1)];
        if (row_granted_at[b][r] + ReadDelay <= cycle) begin
          rd_drive[b].valid  = 1'b1;
          rd_drive[b].free   = 1'b1;
          rd_drive[b].walker = 1'($urandom);
          rd_drive[b].row    = RowW'(r);
        end
      end else if ($urandom_range(99) < read_pct) begin
        rd_drive[b].valid = 1'b1;
        rd_drive[b].free  = 1'b0;
        rd_drive[b].row   = RowW'(row_list[b][$urandom_range(used_rows(b)-1)]);
      end
    end

    // Walker frees, some on a bank that takes a read free in the same cycle
    for (int b = 0; b < Banks; b++) begin
      walk_drive_valid[b] = 1'b0;
      walk_drive[b]       = walk_noise(b);
      if (used_rows(b) == 0 || $urandom_range(99) >= walk_chance) continue;
      begin
        int unsigned r;
        r = row_list[b][$urandom_range(used_rows(b)-1)];
        if (row_granted_at[b][r] + ReadDelay <= cycle &&
            !(rd_drive[b].valid && rd_drive[b].free && rd_drive[b].row == RowW'(r))) begin
          walk_drive_valid[b]     = 1'b1;
          walk_drive[b].addr.row = RowW'(r);
        end
      end
    end

    // Release frees, only in cycles without a read free of the bank
    for (int b = 0; b < Banks; b++) begin
      rel_drive_valid[b] = 1'b0;
      rel_drive[b]       = walk_noise(b);
      if (used_rows(b) == 0 || $urandom_range(99) >= walk_chance) continue;
      if (rd_drive[b].valid && rd_drive[b].free) continue;
      begin
        int unsigned r;
        r = row_list[b][$urandom_range(used_rows(b)-1)];
        if (row_granted_at[b][r] + ReadDelay <= cycle &&
            !(walk_drive_valid[b] && walk_drive[b].addr.row == RowW'(r))) begin
          rel_drive_valid[b]    = 1'b1;
          rel_drive[b].addr.row = RowW'(r);
        end
      end
    end
  endtask

  // Fields of a walker free that the unit ignores are random
  function automatic rd_req_t walk_noise(input int b);
    rd_req_t noise;
    noise           = rd_req_t'($bits(rd_req_t)'({$urandom, $urandom}));
    noise.addr.bank = BankW'(b);
    noise.free      = 1'b1;
    noise.tag       = '0;
    return noise;
  endfunction

  task automatic clear_reads();
    for (int b = 0; b < Banks; b++) begin
      rd_drive[b]         = '0;
      walk_drive_valid[b] = 1'b0;
      walk_drive[b]       = '0;
      rel_drive_valid[b]  = 1'b0;
      rel_drive[b]        = '0;
    end
  endtask

  task automatic clear_ports();
    for (int p = 0; p < Ports; p++) begin
      req_on[p]     = 1'b0;
      req[p]        = '0;
      cells_left[p] = 0;
      chain_on[p]   = 1'b0;
      chain_last[p] = '0;
      pkt_mcast[p]  = 1'b0;
      pkt_ct[p]     = 1'b0;
      pkt_copies[p] = 1;
      pkt_cells[p]  = 0;
      pkt_banks[p].delete();
      granted_now[p] = 1'b0;
      last_grant[p]  = 0;
      port_enable[p] = 1'b1;
    end
  endtask

  // Inputs change just after the falling edge, once the test thread has set
  // up the cycle, and outputs are sampled just before the rising edge. Reads
  // set by a test last one cycle unless random reads are on.
  always begin
    @(negedge clk);
    #1;
    for (int p = 0; p < Ports; p++) begin
      wr_req_valid[p] = req_on[p];
      wr_req[p]       = req[p];
    end
    for (int b = 0; b < Banks; b++) begin
      bank_rd[b]       = rd_drive[b];
      wk_free_valid[b] = walk_drive_valid[b];
      wk_free[b]       = walk_drive[b];
      rel_free_valid[b] = rel_drive_valid[b];
      rel_free[b]       = rel_drive[b];
    end
    #3;
    if (in_reset) begin
      for (int p = 0; p < Ports; p++) begin
        if (wr_gnt_valid[p] !== 1'b0) fail($sformatf("grant to port %0d in reset", p));
        granted_now[p] = 1'b0;
      end
      for (int b = 0; b < Banks; b++) begin
        if (bank_wr[b].valid !== 1'b0 || link_wr[b].valid !== 1'b0) begin
          fail($sformatf("bank %0d write in reset", b));
        end
      end
    end else begin
      check_cycle();
    end
    cycle++;
    if (cycle > cycle_limit) fail("watchdog expired");
    if (!in_reset) begin
      update_ports();
      if (auto_reads) update_reads();
      else clear_reads();
    end
  end

  task automatic step();
    @(negedge clk);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    auto_reads = 1'b0;
    load_pct   = 0;
    clear_ports();
    clear_reads();
    rst_n    = 1'b0;
    in_reset = 1'b1;
    repeat (cycles) step();
    rst_n = 1'b1;
    step();
    in_reset    = 1'b0;
    reset_cycle = cycle;
    model_reset();
    for (int p = 0; p < Ports; p++) last_grant[p] = cycle - 2;
  endtask

  task automatic set_policy(input int unsigned load, input int unsigned mode,
                            input int unsigned cells, input int unsigned frees,
                            input int unsigned reads, input int unsigned target);
    load_pct    = load;
    prev_mode   = mode;
    max_cells   = cells;
    free_pct    = frees;
    read_pct    = reads;
    target_used = target;
    alloc_limit = TotalCells;
    mcast_pct   = 0;
    walk_pct    = 0;
    ct_only     = 1'b0;
  endtask

  task automatic wait_no_requests(input int unsigned limit, input string what);
    int unsigned start;
    start = cycle;
    while (pending_requests() > 0) begin
      step();
      if (cycle - start > limit) fail(what);
    end
  endtask

  task automatic quiesce();
    load_pct = 0;
    wait_no_requests(2000, "requests never drained");
    auto_reads = 1'b0;
    repeat (CountLag + 2) step();
  endtask

  task automatic expect_free_count();
    if (free_cells !== CellCountW'(TotalCells - used_total)) begin
      fail($sformatf("free_cells %0d when idle, model %0d", free_cells, TotalCells - used_total));
    end
  endtask

  // Every row allocated with single-cell requests from all ports, none left
  // waiting at the end
  task automatic fill_all();
    set_policy(100, PrevNone, 1, 0, 0, TotalCells);
    auto_reads = 1'b0;
    check_wait = 1'b1;
    while (used_total < TotalCells) step();
    check_wait = 1'b0;
    quiesce();
  endtask

  task automatic free_rows(input int b, input int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      rd_drive[b].valid = 1'b1;
      rd_drive[b].free  = 1'b1;
      rd_drive[b].row   = RowW'(row_list[b][$urandom_range(used_rows(b)-1)]);
      step();
    end
  endtask

  // Rows of a full buffer freed for 200 cycles in every bank but one, by
  // reads or by the walker, with no new request. The buffer must fill again.
  task automatic free_all_but_one(input bit by_walker);
    int          full_bank;
    int unsigned start;
    full_bank = $urandom_range(Banks - 1);
    load_pct  = 0;
    for (int k = 0; k < 200; k++) begin
      for (int b = 0; b < Banks; b++) begin
        if (b == full_bank || used_rows(b) == 0) continue;
        if (by_walker) begin
          walk_drive_valid[b]    = 1'b1;
          walk_drive[b]          = walk_noise(b);
          walk_drive[b].addr.row = RowW'(row_list[b][$urandom_range(used_rows(b)-1)]);
        end else begin
          rd_drive[b].valid = 1'b1;
          rd_drive[b].free  = 1'b1;
          rd_drive[b].row   = RowW'(row_list[b][$urandom_range(used_rows(b)-1)]);
        end
      end
      step();
    end

    load_pct = 100;
    start    = cycle;
    while (used_total < TotalCells) begin
      step();
      if (cycle - start > 1000) begin
        fail($sformatf("rows freed by %s in the other banks not granted",
                       by_walker ? "the walker" : "reads"));
      end
    end
  endtask

  // Frees every row through reads and the walker, granting any request
  // still waiting on the way
  task automatic free_everything();
    load_pct   = 0;
    auto_reads = 1'b0;
    while (used_total > 0 || pending_requests() > 0) begin
      for (int b = 0; b < Banks; b++) begin
        if (used_rows(b) > 0) begin
          int unsigned r;
          r = row_list[b][$urandom_range(used_rows(b)-1)];
          if (row_granted_at[b][r] + ReadDelay <= cycle) begin
            rd_drive[b].valid = 1'b1;
            rd_drive[b].free  = 1'b1;
            rd_drive[b].row   = RowW'(r);
          end
        end
        if (used_rows(b) > 1 && $urandom_range(1) == 1) begin
          int unsigned r;
          r = row_list[b][$urandom_range(used_rows(b)-1)];
          if (row_granted_at[b][r] + ReadDelay <= cycle &&
              !(rd_drive[b].valid && rd_drive[b].row == RowW'(r))) begin
            walk_drive_valid[b]    = 1'b1;
            walk_drive[b]          = walk_noise(b);
            walk_drive[b].addr.row = RowW'(r);
          end
        end
      end
      step();
    end
    repeat (CountLag + 2) step();
    expect_free_count();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // All ports raise a request in the same cycle without link conflicts
  task automatic test_all_ports();
    set_policy(0, PrevNone, 72, 0, 0, TotalCells);
    repeat (SettleWindow + 4) step();
    for (int round = 0; round < 40; round++) begin
      int unsigned start;
      int unsigned first;
      start = cycle;
      for (int p = 0; p < Ports; p++) begin
        cells_left[p] = 2;
        new_request(p);
        req[p].prev_valid = (round > 0) && (round % 4 != 3);
        req[p].prev       = chain_last[p];
        // First cells, which are not kept apart
        req[p].first      = 1'b1;
        pkt_cells[p]      = 0;
        pkt_banks[p].delete();
      end
      first = 0;
      while (pending_requests() > 0) begin
        step();
        for (int p = 0; p < Ports; p++) begin
          if (granted_now[p]) begin
            if (first == 0) first = cycle;
            if (cycle != first)
              fail($sformatf("port %0d granted %0d cycles after the others", p, cycle - first));
          end
        end
        if (cycle - start > 10) fail("requests of all ports not granted");
      end
      free_pct    = 30;
      target_used = 400;
      auto_reads  = 1'b1;
      repeat (3 + $urandom_range(4)) step();
      auto_reads = 1'b0;
      step();
    end
    if (full_grant_cycles < 40) fail("fewer full grant cycles than rounds");
    quiesce();
    expect_free_count();
  endtask

  // Every request has its previous cell in one link bank. The first cells of
  // all ports go to the only bank with free rows, and the second cells then
  // request together once the other banks have rows again.
  task automatic test_link_conflict();
    for (int round = 0; round < 6; round++) begin
      int link_bank;
      fill_all();
      link_bank = $urandom_range(Banks - 1);
      free_rows(link_bank, Ports);
      repeat (SettleWindow) step();
      set_policy(0, PrevChain, 72, 0, 0, TotalCells);
      for (int p = 0; p < Ports; p++) begin
        cells_left[p] = 2;
        new_request(p);
      end
      wait_no_requests(4 * Ports + 20, "first cells not granted in the link bank");
      for (int p = 0; p < Ports; p++) begin
        if (chain_last[p].bank != BankW'(link_bank)) fail("first cell outside the link bank");
      end

      for (int k = 0; k < 4; k++) begin
        for (int b = 0; b < Banks; b++) begin
          if (b == link_bank) continue;
          rd_drive[b].valid = 1'b1;
          rd_drive[b].free  = 1'b1;
          rd_drive[b].row   = RowW'(row_list[b][$urandom_range(used_rows(b)-1)]);
        end
        step();
      end
      repeat (SettleWindow) step();
      for (int p = 0; p < Ports; p++) new_request(p);
      wait_no_requests(Ports + 8, "link-bank round robin left a port waiting");
      repeat (2) step();
    end
    free_everything();
  endtask

  // Skewed occupancy: the emptiest banks must be chosen first
  task automatic test_least_occupied();
    set_policy(100, PrevNone, 1, 0, 0, TotalCells);
    alloc_limit = 64 * Banks;
    while (used_total < 64 * Banks) step();
    quiesce();
    for (int round = 0; round < 8; round++) begin
      int          low_bank;
      int          mid_bank;
      int unsigned low_used;
      int unsigned least;
      low_bank = $urandom_range(Banks - 1);
      mid_bank = (low_bank + 1 + $urandom_range(Banks - 2)) % Banks;
      least    = Rows;
      for (int b = 0; b < Banks; b++) if (used_rows(b) < least) least = used_rows(b);
      free_rows(low_bank, used_rows(low_bank) - (least - 16));
      free_rows(mid_bank, used_rows(mid_bank) - (least - 6));
      repeat (SettleWindow + 4) step();
      low_used = used_rows(low_bank);
      if (trace) begin
        $display("low bank %0d used %0d, middle bank %0d used %0d", low_bank, low_used, mid_bank,
                 used_rows(mid_bank));
      end

      // Single requests from random ports go to the emptiest bank
      set_policy(0, PrevNone, 1, 0, 0, TotalCells);
      for (int k = 0; k < 10; k++) begin
        new_request($urandom_range(Ports - 1));
        wait_no_requests(20, "single request not granted");
        repeat (2) step();
      end
      if (used_rows(low_bank) != low_used + 10) begin
        fail($sformatf(
             "bank %0d with the fewest rows used got %0d of 10 grants",
             low_bank,
             used_rows(
                 low_bank
             ) - low_used
             ));
      end

      // Then all ports at once
      set_policy(100, PrevNone, 1, 0, 0, TotalCells);
      alloc_limit = used_total + 200;
      repeat (40) step();
      quiesce();
    end

    // One port writes stored packets of 40 cells beside a bank emptied far
    // below the others, which differ by a few rows. Most cells may not use
    // the emptied bank and must go to the least occupied of the rest.
    set_policy(100, PrevNone, 1, 0, 0, TotalCells);
    alloc_limit = used_total + 48 * Banks;
    while (used_total < alloc_limit) step();
    quiesce();
    begin
      int          low_bank;
      int unsigned least;
      low_bank = $urandom_range(Banks - 1);
      least    = Rows;
      for (int b = 0; b < Banks; b++) if (used_rows(b) < least) least = used_rows(b);
      if (least < 48) fail($sformatf("only %0d rows in the least-occupied bank", least));
      for (int b = 0; b < Banks; b++) begin
        free_rows(b, used_rows(b) - ((b == low_bank) ? least - 40 : least - $urandom_range(12)));
      end
    end
    repeat (SettleWindow + 4) step();

    set_policy(0, PrevChain, 40, 0, 0, TotalCells);
    watched_port  = $urandom_range(Ports - 1);
    watched_cells = 0;
    watched_apart = 0;
    for (int k = 0; k < 4 * 40; k++) begin
      if (cells_left[watched_port] == 0) cells_left[watched_port] = 40;
      new_request(watched_port);
      pkt_ct[watched_port]  = 1'b0;
      req[watched_port].ct  = 1'b0;
      wait_no_requests(20, "stored cell of the watched port not granted");
      repeat (3) step();
    end
    watched_port = -1;
    $display("least_occupied: %0d stored cells checked, %0d with the least-occupied bank excluded",
             watched_cells, watched_apart);
    if (watched_cells != 4 * 40 || watched_apart < watched_cells / 2) begin
      fail($sformatf("%0d stored cells checked, %0d with the least-occupied bank excluded",
                     watched_cells, watched_apart));
    end
  endtask

  // Fill every bank, stall, then release rows of one bank, then of all but one
  task automatic test_exhaust();
    int unsigned start;
    fill_all();
    set_policy(100, PrevNone, 1, 0, 0, TotalCells);
    alloc_limit = TotalCells + Ports;
    repeat (60) step();
    if (free_cells !== '0) fail($sformatf("free_cells %0d with every row allocated", free_cells));
    if (pending_requests() != Ports) fail("requests not all waiting with no free row");

    begin
      int b;
      b = $urandom_range(Banks - 1);
      free_rows(b, 40);
      start = cycle;
      while (used_total < TotalCells) begin
        step();
        if (cycle - start > 200) fail($sformatf("rows freed in bank %0d not granted", b));
      end
    end

    free_all_but_one(1'b0);
    free_everything();
  endtask

  // The last free row of a bank is granted in the cycle another row of that
  // bank is freed. The grant latency is not known, so the second free is
  // swept over a range of offsets.
  task automatic test_last_row();
    fill_all();
    set_policy(0, PrevNone, 1, 0, 0, TotalCells);
    for (int offset = 1; offset < 25; offset++) begin
      int          b;
      int unsigned start;
      int unsigned first_row;
      int unsigned second_row;
      b          = offset % Banks;
      first_row  = row_list[b][$urandom_range(used_rows(b)-1)];
      second_row = first_row;
      while (second_row == first_row) second_row = row_list[b][$urandom_range(used_rows(b)-1)];
      cells_left[0] = 2;
      new_request(0);
      rd_drive[b].valid = 1'b1;
      rd_drive[b].free = 1'b1;
      rd_drive[b].row = RowW'(first_row);
      start = cycle;
      while (used_total != TotalCells || cycle <= start + offset || req_on[0]) begin
        step();
        if (cycle == start + offset) begin
          rd_drive[b].valid = 1'b1;
          rd_drive[b].free  = 1'b1;
          rd_drive[b].row   = RowW'(second_row);
        end
        if (!req_on[0] && used_total < TotalCells) new_request(0);
        if (cycle - start > 100) fail($sformatf("freed rows of bank %0d not granted", b));
      end
      repeat (CountLag + 2) step();
      expect_free_count();
    end
    if (last_row_hits == 0) fail("last free row never granted in the cycle of a free");
    free_everything();
  endtask

  // Lowest offer of a port in this cycle that its packet's latest banks allow
  function automatic int lowest_allowed_offer(input int p);
    int phase;
    phase = 0;
    for (int b = 0; b < Banks; b++) if (dut.offer_base[b]) phase = b;
    for (int k = 0; k < Banks / 2; k++) begin
      if (!in_latest_banks(p, (p + phase + 2 * k) % Banks)) return (p + phase + 2 * k) % Banks;
    end
    return -1;
  endfunction

  // Cut-through packets of every port beside one bank emptied far below the
  // others. Withheld cells of several ports then have that bank as their
  // lowest allowed offer in consecutive cycles, and cut-through reservations
  // are granted beside ranked cut-through cells. The gap is checked in every
  // cycle by check_cycle.
  int          offer_last_cycle[Banks];

  task automatic count_ct_cases();
    int ranked_ct;
    int spread_ct;
    int held_ct;
    ranked_ct = 0;
    spread_ct = 0;
    held_ct   = 0;
    for (int p = 0; p < Ports; p++) begin
      if (!req_on[p] || !req[p].ct) continue;
      if (dut.port_gnt[p] && dut.spread_req[p]) spread_ct++;
      if (dut.port_gnt[p] && !dut.spread_req[p]) ranked_ct++;
      if (dut.req_withheld[p]) begin
        int offer;
        held_ct++;
        offer = lowest_allowed_offer(p);
        if (offer >= 0) begin
          if (offer_last_cycle[offer] + 1 == cycle) ct_same_offer++;
          offer_last_cycle[offer] = cycle;
        end
      end
    end
    if (spread_ct > 0 && ranked_ct > 0) ct_mixed_cycles++;
    if (held_ct >= 2) ct_withheld_cycles++;
  endtask

  task automatic test_ct_reserve();
    set_policy(100, PrevNone, 1, 0, 0, TotalCells);
    alloc_limit = 64 * Banks;
    while (used_total < alloc_limit) step();
    quiesce();
    for (int b = 0; b < Banks; b++) offer_last_cycle[b] = 0;
    for (int round = 0; round < 8; round++) begin
      int          low_bank;
      int unsigned least;
      low_bank = $urandom_range(Banks - 1);
      least    = Rows;
      for (int b = 0; b < Banks; b++) if (used_rows(b) < least) least = used_rows(b);
      if (least < 48) fail($sformatf("only %0d rows in the least-occupied bank", least));
      free_rows(low_bank, used_rows(low_bank) - (least - 40));
      repeat (SettleWindow + 4) step();

      set_policy(100, (round % 2 == 0) ? PrevNone : PrevChain, 24, 0, 0, TotalCells);
      ct_only     = 1'b1;
      alloc_limit = used_total + 1200;
      for (int c = 0; c < 400; c++) begin
        count_ct_cases();
        step();
      end
      quiesce();

      // Every bank is brought back to a few rows above the old least, so the
      // next round starts from occupancies a few rows apart again
      set_policy(100, PrevNone, 1, 0, 0, TotalCells);
      alloc_limit = used_total;
      for (int b = 0; b < Banks; b++) begin
        if (used_rows(b) > least + 8) free_rows(b, used_rows(b) - least - $urandom_range(8));
      end
      for (int b = 0; b < Banks; b++) begin
        alloc_limit += (used_rows(b) < least) ? least - used_rows(b) : 0;
      end
      while (used_total < alloc_limit) step();
      quiesce();
    end
    $display("ct_reserve: %0d cut-through writes checked, %0d of them 2 cycles after the last",
             ct_gap_checks, ct_gap_two);
    $display("ct_reserve: %0d cycles with reserved and ranked cut-through grants, %0d with two or more withheld, %0d same lowest offer in consecutive cycles",
             ct_mixed_cycles, ct_withheld_cycles, ct_same_offer);
    if (ct_gap_checks < 5000 || ct_gap_two < 50 || ct_mixed_cycles < 200 ||
        ct_withheld_cycles < 100 || ct_same_offer < 20) begin
      fail("cut-through reservation cases not reached");
    end
    free_everything();
  endtask

  task automatic test_random();
    set_policy(60, PrevChain, 72, 10, 15, TotalCells / 2);
    auto_reads = 1'b1;
    for (int c = 0; c < 30000; c++) begin
      if (c % 3000 == 0) begin
        set_policy($urandom_range(10, 100), (c % 6000 == 0) ? PrevChain : PrevNone, $urandom_range(
                   1, 72), $urandom_range(0, 40), $urandom_range(0, 30), $urandom_range(
                   100, TotalCells - 100));
        mcast_pct = $urandom_range(0, 60);
        walk_pct  = $urandom_range(0, 30);
      end
      step();
    end
    quiesce();
    expect_free_count();
    $display("random: %0d stored cells after the first, %0d granted 2 or more cycles late",
             apart_grants, apart_late);
    free_everything();
  endtask

  // Multicast packets alone, then mixed with unicast, with and without
  // previous cells. Every cell after a packet's first must avoid the banks of
  // its previous cells, and a waiting multicast cell must still be granted.
  task automatic test_mcast_spread();
    set_policy(100, PrevNone, 72, 20, 10, TotalCells / 2);
    mcast_pct  = 100;
    auto_reads = 1'b1;
    check_wait = 1'b1;
    repeat (8000) step();
    if (spread_grants < Ports * 1000) begin
      fail($sformatf("%0d multicast cells after the first in 8,000 cycles", spread_grants));
    end

    set_policy(90, PrevChain, 72, 20, 10, TotalCells / 2);
    mcast_pct  = 50;
    walk_pct   = 15;
    auto_reads = 1'b1;
    repeat (8000) step();

    // Short multicast packets against a nearly full buffer
    set_policy(100, PrevNone, 4, 5, 0, TotalCells - 200);
    mcast_pct  = 100;
    auto_reads = 1'b1;
    repeat (8000) step();
    check_wait = 1'b0;
    quiesce();
    expect_free_count();
    $display("mcast_spread: %0d multicast cells after the first, longest wait %0d cycles",
             spread_grants, max_spread_wait);
    free_everything();
  endtask

  // Read frees and walker frees together, often on one bank in one cycle.
  // Afterwards every row must be granted exactly once more before the unit
  // runs out, which checks that neither free list lost or repeated a row.
  task automatic test_walker_free();
    int unsigned start;
    set_policy(70, PrevChain, 72, 20, 10, TotalCells / 2);
    walk_pct   = 30;
    mcast_pct  = 20;
    auto_reads = 1'b1;
    check_wait = 1'b1;
    repeat (10000) step();
    check_wait = 1'b0;

    // Short packets against a nearly full buffer
    set_policy(100, PrevNone, 8, 5, 0, TotalCells - 100);
    walk_pct   = 20;
    auto_reads = 1'b1;
    repeat (5000) step();
    quiesce();
    expect_free_count();
    if (paired_frees < 1000) begin
      fail($sformatf("%0d read and walker frees on one bank in one cycle", paired_frees));
    end
    if (release_frees < 1000) fail($sformatf("only %0d release frees", release_frees));

    // Refill to the last row
    fill_all();
    set_policy(100, PrevNone, 1, 0, 0, TotalCells);
    alloc_limit = TotalCells + Ports;
    repeat (60) step();
    if (free_cells !== '0) fail($sformatf("free_cells %0d with every row allocated", free_cells));
    if (pending_requests() != Ports) fail("requests not all waiting with no free row");

    // Two rows of one full bank freed in one cycle
    for (int round = 0; round < 40; round++) begin
      int          b;
      int unsigned read_row;
      int unsigned walk_row;
      b        = $urandom_range(Banks - 1);
      read_row = row_list[b][$urandom_range(used_rows(b)-1)];
      walk_row = read_row;
      while (walk_row == read_row) walk_row = row_list[b][$urandom_range(used_rows(b)-1)];
      rd_drive[b].valid      = 1'b1;
      rd_drive[b].free       = 1'b1;
      rd_drive[b].row        = RowW'(read_row);
      walk_drive_valid[b]    = 1'b1;
      walk_drive[b]          = walk_noise(b);
      walk_drive[b].addr.row = RowW'(walk_row);
      start                  = cycle;
      step();
      while (used_total < TotalCells) begin
        step();
        if (cycle - start > 100) fail($sformatf("rows freed in bank %0d not granted", b));
      end
    end

    // Walker frees alone in every bank but one
    free_all_but_one(1'b1);
    free_everything();
  endtask

  task automatic test_reset();
    for (int round = 0; round < 4; round++) begin
      set_policy(80, PrevChain, 72, 10, 10, TotalCells / 4);
      auto_reads = 1'b1;
      repeat (1000 + $urandom_range(1000)) step();
      apply_reset(1 + $urandom_range(3));
      set_policy(80, PrevNone, 72, 10, 10, TotalCells / 4);
      walk_pct   = 10;
      auto_reads = 1'b1;
      repeat (500) step();
      quiesce();
      expect_free_count();
    end
    free_everything();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  task automatic run_one(input string name);
    test_name         = name;
    cycle             = 0;
    cycle_limit       = 200000;
    grants_total      = 0;
    full_grant_cycles = 0;
    rank_checks       = 0;
    last_row_hits     = 0;
    conflict_cycle    = 0;
    max_wait_seen     = 0;
    spread_grants     = 0;
    max_spread_wait   = 0;
    apart_grants      = 0;
    apart_late        = 0;
    walk_frees        = 0;
    paired_frees      = 0;
    release_frees     = 0;
    watched_port      = -1;
    check_wait        = 1'b0;
    ct_gap_checks     = 0;
    ct_gap_two        = 0;
    ct_mixed_cycles   = 0;
    ct_withheld_cycles = 0;
    ct_same_offer     = 0;
    set_policy(0, PrevNone, 1, 0, 0, TotalCells);
    apply_reset(4);
    case (name)
      "all_ports":      test_all_ports();
      "link_conflict":  test_link_conflict();
      "least_occupied": test_least_occupied();
      "exhaust":        test_exhaust();
      "last_row":       test_last_row();
      "random":         test_random();
      "mcast_spread":   test_mcast_spread();
      "reset":          test_reset();
      "walker_free":    test_walker_free();
      "ct_reserve":     test_ct_reserve();
      default:          fail("unknown test");
    endcase
    if (rank_checks == 0) fail("bank ranking never checked");
    $display("%s: %0d grants, %0d ranking checks, longest wait %0d cycles", name, grants_total,
             rank_checks, max_wait_seen);
    $display("%s: %0d walker frees, %0d of them beside a read free, %0d release frees", name,
             walk_frees, paired_frees, release_frees);
    $display("TEST %s PASS", name);
  endtask

  initial begin
    string names[$];
    string name;
    names = '{
        "all_ports",
        "link_conflict",
        "least_occupied",
        "exhaust",
        "last_row",
        "random",
        "mcast_spread",
        "reset",
        "walker_free",
        "ct_reserve"
    };
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", name)) name = "all";
    trace = $test$plusargs("trace");
    rst_n    = 1'b0;
    in_reset = 1'b1;
    cycle_limit = 1000;
    clear_ports();
    clear_reads();
    model_reset();
    @(negedge clk);
    if (name == "all") begin
      foreach (names[i]) run_one(names[i]);
    end else begin
      run_one(name);
    end
    $finish;
  end

endmodule
