// =============================================================================
// tb_mc_refcount.sv : multicast reference count unit testbench
// =============================================================================

module tb_mc_refcount;

  localparam dtm_pkg::cfg_t CFG = dtm_pkg::FULL_CFG;
  import dtm_pkg::*;
  `include "dtm_types.svh"

  localparam int unsigned ReleaseLimit = 2000;
  localparam int unsigned ReuseDelay   = 8;

  // ---------------------------------------------------------------------------
  // Clock, reset and unit
  // ---------------------------------------------------------------------------

  logic      clk;
  logic      rst_n;
  bank_wr_t  bank_wr      [Banks];
  logic      mc_done_valid[Ports];
  walk_job_t mc_done      [Ports];
  logic      mc_done_ready[Ports];
  logic      rel_valid    [Banks];
  walk_job_t rel_job      [Banks];
  logic      rel_ready    [Banks];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  dtm_mc_refcount #(
      .CFG       (CFG),
      .bank_wr_t (bank_wr_t),
      .walk_job_t(walk_job_t)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .bank_wr      (bank_wr),
      .mc_done_valid(mc_done_valid),
      .mc_done      (mc_done),
      .mc_done_ready(mc_done_ready),
      .rel_valid    (rel_valid),
      .rel_job      (rel_job),
      .rel_ready    (rel_ready)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // A packet is live from the cycle its set is driven until its release. Its
  // copies wait in the queues of their ports, each with the first cycle at
  // which the port may report it.

  typedef struct packed {
    cell_id_t id;
    int       due;
  } copy_t;

  typedef struct packed {
    logic [RowW-1:0] row;
    int              copies;
    int              delay;
    int              mode;
    port_mask_t      targets;
    logic            discard;
  } set_t;

  bit          live         [Banks] [Rows];
  bit          reserved     [Banks] [Rows];
  int          reuse_at     [Banks] [Rows];
  int          copies_total [Banks] [Rows];
  int          copies_taken [Banks] [Rows];
  int          complete_at  [Banks] [Rows];
  walk_job_t   expected_job [Banks] [Rows];

  set_t        set_queue    [Banks] [$];
  copy_t       port_queue   [Ports] [$];
  cell_id_t    complete_list[$];

  // Port and bank drivers
  bit          port_valid   [Ports];
  walk_job_t   port_job     [Ports];
  int          port_last    [Ports];
  int unsigned port_gap;
  int unsigned ready_pct;
  int unsigned fill_pct;
  bit          rel_waited   [Banks];
  walk_job_t   rel_last     [Banks];

  // Test state and statistics
  string       test_name;
  int unsigned seed;
  int          cycle;
  int          cycle_limit;
  bit          in_reset;
  int unsigned live_count;
  int unsigned sets_driven;
  int unsigned discards;
  int unsigned copies_accepted;
  int unsigned releases;
  int unsigned stall_cycles;
  int unsigned offered_cycles;
  int unsigned same_cycle_groups;
  int unsigned set_meets_decrement;

  // ---------------------------------------------------------------------------
  // Pass and fail
  // ---------------------------------------------------------------------------

  task automatic fail(input string reason);
    $display("TEST %s FAIL: %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1, "test failed");
  endtask

  // ---------------------------------------------------------------------------
  // Packet creation
  // ---------------------------------------------------------------------------

  function automatic int pick_row(input int bank);
    for (int attempt = 0; attempt < 64; attempt++) begin
      int row;
      row = $urandom_range(Rows - 1);
      if (!live[bank][row] && !reserved[bank][row] && reuse_at[bank][row] <= cycle) return row;
    end
    return -1;
  endfunction

  function automatic port_mask_t random_targets(input int copies);
    port_mask_t targets;
    int         chosen;
    targets = '0;
    chosen  = 0;
    while (chosen < copies) begin
      int p;
      p = $urandom_range(Ports - 1);
      if (!targets[p]) begin
        targets[p] = 1'b1;
        chosen++;
      end
    end
    return targets;
  endfunction

  // Mode 0 spreads the reports of a packet over delay cycles, mode 1 makes
  // them due in one cycle, mode 2 in consecutive cycles in port order.
  function automatic bit create_packet(input int bank, input port_mask_t targets, input int delay,
                                       input int mode);
    int   row;
    set_t request;
    row = pick_row(bank);
    if (row < 0) return 1'b0;
    reserved[bank][row] = 1'b1;
    request.row         = RowW'(row);
    request.copies      = $countones(targets);
    request.delay       = delay;
    request.mode        = mode;
    request.targets     = targets;
    request.discard     = 1'b0;
    set_queue[bank].push_back(request);
    return 1'b1;
  endfunction

  // A stored packet discarded at its end: its count is set and never
  // decremented, and its row comes back for reuse
  function automatic bit create_discarded(input int bank);
    int   row;
    set_t request;
    row = pick_row(bank);
    if (row < 0) return 1'b0;
    reserved[bank][row] = 1'b1;
    request             = '0;
    request.row         = RowW'(row);
    request.copies      = $urandom_range(2, Ports);
    request.discard     = 1'b1;
    set_queue[bank].push_back(request);
    return 1'b1;
  endfunction

  function automatic int pending_copies();
    int total;
    total = 0;
    for (int p = 0; p < Ports; p++) total += port_queue[p].size() + int'(port_valid[p]);
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive one cycle
  // ---------------------------------------------------------------------------

  task automatic drive_set(input int bank, input set_t request);
    walk_job_t job;
    int        order;
    int        row;
    row                     = int'(request.row);
    if (request.discard) begin
      reserved[bank][row]  = 1'b0;
      reuse_at[bank][row]  = cycle + ReuseDelay;
      bank_wr[bank]        = '0;
      bank_wr[bank].valid  = 1'b1;
      bank_wr[bank].port   = PortW'($urandom_range(Ports - 1));
      bank_wr[bank].row    = request.row;
      bank_wr[bank].first  = 1'b1;
      bank_wr[bank].mcast  = 1'b1;
      bank_wr[bank].copies = (PortW + 1)'(request.copies);
      discards++;
      return;
    end

    job.head.bank           = BankW'(bank);
    job.head.row            = request.row;
    job.cells               = CELLS_W'($urandom_range(1, MAX_CELLS));
    job.src                 = PortW'($urandom_range(Ports - 1));
    job.pg                  = PG_W'($urandom);
    reserved[bank][row]     = 1'b0;
    live[bank][row]         = 1'b1;
    copies_total[bank][row] = request.copies;
    copies_taken[bank][row] = 0;
    complete_at[bank][row]  = -1;
    expected_job[bank][row] = job;
    live_count++;
    sets_driven++;

    bank_wr[bank].valid  = 1'b1;
    bank_wr[bank].port   = PortW'($urandom_range(Ports - 1));
    bank_wr[bank].row    = request.row;
    bank_wr[bank].first  = 1'b1;
    bank_wr[bank].last   = 1'($urandom);
    bank_wr[bank].mcast  = 1'b1;
    bank_wr[bank].copies = (PortW + 1)'(request.copies);

    order = 0;
    for (int p = 0; p < Ports; p++) begin
      copy_t entry;
      if (!request.targets[p]) continue;
      entry.id = job.head;
      case (request.mode)
        1:       entry.due = cycle + request.delay;
        2:       entry.due = cycle + request.delay + order;
        default: entry.due = cycle + 2 + $urandom_range(request.delay);
      endcase
      port_queue[p].push_back(entry);
      order++;
    end
  endtask

  // Writes that are not multicast first cells, also on rows with a live
  // count, which they must leave alone
  task automatic drive_filler(input int bank);
    int row;
    bank_wr[bank] = '0;
    if ($urandom_range(99) >= fill_pct) return;
    row = $urandom_range(Rows - 1);
    bank_wr[bank].valid  = 1'b1;
    bank_wr[bank].port   = PortW'($urandom_range(Ports - 1));
    bank_wr[bank].row    = RowW'(row);
    bank_wr[bank].last   = 1'($urandom);
    bank_wr[bank].copies = (PortW + 1)'($urandom);
    case ($urandom_range(2))
      0:       bank_wr[bank].first = 1'b1;
      1:       bank_wr[bank].mcast = 1'b1;
      default: ;
    endcase
  endtask

  task automatic drive_inputs();
    for (int b = 0; b < Banks; b++) begin
      if (!in_reset && set_queue[b].size() != 0) begin
        drive_set(b, set_queue[b].pop_front());
      end else if (!in_reset) begin
        drive_filler(b);
      end else begin
        bank_wr[b] = '0;
      end
      rel_ready[b] = ($urandom_range(99) < ready_pct);
    end

    for (int p = 0; p < Ports; p++) begin
      if (!in_reset && !port_valid[p] && port_queue[p].size() != 0 &&
          port_queue[p][0].due <= cycle && cycle - port_last[p] >= int'(port_gap)) begin
        cell_id_t id;
        id           = port_queue[p].pop_front().id;
        port_valid[p] = 1'b1;
        port_job[p]   = expected_job[id.bank][id.row];
        port_last[p]  = cycle;
      end
      mc_done_valid[p] = port_valid[p];
      mc_done[p]       = port_valid[p] ? port_job[p] : walk_job_t'($bits(walk_job_t)'($urandom));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sample and check one cycle
  // ---------------------------------------------------------------------------

  task automatic check_completions();
    int taken_now[Banks][$];
    for (int b = 0; b < Banks; b++) taken_now[b] = {};
    for (int p = 0; p < Ports; p++) begin
      cell_id_t id;
      if ($isunknown(mc_done_ready[p])) fail($sformatf("mc_done_ready[%0d] unknown", p));
      if (!port_valid[p]) continue;
      offered_cycles++;
      if (!mc_done_ready[p]) begin
        stall_cycles++;
        continue;
      end
      id = port_job[p].head;
      if (!live[id.bank][id.row] ||
          copies_taken[id.bank][id.row] >= copies_total[id.bank][id.row]) begin
        fail($sformatf("model error: port %0d reports bank %0d row %0d", p, id.bank, id.row));
      end
      copies_taken[id.bank][id.row]++;
      copies_accepted++;
      taken_now[id.bank].push_back(int'(id.row));
      if (copies_taken[id.bank][id.row] == copies_total[id.bank][id.row]) begin
        complete_at[id.bank][id.row] = cycle;
        complete_list.push_back(id);
      end
      port_valid[p] = 1'b0;
    end
    for (int b = 0; b < Banks; b++) begin
      if (taken_now[b].size() > 1) begin
        for (int i = 1; i < taken_now[b].size(); i++) begin
          if (taken_now[b][i] == taken_now[b][0]) begin
            same_cycle_groups++;
            break;
          end
        end
      end
    end
  endtask

  task automatic check_releases();
    for (int b = 0; b < Banks; b++) begin
      walk_job_t job;
      int        row;
      if ($isunknown(rel_valid[b])) fail($sformatf("rel_valid[%0d] unknown", b));
      if (rel_waited[b]) begin
        if (!rel_valid[b]) fail($sformatf("release of bank %0d withdrawn before rel_ready", b));
        if (rel_job[b] !== rel_last[b]) begin
          fail($sformatf("release of bank %0d changed while held", b));
        end
      end
      rel_waited[b] = rel_valid[b] && !rel_ready[b];
      rel_last[b]   = rel_job[b];
      if (!rel_valid[b] || !rel_ready[b]) continue;

      job = rel_job[b];
      row = int'(job.head.row);
      if ($isunknown(job)) fail($sformatf("release of bank %0d with unknown bits", b));
      if (int'(job.head.bank) != b) begin
        fail($sformatf("release on bank %0d names bank %0d", b, job.head.bank));
      end
      if (!live[b][row]) fail($sformatf("release of bank %0d row %0d with no live count", b, row));
      if (copies_taken[b][row] != copies_total[b][row]) begin
        fail($sformatf("release of bank %0d row %0d after %0d of %0d copies", b, row,
                       copies_taken[b][row], copies_total[b][row]));
      end
      if (job !== expected_job[b][row]) begin
        fail($sformatf("release of bank %0d row %0d carries job %h, expected %h", b, row, job,
                       expected_job[b][row]));
      end
      live[b][row]     = 1'b0;
      reuse_at[b][row] = cycle + ReuseDelay;
      live_count--;
      releases++;
      for (int i = 0; i < complete_list.size(); i++) begin
        if (complete_list[i] == job.head) begin
          complete_list.delete(i);
          break;
        end
      end
    end
  endtask

  task automatic check_deadlines();
    foreach (complete_list[i]) begin
      cell_id_t id;
      id = complete_list[i];
      if (cycle - complete_at[id.bank][id.row] > int'(ReleaseLimit)) begin
        fail($sformatf("bank %0d row %0d not released %0d cycles after its last copy", id.bank,
                       id.row, ReleaseLimit));
      end
    end
  endtask

  // Inputs change just after the falling edge, outputs are sampled just
  // before the rising edge.
  always begin
    @(negedge clk);
    #1;
    drive_inputs();
    #3;
    if (in_reset) begin
      for (int b = 0; b < Banks; b++) begin
        if (rel_valid[b] !== 1'b0) fail($sformatf("rel_valid[%0d] high in reset", b));
        rel_waited[b] = 1'b0;
      end
    end else begin
      check_completions();
      check_releases();
      check_deadlines();

      // A set and a decrement of one bank in one cycle share its write port
      if (dut.g_bank[0].set && dut.g_bank[0].mod_valid) set_meets_decrement++;
    end
    cycle++;
    if (cycle > cycle_limit) fail("watchdog expired");
  end

  task automatic step();
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Reset and drain
  // ---------------------------------------------------------------------------

  task automatic clear_model();
    for (int b = 0; b < Banks; b++) begin
      for (int r = 0; r < Rows; r++) begin
        live[b][r]     = 1'b0;
        reserved[b][r] = 1'b0;
        reuse_at[b][r] = 0;
      end
      set_queue[b]  = {};
      rel_waited[b] = 1'b0;
    end
    for (int p = 0; p < Ports; p++) begin
      port_queue[p] = {};
      port_valid[p] = 1'b0;
      port_last[p]  = -1000;
    end
    complete_list = {};
    live_count    = 0;
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n    = 1'b0;
    in_reset = 1'b1;
    clear_model();
    repeat (cycles) step();
    rst_n = 1'b1;
    repeat (2) step();
    in_reset = 1'b0;
  endtask

  task automatic drain();
    int waited;
    waited    = 0;
    ready_pct = 100;
    while (live_count != 0 || pending_copies() != 0) begin
      step();
      waited++;
      if (waited > 20000) fail($sformatf("%0d packets never released", live_count));
    end
    idle(8);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) step();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // One packet at a time, every copy count and bank
  task automatic test_basic();
    for (int copies = 2; copies <= Ports; copies++) begin
      for (int b = 0; b < Banks; b++) begin
        void'(create_packet(b, random_targets(copies), 10, 0));
        while (live_count != 0 || set_queue[b].size() != 0) step();
      end
    end
  endtask

  // Every copy of a packet reported in one cycle, one new packet per cycle
  task automatic test_same_cycle();
    port_gap = 1;
    for (int c = 0; c < 3000; c++) begin
      void'(create_packet($urandom_range(Banks - 1), '1, 6, 1));
      step();
    end
    drain();
    if (same_cycle_groups < 1000) fail("too few packets reported by several ports in one cycle");
    if (stall_cycles * 50 > offered_cycles) begin
      fail($sformatf("completions stalled %0d of %0d cycles", stall_cycles, offered_cycles));
    end
  endtask

  // Copies of a packet reported by one port after another, packets of one
  // bank overlapping, so that read and write of one row meet every cycle
  task automatic test_consecutive();
    port_gap = 1;
    for (int c = 0; c < 4000; c++) begin
      if ($urandom_range(99) < 12 && pending_copies() < 120) begin
        void'(create_packet(c % 2, random_targets($urandom_range(2, Ports)), 6, 2));
      end
      step();
    end
    drain();
  endtask

  // Every packet in one bank
  task automatic test_hot_bank();
    ready_pct = 70;
    for (int c = 0; c < 6000; c++) begin
      if ($urandom_range(99) < 25 && pending_copies() < 200) begin
        void'(create_packet(3 % Banks, random_targets($urandom_range(2, Ports)), 20,
                            $urandom_range(2)));
      end
      step();
    end
    drain();
  endtask

  // Sets on the bank whose counts are being decremented, most cycles
  task automatic test_set_collide();
    ready_pct = 90;
    port_gap  = 1;
    for (int c = 0; c < 6000; c++) begin
      if ($urandom_range(99) < 60 && pending_copies() < 150) begin
        void'(create_packet(0, random_targets($urandom_range(2, 4)), 4, $urandom_range(2)));
      end
      step();
    end
    drain();
    if (set_meets_decrement < 100) fail("sets met decrements too rarely");
  endtask

  // Every port reports a copy every 3 cycles, the specified worst case
  task automatic test_rate();
    int start_accepted;
    int window;
    port_gap  = 3;
    ready_pct = 100;
    window    = 9000;
    for (int c = 0; c < 1000 + window; c++) begin
      port_mask_t hungry;
      if (c == 1000) begin
        start_accepted = copies_accepted;
        stall_cycles   = 0;
        offered_cycles = 0;
      end
      hungry = '0;
      for (int p = 0; p < Ports; p++) hungry[p] = (port_queue[p].size() < 3);
      if ($countones(hungry) >= 2) void'(create_packet($urandom_range(Banks - 1), hungry, 3, 0));
      step();
    end
    if ((copies_accepted - start_accepted) * 100 < window * Ports / 3 * 98) begin
      fail($sformatf("%0d copies taken in %0d cycles, below one per port every 3 cycles",
                     copies_accepted - start_accepted, window));
    end
    if (stall_cycles * 100 > offered_cycles) begin
      fail($sformatf("completions stalled %0d of %0d cycles", stall_cycles, offered_cycles));
    end
    drain();
  endtask

  task automatic random_traffic(input int cycles);
    for (int c = 0; c < cycles; c++) begin
      if ($urandom_range(99) < 40 && pending_copies() < 300) begin
        int bank;
        bank = ($urandom_range(3) == 0) ? 0 : $urandom_range(Banks - 1);
        void'(create_packet(bank, random_targets($urandom_range(2, Ports)), $urandom_range(1, 40),
                            $urandom_range(2)));
      end
      if ($urandom_range(99) < 5) void'(create_discarded($urandom_range(Banks - 1)));
      if (c % 500 == 0) begin
        ready_pct = $urandom_range(30, 100);
        port_gap  = $urandom_range(1, 4);
      end
      step();
    end
  endtask

  task automatic test_random();
    random_traffic(20000);
    drain();
    if (discards == 0) fail("no discarded packet");
  endtask

  // Resets at random points with counts live, decrements in flight and
  // releases held
  task automatic test_reset();
    for (int round = 0; round < 6; round++) begin
      random_traffic(800 + $urandom_range(700));
      if (live_count == 0) fail("reset round with no live count");
      apply_reset(1 + $urandom_range(3));
    end
    random_traffic(2000);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  task automatic run_one(input string name);
    test_name           = name;
    cycle               = 0;
    cycle_limit         = 200000;
    port_gap            = 1;
    ready_pct           = 85;
    fill_pct            = 30;
    sets_driven         = 0;
    discards            = 0;
    copies_accepted     = 0;
    releases            = 0;
    stall_cycles        = 0;
    offered_cycles      = 0;
    same_cycle_groups   = 0;
    set_meets_decrement = 0;
    apply_reset(4);
    case (name)
      "basic":       test_basic();
      "same_cycle":  test_same_cycle();
      "consecutive": test_consecutive();
      "hot_bank":    test_hot_bank();
      "set_collide": test_set_collide();
      "rate":        test_rate();
      "random":      test_random();
      "reset":       test_reset();
      default:       fail("unknown test");
    endcase
    drain();
    if (releases == 0 || releases > sets_driven) fail("release count out of range");
    $display("TEST %s PASS (%0d sets, %0d copies, %0d releases)", name, sets_driven,
             copies_accepted, releases);
  endtask

  initial begin
    string names[$];
    string name;
    names = '{
        "basic",
        "same_cycle",
        "consecutive",
        "hot_bank",
        "set_collide",
        "rate",
        "random",
        "reset"
    };
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", name)) name = "all";
    rst_n    = 1'b0;
    in_reset = 1'b1;
    for (int b = 0; b < Banks; b++) begin
      bank_wr[b]   = '0;
      rel_ready[b] = 1'b0;
    end
    for (int p = 0; p < Ports; p++) mc_done_valid[p] = 1'b0;
    cycle_limit = 1000;
    @(negedge clk);
    if (name == "all") begin
      foreach (names[i]) run_one(names[i]);
    end else begin
      run_one(name);
    end
    $finish;
  end

endmodule
