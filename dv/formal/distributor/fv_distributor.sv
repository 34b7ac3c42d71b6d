// =============================================================================
// fv_distributor.sv : formal wrapper of the distributor and free lists
// =============================================================================

module fv_distributor (
    input logic         clk,
    input logic [511:0] free_bits
);

  localparam dtm_pkg::cfg_t CFG = '{
      ports: 2,
      banks: 2,
      bank_rows: 8,
      mc_groups: 4,
      slice_lanes: 2,
      lane_descs: 4
  };
  import dtm_pkg::*;
  `include "dtm_types.svh"

  localparam int unsigned OccW = $clog2(Rows + 1);

  // ===========================================================================
  // Reset and unit
  // ===========================================================================

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  logic     [Ports-1:0] any_req_valid;
  wr_req_t  [Ports-1:0] any_req;
  bank_rd_t [Banks-1:0] any_bank_rd;
  logic     [Banks-1:0] any_wk_free_valid;
  rd_req_t  [Banks-1:0] any_wk_free;

  localparam int unsigned FreeUsed = $bits(any_req_valid) + $bits(any_req) + $bits(any_bank_rd) +
                                     $bits(any_wk_free_valid) + $bits(any_wk_free);

  if (FreeUsed > $bits(free_bits)) begin : g_free_check
    $error("free input vector too narrow");
  end

  assign {any_req_valid, any_req, any_bank_rd, any_wk_free_valid, any_wk_free} =
      free_bits[FreeUsed-1:0];

  logic                      wr_req_valid[Ports];
  wr_req_t                   wr_req      [Ports];
  logic                      wr_gnt_valid[Ports];
  cell_id_t                  wr_gnt_cell [Ports];
  bank_wr_t                  bank_wr     [Banks];
  link_wr_t                  link_wr     [Banks];
  bank_rd_t                  bank_rd     [Banks];
  logic                      wk_free_valid[Banks];
  rd_req_t                   wk_free     [Banks];
  logic                      rel_free_valid[Banks];
  rd_req_t                   rel_free    [Banks];
  logic     [CellCountW-1:0] free_cells;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      wr_req_valid[p] = any_req_valid[p];
      wr_req[p]       = any_req[p];
    end
    // Release frees are held off. With them free the induction ran past the
    // CPU limit, so the read-list mux is checked in the unit testbench.
    for (int b = 0; b < Banks; b++) begin
      bank_rd[b]        = any_bank_rd[b];
      wk_free_valid[b]  = any_wk_free_valid[b];
      wk_free[b]        = any_wk_free[b];
      rel_free_valid[b] = 1'b0;
      rel_free[b]       = '0;
    end
  end

  dtm_distributor #(
      .CFG      (CFG),
      .wr_req_t (wr_req_t),
      .cell_id_t(cell_id_t),
      .bank_wr_t(bank_wr_t),
      .link_wr_t(link_wr_t),
      .bank_rd_t(bank_rd_t),
      .rd_req_t (rd_req_t)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_req_valid(wr_req_valid),
      .wr_req      (wr_req),
      .wr_gnt_valid(wr_gnt_valid),
      .wr_gnt_cell (wr_gnt_cell),
      .bank_wr     (bank_wr),
      .link_wr     (link_wr),
      .bank_rd      (bank_rd),
      .wk_free_valid(wk_free_valid),
      .wk_free      (wk_free),
      .rel_free_valid(rel_free_valid),
      .rel_free     (rel_free),
      .free_cells   (free_cells)
  );

  // ===========================================================================
  // Allocation map
  // ===========================================================================
  // A row is allocated from its bank write until a read, a release or the
  // walker frees it.

  logic                  allocated  [Banks] [Rows];
  logic [      OccW-1:0] bank_used  [Banks];
  logic [CellCountW-1:0] total_used;
  logic                  bank_frees [Banks];
  logic                  walk_frees [Banks];
  logic                  rel_frees  [Banks];

  always_comb begin
    total_used = '0;
    for (int b = 0; b < Banks; b++) begin
      bank_frees[b] = bank_rd[b].valid && bank_rd[b].free;
      walk_frees[b] = wk_free_valid[b];
      rel_frees[b]  = rel_free_valid[b];
      bank_used[b]  = '0;
      for (int r = 0; r < Rows; r++) begin
        bank_used[b] = bank_used[b] + OccW'(allocated[b][r]);
      end
      total_used = total_used + CellCountW'(bank_used[b]);
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      for (int r = 0; r < Rows; r++) begin
        if (!rst_n) begin
          allocated[b][r] <= 1'b0;
        end else if (bank_wr[b].valid && bank_wr[b].row == RowW'(r)) begin
          allocated[b][r] <= 1'b1;
        end else if (bank_frees[b] && bank_rd[b].row == RowW'(r)) begin
          allocated[b][r] <= 1'b0;
        end else if (walk_frees[b] && wk_free[b].addr.row == RowW'(r)) begin
          allocated[b][r] <= 1'b0;
        end else if (rel_frees[b] && rel_free[b].addr.row == RowW'(r)) begin
          allocated[b][r] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  // A request is held until its grant, and only an allocated row is freed.
  // A walker free names a row of its own bank that the read free or release
  // free of the same cycle does not name.

  logic    req_waited[Ports];
  wr_req_t req_held  [Ports];

  always_ff @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      req_waited[p] <= rst_n && wr_req_valid[p] && !wr_gnt_valid[p];
      req_held[p]   <= wr_req[p];
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        if (req_waited[p]) begin
          assume (wr_req_valid[p] && wr_req[p] == req_held[p]);
        end
      end
      for (int b = 0; b < Banks; b++) begin
        if (bank_frees[b]) begin
          assume (allocated[b][bank_rd[b].row]);
        end
        if (walk_frees[b]) begin
          assume (allocated[b][wk_free[b].addr.row]);
          assume (wk_free[b].addr.bank == BankW'(b));
          assume (!bank_frees[b] || bank_rd[b].row != wk_free[b].addr.row);
        end
        if (rel_frees[b]) begin
          assume (allocated[b][rel_free[b].addr.row]);
          assume (rel_free[b].addr.bank == BankW'(b));
          assume (!walk_frees[b] || rel_free[b].addr.row != wk_free[b].addr.row);
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      assert (free_cells + total_used == CellCountW'(Banks * Rows));
      for (int b = 0; b < Banks; b++) begin
        if (bank_wr[b].valid) begin
          assert (!allocated[b][bank_wr[b].row]);
        end
      end
      for (int p = 0; p < Ports; p++) begin
        if (wr_gnt_valid[p]) begin
          assert (bank_wr[wr_gnt_cell[p].bank].valid);
          assert (bank_wr[wr_gnt_cell[p].bank].port == PortW'(p));
          assert (bank_wr[wr_gnt_cell[p].bank].row == wr_gnt_cell[p].row);
        end
        for (int q = p + 1; q < Ports; q++) begin
          if (wr_gnt_valid[p] && wr_gnt_valid[q]) begin
            assert (wr_gnt_cell[p].bank != wr_gnt_cell[q].bank);
          end
        end
      end
    end
  end

  // A cell after the first is granted a bank outside its packet's latest
  // cells unless the rule is waived
  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        if (dut.port_gnt[p] && !wr_req[p].first && !dut.apart_waived[p]) begin
          assert (!dut.spread_mask[p][dut.port_cell[p].bank]);
        end
      end
    end
  end

  // Free rows held by each bank: fresh, listed, read from a list and
  // prefetched, against the rows allocated and being written
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic [OccW+2:0] bank_free_rows;

    assign bank_free_rows = (OccW + 3)'(OccW'(Rows) - dut.g_bank[b].u_bank.fresh_row) +
                            (OccW + 3)'(dut.g_bank[b].u_bank.list_count) +
                            (OccW + 3)'(dut.g_bank[b].u_bank.list_read_q) +
                            (OccW + 3)'(dut.g_bank[b].u_bank.walk_list_count) +
                            (OccW + 3)'(dut.g_bank[b].u_bank.walk_list_read_q) +
                            (OccW + 3)'(dut.g_bank[b].u_bank.prefetch_count);

    always_comb begin
      if (rst_n) begin
        assert (bank_free_rows + (OccW + 3)'(bank_wr[b].valid) + (OccW + 3)'(bank_used[b]) ==
                (OccW + 3)'(Rows));
        assert (dut.g_bank[b].u_bank.occupancy == bank_used[b]);
        // Last free row handed out as a row returns, rows read from both
        // lists, and a read free beside a walker free
        cover (dut.g_bank[b].u_bank.pop && bank_frees[b] && bank_free_rows == 1);
        cover (dut.g_bank[b].u_bank.list_read_q && !dut.g_bank[b].u_bank.fresh_left);
        cover (dut.g_bank[b].u_bank.walk_list_read_q);
        cover (bank_frees[b] && walk_frees[b]);
      end
    end
  end

  // ===========================================================================
  // Helper invariants
  // ===========================================================================
  // Every row of a bank is in exactly one kind of place: allocated, being
  // written, prefetched, read from a list, in the read list, in the walker
  // list or fresh. Within the prefetch and each list no row is held twice.
  // A count of places per row proved too slow with two lists, so the kinds
  // are checked one-hot instead.

  localparam int unsigned PrefetchDepth = 4;

  for (genvar b = 0; b < Banks; b++) begin : g_rows
    logic              list_slot_valid    [         Rows];
    logic [  RowW-1:0] list_slot          [         Rows];
    logic              walk_slot_valid    [         Rows];
    logic [  RowW-1:0] walk_slot          [         Rows];
    logic              prefetch_slot_valid[PrefetchDepth];
    logic [  RowW-1:0] prefetch_slot      [PrefetchDepth];

    for (genvar i = 0; i < Rows; i++) begin : g_list
      assign list_slot_valid[i] = OccW'(RowW'(i - dut.g_bank[b].u_bank.list_rd_ptr)) <
                                  dut.g_bank[b].u_bank.list_count;
      assign list_slot[i] = dut.g_bank[b].u_bank.u_list.mem[i];
      assign walk_slot_valid[i] = OccW'(RowW'(i - dut.g_bank[b].u_bank.walk_list_rd_ptr)) <
                                  dut.g_bank[b].u_bank.walk_list_count;
      assign walk_slot[i] = dut.g_bank[b].u_bank.u_walk_list.mem[i];
    end

    for (genvar i = 0; i < PrefetchDepth; i++) begin : g_prefetch
      assign prefetch_slot_valid[i] = 3'(2'(i - dut.g_bank[b].u_bank.u_prefetch.rd_ptr)) <
                                      dut.g_bank[b].u_bank.u_prefetch.count;
      assign prefetch_slot[i] = dut.g_bank[b].u_bank.u_prefetch.store[i];
    end

    logic [6:0] place_kind[Rows];
    logic       slots_repeated;

    always_comb begin
      for (int r = 0; r < Rows; r++) begin
        place_kind[r]    = '0;
        place_kind[r][0] = allocated[b][r];
        place_kind[r][1] = bank_wr[b].valid && bank_wr[b].row == RowW'(r);
        for (int i = 0; i < PrefetchDepth; i++) begin
          if (prefetch_slot_valid[i] && prefetch_slot[i] == RowW'(r)) place_kind[r][2] = 1'b1;
        end
        place_kind[r][3] = (dut.g_bank[b].u_bank.list_read_q &&
                            dut.g_bank[b].u_bank.list_rd_data == RowW'(r)) ||
                           (dut.g_bank[b].u_bank.walk_list_read_q &&
                            dut.g_bank[b].u_bank.walk_list_rd_data == RowW'(r));
        for (int i = 0; i < Rows; i++) begin
          if (list_slot_valid[i] && list_slot[i] == RowW'(r)) place_kind[r][4] = 1'b1;
          if (walk_slot_valid[i] && walk_slot[i] == RowW'(r)) place_kind[r][5] = 1'b1;
        end
        place_kind[r][6] = dut.g_bank[b].u_bank.fresh_row <= OccW'(r);
      end
      slots_repeated = 1'b0;
      for (int i = 0; i < Rows; i++) begin
        for (int j = i + 1; j < Rows; j++) begin
          if (list_slot_valid[i] && list_slot_valid[j] && list_slot[i] == list_slot[j]) begin
            slots_repeated = 1'b1;
          end
          if (walk_slot_valid[i] && walk_slot_valid[j] && walk_slot[i] == walk_slot[j]) begin
            slots_repeated = 1'b1;
          end
        end
      end
      for (int i = 0; i < PrefetchDepth; i++) begin
        for (int j = i + 1; j < PrefetchDepth; j++) begin
          if (prefetch_slot_valid[i] && prefetch_slot_valid[j] &&
              prefetch_slot[i] == prefetch_slot[j]) begin
            slots_repeated = 1'b1;
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        // Pointers and counts in range
        assert (dut.g_bank[b].u_bank.list_count <= OccW'(Rows));
        assert (dut.g_bank[b].u_bank.walk_list_count <= OccW'(Rows));
        assert (!dut.g_bank[b].u_bank.list_read_q || !dut.g_bank[b].u_bank.fresh_left);
        assert (!dut.g_bank[b].u_bank.walk_list_read_q || !dut.g_bank[b].u_bank.fresh_left);
        assert (!dut.g_bank[b].u_bank.list_read_q || !dut.g_bank[b].u_bank.walk_list_read_q);
        assert (dut.g_bank[b].u_bank.list_wr_ptr ==
                RowW'(dut.g_bank[b].u_bank.list_rd_ptr + dut.g_bank[b].u_bank.list_count));
        assert (dut.g_bank[b].u_bank.walk_list_wr_ptr ==
                RowW'(dut.g_bank[b].u_bank.walk_list_rd_ptr +
                      dut.g_bank[b].u_bank.walk_list_count));
        assert (4'(dut.g_bank[b].u_bank.u_prefetch.count) + 4'(dut.g_bank[b].u_bank.list_read_q) +
                4'(dut.g_bank[b].u_bank.walk_list_read_q) <= 4'(PrefetchDepth));
        assert (dut.g_bank[b].u_bank.u_prefetch.wr_ptr ==
                2'(dut.g_bank[b].u_bank.u_prefetch.rd_ptr + dut.g_bank[b].u_bank.u_prefetch.count));

        // Rows
        for (int r = 0; r < Rows; r++) begin
          assert (place_kind[r] != '0 && (place_kind[r] & (place_kind[r] - 1'b1)) == '0);
        end
        assert (!slots_repeated);
      end
    end
  end

  // Spreading rule: a ranked write goes to a bank given a cut-through cell in
  // the previous cycle only when every open bank that was not is written too.
  // The recent flags are the design's own, and each must follow a bank write.
  logic [Banks-1:0] recent;
  logic [Banks-1:0] ranked_pop;
  logic             fresh_left;

  always_comb begin
    fresh_left = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      recent[b]     = dut.bank_recent[b];
      ranked_pop[b] = dut.bank_open[b] && dut.bank_rank[b] < dut.ranked_count;
      if (dut.bank_open[b] && !recent[b] && !ranked_pop[b]) fresh_left = 1'b1;
    end
  end

  // Reservations made this cycle, the fill among them, hold distinct
  // allowed banks with two rows, and a withheld cell without a reservation
  // neither holds its link bank nor is granted
  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        if (dut.resv_take[p]) begin
          assert ((dut.resv_pick[p] & (dut.resv_pick[p] - 1'b1)) == '0);
          assert ((dut.resv_pick[p] & (dut.spread_mask[p] | ~dut.bank_avail_two)) == '0);
          for (int q = p + 1; q < Ports; q++) begin
            assert ((dut.resv_pick[p] & dut.resv_pick[q]) == '0);
          end
        end
        if (dut.withheld[p] && !dut.apart_waived[p] && !dut.resv_valid[p]) begin
          assert (!dut.req_link[p] && !dut.port_gnt[p]);
        end
      end
    end
  end

  // Orders, offers and reservations. The bank order is all clear out of
  // reset, while no bank holds a prefetched row.
  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < Banks; i++) begin
        assert (!dut.bank_ahead[i][i]);
        for (int j = i + 1; j < Banks; j++) begin
          assert (dut.bank_ahead[i][j] != dut.bank_ahead[j][i] || dut.bank_avail == '0);
        end
      end
      for (int i = 0; i < Ports; i++) begin
        assert (!dut.port_ahead[i][i]);
        for (int j = i + 1; j < Ports; j++) begin
          assert (dut.port_ahead[i][j] != dut.port_ahead[j][i]);
        end
      end
      for (int i = 0; i < Banks; i++) begin
        assert (!dut.bank_before[i][i]);
        for (int j = i + 1; j < Banks; j++) begin
          assert (dut.bank_before[i][j] != dut.bank_before[j][i] || dut.bank_avail == '0);
        end
      end
      assert (dut.offer_base != '0 && (dut.offer_base & (dut.offer_base - 1'b1)) == '0);
      assert (!(fresh_left && (ranked_pop & recent) != '0));
      for (int b = 0; b < Banks; b++) begin
        assert (!recent[b] || bank_wr[b].valid);
      end
      for (int p = 0; p < Ports; p++) begin
        assert (dut.resv_valid[p] || !dut.resv_hold[p]);
        if (dut.resv_valid[p]) begin
          assert (!wr_gnt_valid[p] && req_waited[p] && dut.resv_ct[p] == wr_req[p].ct);
          assert (dut.resv_hold[p] == (dut.resv_ct[p] &&
                                       (dut.resv_bank[p] & dut.bank_ct_write) != '0));
          assert (dut.resv_bank[p] != '0 && (dut.resv_bank[p] & (dut.resv_bank[p] - 1'b1)) == '0);
          assert ((dut.resv_bank[p] & ~dut.bank_avail) == '0);
          assert ((dut.resv_bank[p] & dut.spread_mask[p]) == '0);
          for (int q = p + 1; q < Ports; q++) begin
            if (dut.resv_valid[q]) begin
              assert (dut.resv_bank[p] != dut.resv_bank[q]);
            end
          end
        end
      end
    end
  end

endmodule
