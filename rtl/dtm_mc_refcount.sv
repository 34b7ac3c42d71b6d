// =============================================================================
// dtm_mc_refcount.sv : multicast reference counts and release jobs
// =============================================================================

module dtm_mc_refcount #(
    parameter  dtm_pkg::cfg_t CFG        = dtm_pkg::FULL_CFG,
    parameter  type           bank_wr_t  = logic,
    parameter  type           walk_job_t = logic,
    localparam int unsigned   Ports      = CFG.ports,
    localparam int unsigned   Banks      = CFG.banks
) (
    input  logic      clk,
    input  logic      rst_n,
    input  bank_wr_t  bank_wr      [Banks],
    input  logic      mc_done_valid[Ports],
    input  walk_job_t mc_done      [Ports],
    output logic      mc_done_ready[Ports],
    output logic      rel_valid    [Banks],
    output walk_job_t rel_job      [Banks],
    input  logic      rel_ready    [Banks]
);

  localparam int unsigned Rows        = CFG.bank_rows;
  localparam int unsigned BankW       = dtm_pkg::bank_w(CFG);
  localparam int unsigned RowW        = dtm_pkg::row_w(CFG);
  localparam int unsigned CountW      = dtm_pkg::port_w(CFG) + 1;
  localparam int unsigned InDepth     = 2;
  localparam int unsigned InCountW    = $clog2(InDepth + 1);
  localparam int unsigned RelDepth    = 4;
  localparam int unsigned RelCountW   = $clog2(RelDepth + 1);
  localparam int unsigned PortIndexW  = dtm_pkg::port_w(CFG);

  typedef logic [Ports-1:0] port_set_t;

  // ===========================================================================
  // Completion inputs
  // ===========================================================================

  logic      in_pop  [Ports];
  walk_job_t in_head [Ports];
  logic      in_empty[Ports];
  logic      in_full [Ports];

  for (genvar p = 0; p < Ports; p++) begin : g_in

    logic [InCountW-1:0] in_count;

    assign mc_done_ready[p] = !in_full[p];

    dtm_fifo #(
        .T    (walk_job_t),
        .DEPTH(InDepth)
    ) u_in (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (mc_done_valid[p] && !in_full[p]),
        .push_data(mc_done[p]),
        .pop      (in_pop[p]),
        .head     (in_head[p]),
        .empty    (in_empty[p]),
        .full     (in_full[p]),
        .count    (in_count)
    );

`ifndef SYNTHESIS
    a_in_count :
    assert property (@(posedge clk) disable iff (!rst_n) in_count <= InCountW'(InDepth))
    else $error("completion FIFO count out of range");
`endif

  end : g_in

  // ===========================================================================
  // Same packet at several ports
  // ===========================================================================
  // Heads naming one packet ID are compared pairwise ahead of the bank
  // choice, so a bank takes every completion of its chosen packet in one
  // decrement without a compare behind its arbiter.

  port_set_t same_packet[Ports];

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      for (int q = 0; q < Ports; q++) begin
        same_packet[p][q] = !in_empty[p] && !in_empty[q] && (in_head[p].head == in_head[q].head);
      end
    end
  end

  // ===========================================================================
  // Bank pipelines
  // ===========================================================================

  port_set_t bank_take[Banks];

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      in_pop[p] = 1'b0;
      for (int b = 0; b < Banks; b++) begin
        in_pop[p] = in_pop[p] || bank_take[b][p];
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank

    // -------------------------------------------------------------------------
    // Choice of a packet
    // -------------------------------------------------------------------------

    port_set_t             bank_req;
    port_set_t             grant;
    logic [PortIndexW-1:0] grant_idx;
    logic                  grant_valid;
    port_set_t             merge;
    logic [    CountW-1:0] merge_count;
    logic                  load;

    // Decrement waiting for its RAM read
    logic                  read_valid;
    logic [      RowW-1:0] read_row;
    logic [    CountW-1:0] read_amount;
    walk_job_t             read_job;
    logic                  read_go;

    // Decrement holding the read data, written back this cycle
    logic                  mod_valid;
    logic [      RowW-1:0] mod_row;
    logic [    CountW-1:0] mod_amount;
    walk_job_t             mod_job;
    logic                  mod_bypass;
    logic [    CountW-1:0] mod_bypass_count;
    logic                  mod_held;
    logic [    CountW-1:0] mod_held_count;
    logic [    CountW-1:0] mod_old;
    logic [    CountW-1:0] mod_new;
    logic                  mod_stall;
    logic                  mod_write;

    logic                  set;
    logic [    CountW-1:0] ram_rd_data;
    logic                  ram_wr_en;
    logic [      RowW-1:0] ram_wr_row;
    logic [    CountW-1:0] ram_wr_data;

    logic                  rel_push;
    logic                  rel_empty;
    logic                  rel_full;
    logic [ RelCountW-1:0] rel_count;

    always_comb begin
      for (int p = 0; p < Ports; p++) begin
        bank_req[p] = !in_empty[p] && (in_head[p].head.bank == BankW'(b));
      end
    end

    dtm_rr_arb #(
        .N(Ports)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (bank_req),
        .advance    (load),
        .grant      (grant),
        .grant_idx  (grant_idx),
        .grant_valid(grant_valid)
    );

    always_comb begin
      merge = '0;
      for (int p = 0; p < Ports; p++) begin
        merge[p] = bank_req[p] && ((same_packet[p] & grant) != '0);
      end
      merge_count = CountW'($countones(merge));
    end

    assign load         = grant_valid && (!read_valid || read_go);
    assign bank_take[b] = load ? merge : '0;

    // -------------------------------------------------------------------------
    // Read
    // -------------------------------------------------------------------------

    assign read_go = read_valid && (!mod_valid || mod_write);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid <= 1'b0;
      end else if (load) begin
        read_valid <= 1'b1;
      end else if (read_go) begin
        read_valid <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (load) begin
        read_row    <= in_head[grant_idx].head.row;
        read_amount <= merge_count;
        read_job    <= in_head[grant_idx];
      end
    end

    // -------------------------------------------------------------------------
    // Modify and write
    // -------------------------------------------------------------------------
    // A read issued in the cycle of a write to the same row returns the old
    // count, so the written count is passed to the next decrement instead.
    // A set has the write port to itself, and a decrement meeting it keeps
    // its count in flops and writes in a later cycle.

    assign set       = bank_wr[b].valid && bank_wr[b].first && bank_wr[b].mcast;
    assign mod_stall = set || rel_full;
    assign mod_write = mod_valid && !mod_stall;

    always_comb begin
      if (mod_held) begin
        mod_old = mod_held_count;
      end else if (mod_bypass) begin
        mod_old = mod_bypass_count;
      end else begin
        mod_old = ram_rd_data;
      end
      mod_new = mod_old - mod_amount;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mod_valid <= 1'b0;
      end else if (read_go) begin
        mod_valid <= 1'b1;
      end else if (mod_write) begin
        mod_valid <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (read_go) begin
        mod_row          <= read_row;
        mod_amount       <= read_amount;
        mod_job          <= read_job;
        mod_bypass       <= mod_write && (mod_row == read_row);
        mod_bypass_count <= mod_new;
        mod_held         <= 1'b0;
      end else if (mod_valid && mod_stall) begin
        mod_held       <= 1'b1;
        mod_held_count <= mod_old;
      end
    end

    // -------------------------------------------------------------------------
    // Count RAM
    // -------------------------------------------------------------------------

    always_comb begin
      ram_wr_en   = set || mod_write;
      ram_wr_row  = set ? bank_wr[b].row : mod_row;
      ram_wr_data = set ? CountW'(bank_wr[b].copies) : mod_new;
    end

    dtm_ram_1r1w #(
        .DEPTH(Rows),
        .WIDTH(CountW)
    ) u_counts (
        .clk    (clk),
        .wr_en  (ram_wr_en),
        .wr_addr(ram_wr_row),
        .wr_data(ram_wr_data),
        .rd_en  (read_go),
        .rd_addr(read_row),
        .rd_data(ram_rd_data)
    );

    // -------------------------------------------------------------------------
    // Release jobs
    // -------------------------------------------------------------------------

    assign rel_push     = mod_write && (mod_new == '0);
    assign rel_valid[b] = !rel_empty;

    dtm_fifo #(
        .T    (walk_job_t),
        .DEPTH(RelDepth)
    ) u_release (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (rel_push),
        .push_data(mod_job),
        .pop      (!rel_empty && rel_ready[b]),
        .head     (rel_job[b]),
        .empty    (rel_empty),
        .full     (rel_full),
        .count    (rel_count)
    );

    // -------------------------------------------------------------------------
    // Assertions
    // -------------------------------------------------------------------------

`ifndef SYNTHESIS
    // A row is armed from its set until its release. A stored packet that is
    // discarded at its end keeps its count armed until the row is set again,
    // because its cells are freed by a discard job that never passes here.
    // History flops stand in for $past, which Verilator evaluates wrongly
    // inside generate loops.
    logic                 armed           [Rows];
    logic                 mod_armed;
    logic [   RowW-1:0]   set_row;
    logic [ CountW-1:0]   set_copies;
    logic                 rel_waited;
    walk_job_t            rel_job_past;
    walk_job_t            rel_job_now;
    logic                 rel_valid_now;

    assign set_row       = bank_wr[b].row;
    assign set_copies    = CountW'(bank_wr[b].copies);
    assign mod_armed     = armed[mod_row];
    assign rel_job_now   = rel_job[b];
    assign rel_valid_now = rel_valid[b];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int r = 0; r < Rows; r++) begin
          armed[r] <= 1'b0;
        end
        rel_waited <= 1'b0;
      end else begin
        if (rel_push) begin
          armed[mod_row] <= 1'b0;
        end
        if (set) begin
          armed[set_row] <= 1'b1;
        end
        rel_waited <= rel_valid[b] && !rel_ready[b];
      end
    end

    always_ff @(posedge clk) begin
      rel_job_past <= rel_job[b];
    end

    a_set_copies :
    assert property (@(posedge clk) disable iff (!rst_n)
        set |-> set_copies > CountW'(1) && set_copies <= CountW'(Ports))
    else $error("bank %0d set with %0d copies", b, set_copies);

    a_set_not_decremented :
    assert property (@(posedge clk) disable iff (!rst_n) set && mod_valid |-> set_row != mod_row)
    else $error("bank %0d set of row %0d under decrement", b, set_row);

    a_decrement_armed :
    assert property (@(posedge clk) disable iff (!rst_n) mod_write |-> mod_armed)
    else $error("bank %0d row %0d decremented without a live count", b, mod_row);

    a_no_zero_decrement :
    assert property (@(posedge clk) disable iff (!rst_n)
        mod_write |-> mod_old != '0 && mod_old >= mod_amount)
    else $error("bank %0d row %0d count %0d decremented by %0d", b, mod_row, mod_old, mod_amount);

    a_amount :
    assert property (@(posedge clk) disable iff (!rst_n) load |-> merge_count != '0)
    else $error("bank %0d decrement of zero copies", b);

    a_release_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        rel_waited |-> rel_valid_now && rel_job_now == rel_job_past)
    else $error("bank %0d release job dropped or changed before it was taken", b);

    a_release_room :
    assert property (@(posedge clk) disable iff (!rst_n) rel_push |-> !rel_full)
    else $error("bank %0d release FIFO overflow", b);

    a_release_count :
    assert property (@(posedge clk) disable iff (!rst_n) rel_count <= RelCountW'(RelDepth))
    else $error("bank %0d release FIFO count out of range", b);
`endif

  end : g_bank

  // ===========================================================================
  // Handshake assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar p = 0; p < Ports; p++) begin : g_check

    logic      done_valid;
    logic      done_ready;
    walk_job_t done_job;
    logic      done_waited;
    walk_job_t done_job_past;
    logic      taken_once;

    assign done_valid = mc_done_valid[p];
    assign done_ready = mc_done_ready[p];
    assign done_job   = mc_done[p];
    assign taken_once = in_pop[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_waited <= 1'b0;
      end else begin
        done_waited <= done_valid && !done_ready;
      end
    end

    always_ff @(posedge clk) begin
      done_job_past <= done_job;
    end

    a_done_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        done_waited |-> done_valid && done_job == done_job_past)
    else $error("mc_done of port %0d dropped or changed before it was taken", p);

    a_done_pop :
    assert property (@(posedge clk) disable iff (!rst_n) taken_once |-> !in_empty[p])
    else $error("completion of port %0d taken from an empty input", p);

  end : g_check
`endif

`ifndef SYNTHESIS
  // ===========================================================================
  // Copies left per packet
  // ===========================================================================
  // Counted from the completions taken at the inputs, apart from the count
  // RAM, so a release must come with the last copy of its set and never
  // before it.

  logic taken_in[Ports];

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      taken_in[p] = mc_done_valid[p] && mc_done_ready[p];
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_copies_check
    logic [CountW-1:0] copies_left    [ Rows];
    logic [CountW-1:0] taken_same     [Ports];
    logic              taken_here     [Ports];
    logic              taken_over;
    logic [  RowW-1:0] release_row;
    logic [CountW-1:0] release_left;
    logic              release_now;
    logic [CountW-1:0] release_amount;

    always_comb begin
      taken_over = 1'b0;
      for (int p = 0; p < Ports; p++) begin
        taken_here[p] = taken_in[p] && mc_done[p].head.bank == BankW'(b);
        taken_same[p] = '0;
        for (int q = 0; q < Ports; q++) begin
          if (taken_in[q] && mc_done[q].head == mc_done[p].head) begin
            taken_same[p] = taken_same[p] + 1'b1;
          end
        end
        if (taken_here[p] && taken_same[p] > copies_left[mc_done[p].head.row]) begin
          taken_over = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int r = 0; r < Rows; r++) begin
          copies_left[r] <= '0;
        end
      end else begin
        for (int p = 0; p < Ports; p++) begin
          if (taken_here[p]) begin
            copies_left[mc_done[p].head.row] <= copies_left[mc_done[p].head.row] - taken_same[p];
          end
        end
        if (g_bank[b].set) begin
          copies_left[g_bank[b].set_row] <= g_bank[b].set_copies;
        end
      end
    end

    assign release_now    = g_bank[b].rel_push;
    assign release_row    = g_bank[b].mod_row;
    assign release_left   = copies_left[release_row];
    assign release_amount = g_bank[b].mod_amount;

    a_copies_expected :
    assert property (@(posedge clk) disable iff (!rst_n) !taken_over)
    else $error("bank %0d completion beyond the copies of its set", b);

    a_release_at_last :
    assert property (@(posedge clk) disable iff (!rst_n) release_now |-> release_left == '0)
    else $error("bank %0d row %0d released with %0d copies left", b, release_row, release_left);

    c_merged_release :
    cover property (@(posedge clk) disable iff (!rst_n) release_now && release_amount > CountW'(1));
  end : g_copies_check
`endif

`ifndef SYNTHESIS
  // ===========================================================================
  // Count invariants
  // ===========================================================================
  // A packet is live from its set until its release job is taken. The count
  // of a live packet equals its copies not yet taken plus the decrements
  // still queued for it in the inputs and the two stages. The count check
  // runs at the rows of the two stages only, to keep simulation fast.

  localparam int unsigned InPtrW = (InDepth <= 2) ? 1 : $clog2(InDepth);
  localparam int unsigned RelPtrW = (RelDepth <= 2) ? 1 : $clog2(RelDepth);
  localparam int unsigned SumW = CountW + $clog2(Ports * InDepth + 2 * Ports + 1);

  logic      in_slot_valid[Ports][InDepth];
  walk_job_t in_slot      [Ports][InDepth];

  for (genvar p = 0; p < Ports; p++) begin : g_in_check
    for (genvar i = 0; i < InDepth; i++) begin : g_slot
      assign in_slot_valid[p][i] = InCountW'((i + InDepth - int'(g_in[p].u_in.rd_ptr)) % InDepth) <
                                   g_in[p].u_in.count;
      assign in_slot[p][i] = g_in[p].u_in.store[i];
    end

    logic [InPtrW-1:0] in_wr_expected;

    assign in_wr_expected =
        InPtrW'((int'(g_in[p].u_in.rd_ptr) + int'(g_in[p].u_in.count)) % InDepth);

    a_in_pointers :
    assert property (@(posedge clk) disable iff (!rst_n) g_in[p].u_in.wr_ptr == in_wr_expected)
    else $error("completion FIFO %0d pointers disagree with its count", p);
  end : g_in_check

  for (genvar b = 0; b < Banks; b++) begin : g_count_check
    logic                   live          [    Rows];
    logic                   rel_slot_valid[RelDepth];
    walk_job_t              rel_slot      [RelDepth];
    logic                   queued_dead;
    logic                   rel_wrong;
    logic      [  SumW-1:0] read_pending;
    logic      [  SumW-1:0] mod_pending;
    logic      [  RowW-1:0] read_row;
    logic      [  RowW-1:0] mod_row;
    logic      [CountW-1:0] read_stored;
    logic      [CountW-1:0] mod_stored;
    logic      [  SumW-1:0] read_left;
    logic      [  SumW-1:0] mod_left;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int r = 0; r < Rows; r++) begin
          live[r] <= 1'b0;
        end
      end else begin
        if (rel_valid[b] && rel_ready[b]) begin
          live[rel_job[b].head.row] <= 1'b0;
        end
        if (g_bank[b].set) begin
          live[g_bank[b].set_row] <= 1'b1;
        end
      end
    end

    for (genvar i = 0; i < RelDepth; i++) begin : g_slot
      assign rel_slot_valid[i] =
          RelCountW'((i + RelDepth - int'(g_bank[b].u_release.rd_ptr)) % RelDepth) <
          g_bank[b].u_release.count;
      assign rel_slot[i] = g_bank[b].u_release.store[i];
    end

    assign read_row    = g_bank[b].read_row;
    assign mod_row     = g_bank[b].mod_row;
    assign read_stored = g_bank[b].u_counts.mem[read_row];
    assign mod_stored  = g_bank[b].u_counts.mem[mod_row];
    assign read_left   = SumW'(g_copies_check[b].copies_left[read_row]);
    assign mod_left    = SumW'(g_copies_check[b].copies_left[mod_row]);

    // Queued decrements of the rows of the two stages
    always_comb begin
      queued_dead  = 1'b0;
      read_pending = '0;
      mod_pending  = '0;
      for (int p = 0; p < Ports; p++) begin
        for (int i = 0; i < InDepth; i++) begin
          if (in_slot_valid[p][i] && in_slot[p][i].head.bank == BankW'(b)) begin
            if (!live[in_slot[p][i].head.row]) queued_dead = 1'b1;
            if (in_slot[p][i].head.row == read_row) read_pending = read_pending + 1'b1;
            if (in_slot[p][i].head.row == mod_row) mod_pending = mod_pending + 1'b1;
          end
        end
      end
      if (g_bank[b].read_valid) begin
        read_pending = read_pending + SumW'(g_bank[b].read_amount);
        if (read_row == mod_row) mod_pending = mod_pending + SumW'(g_bank[b].read_amount);
      end
      if (g_bank[b].mod_valid) begin
        if (mod_row == read_row) read_pending = read_pending + SumW'(g_bank[b].mod_amount);
        mod_pending = mod_pending + SumW'(g_bank[b].mod_amount);
      end
    end

    // Release jobs name distinct live rows of this bank with a count of zero
    always_comb begin
      rel_wrong = 1'b0;
      for (int i = 0; i < RelDepth; i++) begin
        if (rel_slot_valid[i]) begin
          if (rel_slot[i].head.bank != BankW'(b) || !live[rel_slot[i].head.row] ||
              g_bank[b].u_counts.mem[rel_slot[i].head.row] != '0) begin
            rel_wrong = 1'b1;
          end
          for (int j = i + 1; j < RelDepth; j++) begin
            if (rel_slot_valid[j] && rel_slot[i].head.row == rel_slot[j].head.row) begin
              rel_wrong = 1'b1;
            end
          end
        end
      end
    end

    a_release_pointers :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_bank[b].u_release.wr_ptr ==
        RelPtrW'((int'(g_bank[b].u_release.rd_ptr) + int'(g_bank[b].u_release.count)) % RelDepth))
    else $error("bank %0d release FIFO pointers disagree with its count", b);

    a_queued_live :
    assert property (@(posedge clk) disable iff (!rst_n) !queued_dead)
    else $error("bank %0d completion queued for a packet that is not live", b);

    a_read_stage :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_bank[b].read_valid |-> live[read_row] && g_bank[b].read_amount != '0 &&
                                 g_bank[b].read_job.head.bank == BankW'(b) &&
                                 g_bank[b].read_job.head.row == read_row)
    else $error("bank %0d read stage holds a wrong decrement of row %0d", b, read_row);

    a_mod_stage :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_bank[b].mod_valid |-> live[mod_row] && g_bank[b].mod_amount != '0 &&
                                g_bank[b].mod_job.head.bank == BankW'(b) &&
                                g_bank[b].mod_job.head.row == mod_row)
    else $error("bank %0d modify stage holds a wrong decrement of row %0d", b, mod_row);

    a_mod_old :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_bank[b].mod_valid |-> g_bank[b].mod_old == mod_stored)
    else
      $error(
          "bank %0d row %0d decremented from %0d, stored %0d",
          b,
          mod_row,
          g_bank[b].mod_old,
          mod_stored
      );

    a_read_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_bank[b].read_valid && live[read_row] |->
        SumW'(read_stored) == read_left + read_pending)
    else
      $error(
          "bank %0d row %0d count %0d, expected %0d left plus %0d queued",
          b,
          read_row,
          read_stored,
          read_left,
          read_pending
      );

    a_mod_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_bank[b].mod_valid && live[mod_row] |-> SumW'(mod_stored) == mod_left + mod_pending)
    else
      $error(
          "bank %0d row %0d count %0d, expected %0d left plus %0d queued",
          b,
          mod_row,
          mod_stored,
          mod_left,
          mod_pending
      );

    a_release_slots :
    assert property (@(posedge clk) disable iff (!rst_n) !rel_wrong)
    else $error("bank %0d release FIFO holds a wrong or repeated job", b);
  end : g_count_check
`endif

endmodule
