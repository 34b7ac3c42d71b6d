// =============================================================================
// tb_free_walker.sv : link memory and free walker unit testbench
// =============================================================================

module tb_free_walker;

  localparam dtm_pkg::cfg_t CFG = dtm_pkg::FULL_CFG;
  import dtm_pkg::*;
  `include "dtm_types.svh"

  localparam int unsigned Chains = walk_chains(CFG);
  localparam int unsigned WalkerAge = 16;
  localparam int unsigned ReuseGap = 4;
  localparam int unsigned PortLoadPct = 31;
  localparam int unsigned MaxSourceWait = 24;
  // An ingress holds 2 chain jobs in its walk FIFO and, while that is full,
  // up to 16 one-beat frames in its staging buffer before s_axis_tready falls
  localparam int unsigned PortJobLimit = 2 + 16;
  localparam int unsigned UrgentRun = 8;
  localparam int unsigned Owners = walk_owners(CFG);
  localparam int unsigned PoolBase = walk_source_base(CFG, Ports + Banks);
  localparam int unsigned PoolChains = walk_source_chains(CFG, Ports + Banks);

  // A one-cell discard reaches the walker one cycle after its commit and is
  // never held there. The testbench offers one per bank and cycle, as the
  // distributor's single write per bank guarantees, so only discards it
  // creates on one bank in one cycle wait, and the pace tests create none.
  localparam int unsigned DirectWait = 0;

  // ---------------------------------------------------------------------------
  // Clock, reset and unit
  // ---------------------------------------------------------------------------

  logic      clk;
  logic      rst_n;
  link_wr_t  link_wr       [Banks];
  bank_wr_t  bank_wr       [Banks];
  bank_rd_t  bank_rd       [Banks];
  ptr_ret_t  ptr_ret       [Ports];
  logic      walk_valid    [Ports];
  walk_job_t walk_job      [Ports];
  logic      walk_ready    [Ports];
  logic      single_valid  [Ports];
  walk_job_t single_job    [Ports];
  logic      rel_valid     [Banks];
  walk_job_t rel_job       [Banks];
  logic      rel_ready     [Banks];
  logic      wk_req_valid  [Banks];
  rd_req_t   wk_req        [Banks];
  logic      wk_gnt        [Banks];
  logic      wk_free_valid [Banks];
  rd_req_t   wk_free       [Banks];
  logic      rel_free_valid[Banks];
  rd_req_t   rel_free      [Banks];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  dtm_link_memory #(
      .CFG       (CFG),
      .cell_id_t (cell_id_t),
      .link_wr_t (link_wr_t),
      .bank_rd_t (bank_rd_t),
      .bank_wr_t (bank_wr_t),
      .ptr_ret_t (ptr_ret_t),
      .walk_job_t(walk_job_t),
      .rd_req_t  (rd_req_t)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_wr       (link_wr),
      .bank_wr       (bank_wr),
      .bank_rd       (bank_rd),
      .ptr_ret       (ptr_ret),
      .walk_valid    (walk_valid),
      .walk_job      (walk_job),
      .walk_ready    (walk_ready),
      .single_valid  (single_valid),
      .single_job    (single_job),
      .rel_valid     (rel_valid),
      .rel_job       (rel_job),
      .rel_ready     (rel_ready),
      .wk_req_valid  (wk_req_valid),
      .wk_req        (wk_req),
      .wk_gnt        (wk_gnt),
      .wk_free_valid (wk_free_valid),
      .wk_free       (wk_free),
      .rel_free_valid(rel_free_valid),
      .rel_free      (rel_free)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  typedef enum int {
    ROW_FREE,
    ROW_HELD,
    ROW_QUEUED
  } row_state_e;

  typedef struct {
    int unsigned row;
    bit          last;
  } flag_write_t;

  typedef struct {
    int unsigned row;
    cell_id_t    next;
  } link_write_t;

  typedef struct {
    int unsigned due;
    int unsigned tag;
    cell_id_t    next;
    bit          last;
  } port_return_t;

  string        test_name;
  int unsigned  seed;
  int unsigned  cycle;
  int unsigned  cycle_limit;
  bit           in_reset;
  bit           trace;

  // Rows and their chains
  row_state_e   row_state            [      Banks] [Rows];
  int           row_job              [      Banks] [Rows];
  cell_id_t     row_next             [      Banks] [Rows];
  bit           row_last             [      Banks] [Rows];
  int unsigned  row_freed            [      Banks] [Rows];
  int unsigned  free_rows            [      Banks] [   $];
  flag_write_t  flag_queue           [      Banks] [   $];
  link_write_t  link_queue           [      Banks] [   $];

  // Jobs
  walk_job_t    job_desc             [int];
  int unsigned  job_length           [int];
  int unsigned  job_freed            [int];
  cell_id_t     job_next             [int];
  int unsigned  job_writes           [int];
  int unsigned  job_due              [int];
  bit           job_rel              [int];
  int unsigned  job_source           [int];
  int           held_jobs            [          $];
  int           port_jobs            [      Ports] [   $];
  int           port_singles         [      Ports] [   $];
  bit           single_due           [      Banks];
  int           bank_jobs            [      Banks] [   $];
  int           next_job;
  int unsigned  jobs_open;
  bit           hold_jobs;

  // Read scheduler and egress models
  bit           port_busy            [      Banks];
  int unsigned  walker_wait          [      Banks];
  bank_rd_t     next_rd              [      Banks];
  port_return_t port_expect          [      Ports] [   $];
  bit           grant_block;
  bit           bank_blocked         [      Banks];
  int           rare_bank;
  int unsigned  rare_period;
  int           rare_owner;
  int unsigned  rare_passed;
  int           avoid_bank;
  bit           read_free_before     [      Banks];
  int unsigned  release_walker_frees;

  // Measurements
  int unsigned  cells_freed;
  int unsigned  cells_queued;
  int unsigned  jobs_submitted;
  int unsigned  port_reads;
  int unsigned  source_wait          [Ports+Banks];
  int unsigned  max_wait;
  int unsigned  max_backlog;
  int unsigned  max_port_wait;
  int unsigned  max_rel_wait;
  int unsigned  max_port_queue;
  int unsigned  slot_frees;
  int unsigned  direct_frees         [      Banks];
  int unsigned  direct_first         [      Banks];
  int unsigned  direct_last          [      Banks];
  int unsigned  release_frees        [      Banks];
  int unsigned  release_first        [      Banks];
  int unsigned  release_last         [      Banks];
  int unsigned  max_release_count;

  // Traffic settings of the running test
  int unsigned  port_load_pct;
  int unsigned  rel_pct;
  int unsigned  port_read_pct;
  int unsigned  urgent_run_pct;
  int unsigned  urgent_left          [      Banks];

  // Link word test: one bank, ingress port tails and the rows' last events
  typedef enum int {
    LINK_UNSEEN,
    LINK_TAIL,
    LINK_FINAL,
    LINK_LINKED
  } link_state_e;

  localparam int unsigned LinkPool = 48;

  bit          link_mode;
  bit          link_burst;
  int unsigned link_bank;
  int unsigned link_commit_pct;
  int unsigned link_final_pct;
  int unsigned link_other_pct;
  link_state_e link_state      [LinkPool];
  cell_id_t    link_next       [LinkPool];
  int          port_tail       [   Ports];
  int unsigned link_reads;
  int unsigned pending_reads;
  int unsigned pending_drops;
  int unsigned pending_peak;

  // ---------------------------------------------------------------------------
  // Pass and fail
  // ---------------------------------------------------------------------------

  task automatic fail(input string reason);
    $display("TEST %s FAIL: %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1, "test failed");
  endtask

  function automatic cell_id_t make_cell(input int unsigned bank, input int unsigned row);
    cell_id_t made;
    made.bank = BankW'(bank);
    made.row  = RowW'(row);
    return made;
  endfunction

  // ---------------------------------------------------------------------------
  // Model reset
  // ---------------------------------------------------------------------------

  task automatic model_reset();
    for (int b = 0; b < Banks; b++) begin
      free_rows[b].delete();
      flag_queue[b].delete();
      link_queue[b].delete();
      bank_jobs[b].delete();
      for (int r = 0; r < Rows; r++) begin
        row_state[b][r] = ROW_FREE;
        row_job[b][r]   = -1;
        row_freed[b][r] = 0;
        free_rows[b].push_back(r);
      end
      walker_wait[b] = 0;
      urgent_left[b] = 0;
      bank_blocked[b] = 1'b0;
      next_rd[b]     = '0;
      port_busy[b]   = 1'b0;
      single_due[b]  = 1'b0;
    end
    for (int p = 0; p < Ports; p++) begin
      port_jobs[p].delete();
      port_singles[p].delete();
      port_expect[p].delete();
    end
    foreach (source_wait[s]) source_wait[s] = 0;
    job_desc.delete();
    job_length.delete();
    job_freed.delete();
    job_next.delete();
    job_writes.delete();
    job_due.delete();
    job_rel.delete();
    job_source.delete();
    held_jobs.delete();
    jobs_open    = 0;
    cells_queued = 0;
    avoid_bank   = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Job creation
  // ---------------------------------------------------------------------------
  // A job's cells are spread over random banks. The flag and pointer writes
  // go out one per bank and cycle, as from the distributor, and the job is
  // handed to its source a few cycles after its last write.

  function automatic int pick_bank();
    int start;
    start = $urandom_range(Banks - 1);
    for (int k = 0; k < Banks; k++) begin
      int b;
      b = (start + k) % Banks;
      if (b == avoid_bank) continue;
      if (free_rows[b].size() != 0 && cycle >= row_freed[b][free_rows[b][0]] + ReuseGap) begin
        return b;
      end
    end
    return -1;
  endfunction

  // Length is the chain written, cells the count carried by the job. A
  // first bank, a bank of the other cells or a source of -1 is picked at
  // random.
  function automatic bit create_job(input int unsigned length, input int unsigned cells,
                                    input int kind, input int unsigned hold,
                                    input int first_bank = -1, input int source = -1,
                                    input int rest_bank = -1);
    cell_id_t chain[$];
    int       id;
    for (int k = 0; k < int'(length); k++) begin
      int b;
      b = (k == 0 && first_bank >= 0) ? first_bank : (k != 0 && rest_bank >= 0) ? rest_bank :
          pick_bank();
      if (b < 0) begin
        foreach (chain[j]) begin
          row_state[chain[j].bank][chain[j].row] = ROW_FREE;
          free_rows[chain[j].bank].push_front(int'(chain[j].row));
        end
        return 1'b0;
      end
      chain.push_back(make_cell(b, free_rows[b].pop_front()));
      row_state[b][chain[k].row] = ROW_HELD;
    end

    id = next_job++;
    job_desc[id] = '0;
    job_desc[id].head = chain[0];
    job_desc[id].cells = CELLS_W'(cells);
    job_desc[id].src = PortW'($urandom_range(Ports - 1));
    job_desc[id].pg = PG_W'($urandom);
    job_length[id] = length;
    job_freed[id] = 0;
    job_next[id] = chain[0];
    job_writes[id] = 2 * length - 1;
    job_due[id] = 0;
    job_rel[id] = (kind < 0) ? ($urandom_range(99) < rel_pct) : (kind == 1);
    job_source[id] = job_rel[id] ?
        int'(chain[0].bank) : (source >= 0) ? source : $urandom_range(Ports - 1);
    if (!job_rel[id] && source >= 0) job_desc[id].src = PortW'(source);
    for (int k = 0; k < int'(length); k++) begin
      flag_write_t flag;
      int unsigned b;
      int unsigned r;
      b              = chain[k].bank;
      r              = chain[k].row;
      row_job[b][r]  = id;
      row_last[b][r] = (k == int'(length) - 1);
      row_next[b][r] = (k + 1 < int'(length)) ? chain[k+1] : '0;
      flag.row       = r;
      flag.last      = row_last[b][r];
      flag_queue[b].push_back(flag);
      if (k + 1 < int'(length)) begin
        link_write_t link;
        link.row  = r;
        link.next = chain[k+1];
        link_queue[b].push_back(link);
      end
    end
    job_due[id] = hold;
    held_jobs.push_back(id);
    jobs_open++;
    return 1'b1;
  endfunction

  function automatic int unsigned source_depth(input int id);
    return job_rel[id] ? bank_jobs[job_source[id]].size() :
        port_jobs[job_source[id]].size() + port_singles[job_source[id]].size();
  endfunction

  function automatic bit writes_pending();
    foreach (held_jobs[k]) begin
      if (job_writes[held_jobs[k]] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned direct_total();
    int unsigned total;
    total = 0;
    foreach (direct_frees[b]) total += direct_frees[b] + release_frees[b];
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive, sample and check one cycle
  // ---------------------------------------------------------------------------

  task automatic drive_inputs();
    if (link_mode) begin
      drive_links();
      return;
    end
    for (int b = 0; b < Banks; b++) begin
      bank_wr[b] = '0;
      link_wr[b] = '0;
      if (flag_queue[b].size() != 0) begin
        flag_write_t flag;
        flag             = flag_queue[b].pop_front();
        bank_wr[b].valid = 1'b1;
        bank_wr[b].row   = RowW'(flag.row);
        bank_wr[b].last  = flag.last;
        bank_wr[b].port  = PortW'($urandom);
        bank_wr[b].first = 1'($urandom);
        bank_wr[b].mcast = 1'($urandom);
        job_writes[row_job[b][flag.row]]--;
      end
      if (link_queue[b].size() != 0) begin
        link_write_t link;
        link             = link_queue[b].pop_front();
        link_wr[b].valid = 1'b1;
        link_wr[b].row   = RowW'(link.row);
        link_wr[b].next  = link.next;
        job_writes[row_job[b][link.row]]--;
      end
      bank_rd[b] = next_rd[b];
      next_rd[b] = '0;
    end
    for (int p = 0; p < Ports; p++) begin
      walk_valid[p] = (port_jobs[p].size() != 0);
      walk_job[p]   = walk_valid[p] ? job_desc[port_jobs[p][0]] : walk_job_t'($urandom);
    end

    // One-cell discards, one per bank and cycle, ports in random order
    begin
      bit bank_taken[Banks];
      int order     [    $];
      foreach (bank_taken[b]) bank_taken[b] = 1'b0;
      for (int p = 0; p < Ports; p++) order.push_back(p);
      order.shuffle();
      foreach (order[k]) begin
        int p;
        p = order[k];
        single_valid[p] = 1'b0;
        single_job[p] = walk_job_t'($urandom);
        if (port_singles[p].size() == 0) continue;
        if (bank_taken[job_desc[port_singles[p][0]].head.bank]) continue;
        bank_taken[job_desc[port_singles[p][0]].head.bank] = 1'b1;
        single_valid[p] = 1'b1;
        single_job[p] = job_desc[port_singles[p][0]];
      end
    end
    for (int b = 0; b < Banks; b++) begin
      rel_valid[b] = (bank_jobs[b].size() != 0);
      rel_job[b]   = rel_valid[b] ? job_desc[bank_jobs[b][0]] : walk_job_t'($urandom);
    end

    // Read scheduler: a bank goes to the walker when no port wants it, or
    // when the walker request has waited long enough
    for (int b = 0; b < Banks; b++) begin
      port_busy[b] = ($urandom_range(99) < port_load_pct);
      wk_gnt[b]    = wk_req_valid[b] && (!port_busy[b] || walker_wait[b] >= WalkerAge);
    end

    // Runs of urgent egress reads, which the walker never wins
    for (int b = 0; b < Banks; b++) begin
      if (urgent_left[b] != 0) begin
        urgent_left[b]--;
      end else if ($urandom_range(99) < urgent_run_pct) begin
        urgent_left[b] = UrgentRun;
      end
      if (urgent_left[b] != 0 || grant_block || bank_blocked[b]) wk_gnt[b] = 1'b0;
      if (b == rare_bank && cycle % rare_period != 0) wk_gnt[b] = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Link word traffic
  // ---------------------------------------------------------------------------
  // Commits and pointer writes on one bank follow the distributor: a port's
  // commit links its previous cell, and only a port's previous cell is waiting
  // for its pointer. A read names a row whose pointer or last flag is written
  // and expects the row's last write, also in the cycles the flag is pending.

  function automatic int pick_new_row();
    int start;
    start = $urandom_range(LinkPool - 1);
    for (int k = 0; k < int'(LinkPool); k++) begin
      int r;
      r = (start + k) % LinkPool;
      if (link_state[r] != LINK_TAIL) return r;
    end
    return -1;
  endfunction

  function automatic int pick_port(input bit with_tail, input int other_than);
    int start;
    start = $urandom_range(Ports - 1);
    for (int k = 0; k < int'(Ports); k++) begin
      int p;
      p = (start + k) % Ports;
      if (p != other_than && (port_tail[p] >= 0) == with_tail) return p;
    end
    return -1;
  endfunction

  task automatic link_write(input int row);
    link_wr[link_bank].valid = 1'b1;
    link_wr[link_bank].row   = RowW'(row);
    link_wr[link_bank].next  = cell_id_t'($urandom);
    link_state[row]          = LINK_LINKED;
    link_next[row]           = link_wr[link_bank].next;
  endtask

  task automatic drive_links();
    int committer;
    int row;
    bit final_cell;

    for (int b = 0; b < Banks; b++) begin
      bank_wr[b] = '0;
      link_wr[b] = '0;
      bank_rd[b] = '0;
      wk_gnt[b]  = 1'b0;
    end
    for (int p = 0; p < Ports; p++) walk_valid[p] = 1'b0;
    for (int b = 0; b < Banks; b++) rel_valid[b] = 1'b0;

    // The read sees the rows as before this cycle's writes
    if ($urandom_range(99) < port_read_pct) begin
      int           start;
      int           p;
      port_return_t expect_ret;
      start = $urandom_range(LinkPool - 1);
      for (int k = 0; k < int'(LinkPool); k++) begin
        int r;
        r = (start + k) % LinkPool;
        if (link_state[r] != LINK_FINAL && link_state[r] != LINK_LINKED) continue;
        p                        = $urandom_range(Ports - 1);
        bank_rd[link_bank].valid = 1'b1;
        bank_rd[link_bank].port  = PortW'(p);
        bank_rd[link_bank].tag   = TAG_W'($urandom);
        bank_rd[link_bank].row   = RowW'(r);
        expect_ret.due           = cycle + 2;
        expect_ret.tag           = bank_rd[link_bank].tag;
        expect_ret.last          = (link_state[r] == LINK_FINAL);
        expect_ret.next          = link_next[r];
        port_expect[p].push_back(expect_ret);
        link_reads++;
        break;
      end
    end

    // A commit on this bank, which links the committer's previous cell. In
    // a burst every commit is a last cell of a port with a tail here.
    committer = -1;
    if ($urandom_range(99) < link_commit_pct) begin
      committer = link_burst ? pick_port(1'b1, -1) : $urandom_range(Ports - 1);
    end
    row = pick_new_row();
    if (committer >= 0 && row >= 0) begin
      final_cell = link_burst || ($urandom_range(99) < link_final_pct);
      if (port_tail[committer] >= 0) begin
        link_write(port_tail[committer]);
      end
      bank_wr[link_bank].valid = 1'b1;
      bank_wr[link_bank].row   = RowW'(row);
      bank_wr[link_bank].last  = final_cell;
      bank_wr[link_bank].port  = PortW'(committer);
      if (final_cell) begin
        link_state[row]      = LINK_FINAL;
        port_tail[committer] = -1;
      end else begin
        link_state[row]      = LINK_TAIL;
        port_tail[committer] = row;
      end
    end

    // Another port commits on another bank and links its cell here
    if (!link_wr[link_bank].valid && $urandom_range(99) < link_other_pct) begin
      int other;
      other = pick_port(1'b1, committer);
      if (other >= 0) begin
        link_write(port_tail[other]);
        port_tail[other] = -1;
      end
    end
  endtask

  task automatic sample_links();
    int unsigned held;
    if (dut.read_hit[link_bank]) pending_reads++;
    for (int s = 0; s < int'(Ports); s++) begin
      if (link_wr[link_bank].valid && dut.slot_valid[link_bank][s] &&
          dut.slot_row[link_bank][s] == link_wr[link_bank].row) begin
        pending_drops++;
      end
    end
    held = $countones(dut.slot_valid[link_bank]);
    if (held > pending_peak) pending_peak = held;
  endtask

  // A granted slot request frees a cell of a chain job and reads its row, and
  // a one-cell free frees the only cell of its job without a read, a discard
  // on wk_free and a release on rel_free
  task automatic check_free(input int unsigned b, input bit one_cell, input bit released = 1'b0,
                            input bit walker_list = 1'b0);
    rd_req_t     request;
    string       path;
    int unsigned r;
    int          id;
    request = !one_cell ? wk_req[b] : (released && !walker_list) ? rel_free[b] : wk_free[b];
    path    = !one_cell ? "walker request" : released ? "release free" : "one-cell free";
    r       = request.addr.row;
    if (request.addr.bank != BankW'(b))
      fail($sformatf("%s on bank %0d names bank %0d", path, b, request.addr.bank));
    if (!request.free) fail($sformatf("%s on bank %0d does not free", path, b));
    if (request.urgent) fail($sformatf("%s on bank %0d is urgent", path, b));
    if (one_cell && (request.tag != '0 || request.tc != '0)) begin
      fail($sformatf(
           "one-cell free on bank %0d carries tag %0d class %0d", b, request.tag, request.tc));
    end
    if (row_state[b][r] != ROW_QUEUED) begin
      fail($sformatf(
           "walker frees cell %0d/%0d which is %s",
           b,
           r,
           row_state[b][r] == ROW_FREE ? "free" : "not in a job"
           ));
    end
    id = row_job[b][r];
    if (one_cell && released != job_rel[id]) begin
      fail($sformatf(
           "cell %0d/%0d of a %s job freed by the %s path",
           b,
           r,
           job_rel[id] ? "release" : "discard",
           path
           ));
    end
    if (one_cell != (job_desc[id].cells == CELLS_W'(1))) begin
      fail($sformatf(
           "cell %0d/%0d of a job of %0d cells freed by the %s path", b, r, job_desc[id].cells, path
           ));
    end
    if (make_cell(b, r) != job_next[id]) begin
      fail($sformatf(
           "cell %0d/%0d of job %0d freed out of chain order, expected %0d/%0d",
           b,
           r,
           id,
           job_next[id].bank,
           job_next[id].row
           ));
    end
    job_next[id] = row_next[b][r];
    if (request.src != job_desc[id].src || request.pg != job_desc[id].pg) begin
      fail($sformatf(
           "cell %0d/%0d freed for group %0d/%0d, job %0d has %0d/%0d",
           b,
           r,
           request.src,
           request.pg,
           id,
           job_desc[id].src,
           job_desc[id].pg
           ));
    end
    if (!one_cell && request.tag != '0) begin
      fail($sformatf("walker request on bank %0d carries tag %0d", b, request.tag));
    end
    if (trace) begin
      $display("cycle %0d %s %0d/%0d job %0d chain %0d", cycle, path, b, r, id,
               one_cell ? -1 : int'(dut.u_free_walker.slot_idx[b]));
    end
    row_state[b][r] = ROW_FREE;
    row_freed[b][r] = cycle;
    free_rows[b].push_back(r);
    job_freed[id]++;
    cells_freed++;
    cells_queued--;
    if (job_freed[id] == job_length[id]) jobs_open--;

    if (one_cell && released) begin
      if (walker_list) release_walker_frees++;
      if (release_frees[b] == 0) release_first[b] = cycle;
      release_last[b] = cycle;
      release_frees[b]++;
      return;
    end
    if (one_cell) begin
      if (direct_frees[b] == 0) direct_first[b] = cycle;
      direct_last[b] = cycle;
      direct_frees[b]++;
      return;
    end
    slot_frees++;
    next_rd[b]        = '0;
    next_rd[b].valid  = 1'b1;
    next_rd[b].walker = 1'b1;
    next_rd[b].tag    = request.tag;
    next_rd[b].row    = request.addr.row;
    next_rd[b].free   = 1'b1;
    next_rd[b].src    = request.src;
    next_rd[b].pg     = request.pg;
  endtask

  // Egress reads of held chains check the pointer and flag return
  task automatic issue_port_reads();
    bit port_used[Ports];
    foreach (port_used[p]) port_used[p] = 1'b0;
    if (held_jobs.size() == 0) return;
    for (int attempt = 0; attempt < 4; attempt++) begin
      int           id;
      int           p;
      int unsigned  b;
      int unsigned  r;
      int unsigned  steps;
      port_return_t expect_ret;
      id = held_jobs[$urandom_range(held_jobs.size()-1)];
      if (job_writes[id] != 0 || job_length[id] == 0) continue;
      b     = job_desc[id].head.bank;
      r     = job_desc[id].head.row;
      steps = $urandom_range(job_length[id] - 1);
      for (int unsigned k = 0; k < steps; k++) begin
        cell_id_t next;
        next = row_next[b][r];
        b    = next.bank;
        r    = next.row;
      end
      if (!port_busy[b] || wk_gnt[b] || next_rd[b].valid) continue;
      if ($urandom_range(99) >= port_read_pct) continue;
      p = $urandom_range(Ports - 1);
      if (port_used[p]) continue;
      port_used[p]     = 1'b1;
      next_rd[b]       = '0;
      next_rd[b].valid = 1'b1;
      next_rd[b].port  = PortW'(p);
      next_rd[b].tag   = TAG_W'($urandom);
      next_rd[b].row   = RowW'(r);
      expect_ret.due   = cycle + 3;
      expect_ret.tag   = next_rd[b].tag;
      expect_ret.next  = row_next[b][r];
      expect_ret.last  = row_last[b][r];
      port_expect[p].push_back(expect_ret);
      port_reads++;
    end
  endtask

  task automatic check_port_returns();
    for (int p = 0; p < Ports; p++) begin
      bit due;
      due = (port_expect[p].size() != 0) && (port_expect[p][0].due == cycle);
      if (ptr_ret[p].valid !== due) begin
        fail($sformatf("ptr_ret[%0d].valid %0b, expected %0b", p, ptr_ret[p].valid, due));
      end
      if (due) begin
        port_return_t want;
        want = port_expect[p].pop_front();
        if (ptr_ret[p].tag !== TAG_W'(want.tag) || ptr_ret[p].last !== want.last ||
            (!want.last && ptr_ret[p].next !== want.next)) begin
          fail($sformatf(
               "ptr_ret[%0d] tag %0d next %0d/%0d last %0b, expected %0d %0d/%0d %0b",
               p,
               ptr_ret[p].tag,
               ptr_ret[p].next.bank,
               ptr_ret[p].next.row,
               ptr_ret[p].last,
               want.tag,
               want.next.bank,
               want.next.row,
               want.last
               ));
        end
      end
    end
  endtask

  task automatic sample_cycle();
    int unsigned backlog;
    bit          walker_release[Banks];

    // Discard frees of the singles offered in the cycle before, and releases
    // on the walker list only after a cycle with a read free and no discard
    for (int b = 0; b < Banks; b++) begin
      if (single_due[b] && wk_free_valid[b] !== 1'b1) begin
        fail($sformatf("wk_free_valid[%0d] low, a discard was offered the cycle before", b));
      end
      walker_release[b] = wk_free_valid[b] && !single_due[b];
      if (walker_release[b] && !read_free_before[b]) begin
        fail($sformatf("release on the walker list of bank %0d without a read free before", b));
      end
      single_due[b]       = 1'b0;
      read_free_before[b] = dut.read_free[b];
    end

    // Job handshakes
    for (int p = 0; p < Ports; p++) begin
      bit waiting;
      if (walk_ready[p] === 1'bx) fail($sformatf("walk_ready[%0d] unknown", p));
      if (walk_ready[p] && !walk_valid[p]) fail($sformatf("walk_ready[%0d] without a job", p));
      waiting = (walk_valid[p] && !walk_ready[p]) ||
                (port_singles[p].size() != 0 && !single_valid[p]);
      if (single_valid[p]) begin
        void'(port_singles[p].pop_front());
        single_due[single_job[p].head.bank] = 1'b1;
      end
      if (walk_valid[p] && walk_ready[p]) void'(port_jobs[p].pop_front());
      source_wait[p] = waiting ? source_wait[p] + 1 : 0;
    end
    for (int b = 0; b < Banks; b++) begin
      if (rel_ready[b] === 1'bx) fail($sformatf("rel_ready[%0d] unknown", b));
      if (rel_ready[b] && !rel_valid[b]) fail($sformatf("rel_ready[%0d] without a job", b));
      if (rel_valid[b] && rel_ready[b]) begin
        void'(bank_jobs[b].pop_front());
        source_wait[Ports+b] = 0;
      end else if (rel_valid[b]) begin
        source_wait[Ports+b]++;
      end
    end
    foreach (source_wait[s]) begin
      if (source_wait[s] > max_wait) max_wait = source_wait[s];
      if (s < Ports && source_wait[s] > max_port_wait) max_port_wait = source_wait[s];
      if (s >= Ports && source_wait[s] > max_rel_wait) max_rel_wait = source_wait[s];
    end

    // Grants of the rare bank that refill its slot past a waiting owner
    if (rare_bank >= 0 && rare_owner >= 0 && wk_gnt[rare_bank] &&
        dut.u_free_walker.owner_want[rare_bank][rare_owner] &&
        !dut.u_free_walker.owner_pick[rare_bank][rare_owner]) begin
      rare_passed++;
    end

    // Walker requests and grants
    for (int b = 0; b < Banks; b++) begin
      if (trace && wk_req_valid[b]) begin
        $display("cycle %0d bank %0d request row %0d chain %0d grant %0b bits %h", cycle, b,
                 wk_req[b].addr.row, dut.u_free_walker.slot_idx[b], wk_gnt[b], wk_req[b]);
      end
      if (wk_req_valid[b] === 1'bx) fail($sformatf("wk_req_valid[%0d] unknown", b));
      if (wk_free_valid[b] === 1'bx) fail($sformatf("wk_free_valid[%0d] unknown", b));
      if (rel_free_valid[b] === 1'bx) fail($sformatf("rel_free_valid[%0d] unknown", b));
      if (wk_free_valid[b]) check_free(b, 1'b1, walker_release[b], walker_release[b]);
      if (rel_free_valid[b] && bank_rd[b].valid && bank_rd[b].free) begin
        fail($sformatf("release free on bank %0d beside a read free", b));
      end
      if (rel_free_valid[b]) check_free(b, 1'b1, 1'b1);
      if (32'(dut.u_free_walker.release_count[b]) > max_release_count) begin
        max_release_count = 32'(dut.u_free_walker.release_count[b]);
      end
      if (wk_gnt[b]) begin
        check_free(b, 1'b0);
        walker_wait[b] = 0;
      end else if (wk_req_valid[b]) begin
        walker_wait[b]++;
      end else begin
        walker_wait[b] = 0;
      end
    end
    if (link_mode) begin
      sample_links();
    end else begin
      issue_port_reads();
    end
    check_port_returns();

    // Held jobs whose writes are done go to their source after the hold
    for (int k = 0; k < held_jobs.size() && !hold_jobs; k++) begin
      int id;
      id = held_jobs[k];
      if (job_writes[id] != 0) continue;
      if (job_due[id] != 0) begin
        job_due[id]--;
        continue;
      end
      begin
        int unsigned b;
        int unsigned r;
        b = job_desc[id].head.bank;
        r = job_desc[id].head.row;
        for (int unsigned c = 0; c < job_length[id]; c++) begin
          cell_id_t next;
          row_state[b][r] = ROW_QUEUED;
          next            = row_next[b][r];
          b               = next.bank;
          r               = next.row;
        end
      end
      if (job_rel[id]) bank_jobs[job_source[id]].push_back(id);
      else if (job_desc[id].cells == CELLS_W'(1)) port_singles[job_source[id]].push_back(id);
      else port_jobs[job_source[id]].push_back(id);
      cells_queued += job_length[id];
      jobs_submitted++;
      held_jobs.delete(k);
      k--;
    end
    backlog = cells_queued;
    if (backlog > max_backlog) max_backlog = backlog;
    for (int p = 0; p < Ports; p++) begin
      if (port_jobs[p].size() + port_singles[p].size() > max_port_queue) begin
        max_port_queue = port_jobs[p].size() + port_singles[p].size();
      end
    end
  endtask

  always begin
    @(negedge clk);
    #1;
    if (!in_reset) drive_inputs();
    #3;
    if (in_reset) begin
      for (int b = 0; b < Banks; b++) begin
        if (wk_req_valid[b] !== 1'b0) fail($sformatf("walker request on bank %0d in reset", b));
        if (wk_free_valid[b] !== 1'b0) fail($sformatf("one-cell free on bank %0d in reset", b));
        if (rel_free_valid[b] !== 1'b0) fail($sformatf("release free on bank %0d in reset", b));
      end
      for (int p = 0; p < Ports; p++) begin
        if (ptr_ret[p].valid !== 1'b0) fail($sformatf("pointer return to port %0d in reset", p));
      end
    end else begin
      sample_cycle();
    end
    cycle++;
    if (cycle > cycle_limit) fail("watchdog expired");
  end

  task automatic step();
    @(negedge clk);
  endtask

  task automatic quiet_inputs();
    for (int b = 0; b < Banks; b++) begin
      bank_wr[b]   = '0;
      link_wr[b]   = '0;
      bank_rd[b]   = '0;
      rel_valid[b] = 1'b0;
      rel_job[b]   = '0;
      wk_gnt[b]    = 1'b0;
    end
    for (int p = 0; p < Ports; p++) begin
      walk_valid[p]   = 1'b0;
      walk_job[p]     = '0;
      single_valid[p] = 1'b0;
      single_job[p]   = '0;
    end
  endtask

  task automatic apply_reset(input int unsigned cycles);
    in_reset = 1'b1;
    rst_n    = 1'b0;
    #1;
    quiet_inputs();
    model_reset();
    repeat (cycles) step();
    rst_n = 1'b1;
    step();
    in_reset = 1'b0;
  endtask

  // Runs until every job is freed and the walker has gone quiet
  task automatic drain(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (jobs_open != 0) begin
      step();
      waited++;
      if (waited > limit) begin
        fail($sformatf(
             "%0d jobs not freed after %0d cycles, %0d cells queued", jobs_open, limit, cells_queued
             ));
      end
    end
    repeat (20) begin
      step();
      for (int b = 0; b < Banks; b++) begin
        if (wk_req_valid[b]) fail($sformatf("walker still requests bank %0d when done", b));
        if (wk_free_valid[b]) fail($sformatf("walker still frees on bank %0d when done", b));
        if (rel_free_valid[b]) fail($sformatf("walker still releases on bank %0d when done", b));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // One job at a time from every source, of lengths 1, 2, 3 and 72
  task automatic test_directed();
    int unsigned lengths[4] = '{1, 2, 3, MAX_CELLS};
    port_load_pct = 0;
    port_read_pct = 0;
    for (int kind = 0; kind < 2; kind++) begin
      for (int s = 0; s < 8; s++) begin
        foreach (lengths[k]) begin
          int unsigned freed_before;
          freed_before = cells_freed;
          if (!create_job(lengths[k], lengths[k], kind, 0)) fail("no rows for a directed job");
          drain(8 * lengths[k] + 40);
          if (cells_freed - freed_before != lengths[k]) begin
            fail($sformatf("job of %0d cells freed %0d", lengths[k], cells_freed - freed_before));
          end
        end
      end
    end
  endtask

  // Jobs whose count runs past the last-cell flag stop at the flag, and jobs
  // without cells free nothing
  task automatic test_short_count();
    port_load_pct = 20;
    port_read_pct = 50;
    rel_pct       = 50;
    for (int c = 0; c < 3000; c++) begin
      if ($urandom_range(99) < 30) begin
        int unsigned length;
        int unsigned extra;
        length = $urandom_range(1, 12);
        extra  = ($urandom_range(99) < 50) ? $urandom_range(1, MAX_CELLS - length) : 0;
        void'(create_job(length, length + extra, -1, $urandom_range(8)));
      end
      if ($urandom_range(99) < 3) begin
        int id;
        id                = next_job++;
        job_desc[id]      = '0;
        job_desc[id].head = make_cell($urandom_range(Banks - 1), $urandom_range(Rows - 1));
        job_length[id]    = 0;
        job_freed[id]     = 0;
        job_writes[id]    = 0;
        job_rel[id]       = 1'($urandom);
        job_source[id]    = job_rel[id] ? $urandom_range(Banks - 1) : $urandom_range(Ports - 1);
        job_due[id]       = 0;
        held_jobs.push_back(id);
      end
      step();
    end
    drain(4000);
  endtask

  // Random lengths, sources, port load and egress reads
  task automatic test_random();
    rel_pct = 70;
    for (int c = 0; c < 30000; c++) begin
      if (c % 1000 == 0) begin
        port_load_pct = $urandom_range(0, 90);
        port_read_pct = $urandom_range(0, 100);
      end
      if ($urandom_range(99) < 40) begin
        int unsigned length;
        length = ($urandom_range(99) < 80) ? $urandom_range(1, 4) : $urandom_range(1, MAX_CELLS);
        void'(create_job(length, length, -1, $urandom_range(20)));
      end
      step();
    end
    drain(20000);
    if (port_reads == 0) fail("no egress read was checked");
  endtask

  // Offered 2-cell jobs at an average rate with bursts, against ports that
  // keep each bank busy PortLoadPct of the cycles
  task automatic run_rate(input int unsigned burst_rate_x10, input int unsigned calm_rate_x10,
                          input int unsigned phase, input int unsigned cycles,
                          input int unsigned backlog_limit);
    int unsigned credit;
    int unsigned offered;
    int unsigned freed_start;
    int unsigned start;
    port_load_pct = PortLoadPct;
    port_read_pct = 0;
    rel_pct       = 95;
    credit        = 0;
    offered       = 0;
    freed_start   = cells_freed;
    start         = cycle;
    for (int c = 0; c < int'(cycles); c++) begin
      credit += ((c / phase) % 2 == 0) ? burst_rate_x10 : calm_rate_x10;
      while (credit >= 20) begin
        if (!create_job(2, 2, -1, 0)) fail("rows ran out, the walker falls behind");
        credit -= 20;
        offered += 2;
      end
      step();
    end
    $display(
        "offered %0d.%02d cells per cycle, freed %0d.%02d, largest backlog %0d cells, longest source wait %0d cycles",
        offered / cycles, (100 * offered / cycles) % 100,
        (cells_freed - freed_start) / (cycle - start),
        (100 * (cells_freed - freed_start) / (cycle - start)) % 100, max_backlog, max_wait);
    if (max_backlog > backlog_limit) begin
      fail($sformatf("backlog of %0d cells exceeds %0d", max_backlog, backlog_limit));
    end
    if (max_wait > MaxSourceWait) begin
      fail($sformatf("a job source waited %0d cycles", max_wait));
    end
    drain(4000);
  endtask

  // Every source always has a job: the sustained freeing rate
  task automatic test_peak();
    int unsigned freed_start;
    int unsigned start;
    int unsigned rate_x100;
    port_load_pct = PortLoadPct;
    port_read_pct = 0;
    rel_pct       = 80;
    for (int c = 0; c < 6000; c++) begin
      if (c == 1000) begin
        freed_start = cells_freed;
        start       = cycle;
      end
      while (held_jobs.size() < 8) begin
        if (!create_job(2, 2, -1, 0)) break;
      end
      step();
    end
    rate_x100 = 100 * (cells_freed - freed_start) / (cycle - start);
    $display("sustained freeing rate %0d.%02d cells per cycle", rate_x100 / 100, rate_x100 % 100);
    if (rate_x100 < 500) fail("walker frees fewer than 5 cells per cycle");
    drain(4000);
  endtask

  // Banks without a pending write whose oldest free row may be taken, in
  // random order
  function automatic void discard_banks(output int banks[$]);
    banks = {};
    for (int b = 0; b < Banks; b++) begin
      if (free_rows[b].size() != 0 && cycle >= row_freed[b][free_rows[b][0]] + ReuseGap &&
          flag_queue[b].size() == 0) begin
        banks.push_back(b);
      end
    end
    banks.shuffle();
  endfunction

  // One discard job per port every second cycle, each on its own bank
  task automatic offer_discards(input int c, input int unsigned offset[Ports], ref int banks[$],
                                output int unsigned jobs);
    jobs = 0;
    for (int p = 0; p < Ports; p++) begin
      if ((c + offset[p]) % 2 != 0) continue;
      if (banks.size() == 0) fail("no bank free for a discard cell");
      if (!create_job(1, 1, 0, 0, banks.pop_front(), p)) fail("no row for a discard job");
      jobs++;
    end
  endtask

  // Every port offers a one-cell discard job every second cycle, next to
  // 2-cell release jobs at 5 cells per cycle in bursts and 0.6 between them
  // and one-cell releases at 2 per cycle, whose frees wait for cycles
  // without a read free of their bank.
  // No port takes a bank, so the walker is granted every request in the cycle
  // it is offered. Discard cells go to banks without a pending write, so a job
  // reaches its port right after its commit, as from the ingress.
  task automatic test_discard_pace();
    localparam int unsigned Cycles = 12000;
    localparam int unsigned Phase = 400;
    int unsigned offset[Ports];
    int unsigned credit;
    int unsigned offered;
    int unsigned discards;
    int unsigned freed_start;
    int unsigned start;
    port_load_pct = 0;
    port_read_pct = 0;
    credit        = 0;
    offered       = 0;
    discards      = 0;
    freed_start   = cells_freed;
    start         = cycle;
    foreach (offset[p]) offset[p] = $urandom_range(1);
    for (int c = 0; c < int'(Cycles); c++) begin
      int          banks[$];
      int unsigned jobs;
      discard_banks(banks);
      offer_discards(c, offset, banks, jobs);
      discards += jobs;
      offered += jobs;

      // Release jobs, first cells on the banks left
      credit += ((c / Phase) % 2 == 0) ? 50 : 6;
      while (credit >= 20) begin
        int first;
        first = (banks.size() != 0) ? banks.pop_front() : -1;
        if (!create_job(2, 2, 1, 0, first)) fail("rows ran out, the walker falls behind");
        credit -= 20;
        offered += 2;
      end
      for (int k = 0; k < 2 && banks.size() != 0; k++) begin
        if (!create_job(1, 1, 1, 0, banks.pop_front())) fail("no row for a one-cell release");
        offered++;
      end
      step();
    end
    drain(4000);
    $display("%0d discard jobs, %0d cells offered and %0d freed in %0d cycles", discards, offered,
             cells_freed - freed_start, cycle - start);
    $display(
        "longest wait %0d cycles at a port and %0d at a release source, %0d jobs queued at a port",
        max_port_wait, max_rel_wait, max_port_queue);
    $display("release queue peak %0d", max_release_count);
    if (cells_freed - freed_start != offered) begin
      fail($sformatf("%0d cells offered, %0d freed", offered, cells_freed - freed_start));
    end
    if (max_port_wait > DirectWait) begin
      fail($sformatf("a discard job waited %0d cycles, bound %0d", max_port_wait, DirectWait));
    end
    if (max_port_queue > PortJobLimit) begin
      fail($sformatf("a port held %0d discard jobs, limit %0d", max_port_queue, PortJobLimit));
    end
    if (max_rel_wait > MaxSourceWait) begin
      fail($sformatf("a release job waited %0d cycles", max_rel_wait));
    end
  endtask

  // Every port offers a one-cell discard job every second cycle while each
  // bank is taken by runs of urgent egress reads of UrgentRun cycles, about
  // one cycle in five, as when the ports drain a backlog of short frames.
  // One-cell frees use no read, so the runs must not delay them, and no port
  // may hold more jobs than its ingress can keep with s_axis_tready high.
  task automatic test_discard_busy();
    localparam int unsigned Cycles = 12000;
    int unsigned offset[Ports];
    int unsigned discards;
    int unsigned freed_start;
    int unsigned start;
    int unsigned busy_cycles;
    port_load_pct  = 0;
    port_read_pct  = 0;
    urgent_run_pct = 3;
    discards       = 0;
    busy_cycles    = 0;
    freed_start    = cells_freed;
    start          = cycle;
    foreach (offset[p]) offset[p] = $urandom_range(1);
    for (int c = 0; c < int'(Cycles); c++) begin
      int          banks[$];
      int unsigned jobs;
      foreach (urgent_left[b]) if (urgent_left[b] != 0) busy_cycles++;
      discard_banks(banks);
      offer_discards(c, offset, banks, jobs);
      discards += jobs;
      step();
    end
    urgent_run_pct = 0;
    drain(4000);
    $display("%0d discard jobs, %0d freed in %0d cycles, banks busy %0d%% of the cycles", discards,
             cells_freed - freed_start, cycle - start, 100 * busy_cycles / (Cycles * Banks));
    $display("longest wait %0d cycles at a port, %0d jobs queued at a port", max_port_wait,
             max_port_queue);
    if (cells_freed - freed_start != discards) begin
      fail($sformatf("%0d discard jobs, %0d cells freed", discards, cells_freed - freed_start));
    end
    if (busy_cycles == 0) fail("no run of urgent reads");
    if (max_port_wait > DirectWait) begin
      fail($sformatf("a discard job waited %0d cycles, bound %0d", max_port_wait, DirectWait));
    end
    if (max_port_queue > PortJobLimit) begin
      fail($sformatf("a port held %0d discard jobs, limit %0d", max_port_queue, PortJobLimit));
    end
  endtask

  // Every port and the release sources of one to four banks offer backlogs
  // of one-cell jobs on those banks, all handed over in one cycle, while no
  // walker request is ever granted. Chain jobs on those banks and one other
  // bank hold their slots meanwhile. Each bank must free one discard and one
  // release in every cycle until its backlogs are gone, and the slots must
  // stay ungranted.
  task automatic test_one_cell_rate();
    localparam int unsigned Rounds = 24;
    localparam int unsigned JobsPerSource = 6;
    port_load_pct = 0;
    port_read_pct = 0;
    for (int round = 0; round < int'(Rounds); round++) begin
      int          banks       [    $];
      int          targets     [    $];
      int          chain_bank;
      int unsigned expected    [Banks];
      int unsigned expected_rel[Banks];
      int unsigned start;
      int unsigned waited;
      int unsigned total;
      int unsigned slot_before;

      for (int b = 0; b < Banks; b++) banks.push_back(b);
      banks.shuffle();
      chain_bank = banks.pop_front();
      repeat ($urandom_range(1, 4)) targets.push_back(banks.pop_front());
      foreach (expected[b]) begin
        expected[b]     = 0;
        expected_rel[b] = 0;
      end

      grant_block = 1'b1;
      hold_jobs   = 1'b1;
      if (!create_job(2, 2, 1, 0, chain_bank)) fail("no rows for a held chain job");
      foreach (targets[t]) begin
        if (!create_job(2, 2, 1, 0, targets[t])) fail("no rows for a held chain job");
      end
      for (int p = 0; p < Ports; p++) begin
        int bank;
        bank = targets[$urandom_range(targets.size()-1)];
        for (int k = 0; k < int'(JobsPerSource); k++) begin
          if (!create_job(1, 1, 0, 0, bank, p)) fail("no rows for a one-cell job");
          expected[bank]++;
        end
      end
      foreach (targets[t]) begin
        for (int k = 0; k < int'(JobsPerSource); k++) begin
          if (!create_job(1, 1, 1, 0, targets[t])) fail("no rows for a one-cell release");
          expected_rel[targets[t]]++;
        end
      end

      // Let every commit land, then hand the backlogs over at once
      waited = 0;
      while (writes_pending()) begin
        step();
        if (++waited > 2000) fail("commits of the backlog did not finish");
      end
      foreach (direct_frees[b]) begin
        direct_frees[b]  = 0;
        release_frees[b] = 0;
      end
      slot_before = slot_frees;
      total       = 0;
      foreach (expected[b]) total += expected[b] + expected_rel[b];
      hold_jobs = 1'b0;
      start     = cycle;
      waited    = 0;
      while (direct_total() < total) begin
        step();
        if (++waited > total + 40) fail("one-cell backlog not freed");
      end
      repeat (4) step();

      // Discards and releases of a bank each free one cell per cycle
      foreach (expected[b]) begin
        if (direct_frees[b] != expected[b] || release_frees[b] != expected_rel[b]) begin
          fail($sformatf(
               "bank %0d freed %0d discards and %0d releases, %0d and %0d offered",
               b,
               direct_frees[b],
               release_frees[b],
               expected[b],
               expected_rel[b]
               ));
        end
        if (expected[b] != 0) begin
          if (direct_first[b] > start + 3) begin
            fail($sformatf(
                 "bank %0d freed its first discard %0d cycles after the handover",
                 b,
                 direct_first[b] - start
                 ));
          end
          if (direct_last[b] - direct_first[b] + 1 != expected[b]) begin
            fail($sformatf(
                 "bank %0d took %0d cycles for %0d discard frees",
                 b,
                 direct_last[b] - direct_first[b] + 1,
                 expected[b]
                 ));
          end
        end
        if (expected_rel[b] != 0) begin
          // The bank's chain release goes ahead of these and takes a chain of
          // the bank in the cycle it is offered
          if (release_first[b] > start + 3 + 1) begin
            fail($sformatf(
                 "bank %0d freed its first release %0d cycles after the handover",
                 b,
                 release_first[b] - start
                 ));
          end
          if (release_last[b] - release_first[b] + 1 != expected_rel[b]) begin
            fail($sformatf(
                 "bank %0d took %0d cycles for %0d release frees",
                 b,
                 release_last[b] - release_first[b] + 1,
                 expected_rel[b]
                 ));
          end
        end
      end
      if (slot_frees != slot_before) fail("a walker request was granted with the grants held low");
      if (trace || round == 0) begin
        $display("round %0d: %0d one-cell jobs on %0d banks freed in %0d cycles", round, total,
                 targets.size(), cycle - start);
      end
      targets.push_back(chain_bank);
      foreach (targets[t]) begin
        if (!wk_req_valid[targets[t]]) begin
          fail($sformatf("chain request on bank %0d gone without a grant", targets[t]));
        end
      end

      grant_block = 1'b0;
      drain(400);
    end
  endtask

  // Bank 0 reports a read free in every cycle, so its read list never takes
  // a release. Its releases must leave on the walker list between discards,
  // which every port offers on bank 0 at random.
  task automatic test_release_starve();
    localparam int unsigned Releases = 40;
    localparam int unsigned Discards = 60;
    int unsigned expected;
    int unsigned waited;
    port_load_pct = 0;
    port_read_pct = 0;
    grant_block   = 1'b1;
    hold_jobs     = 1'b1;
    for (int k = 0; k < int'(Releases); k++) begin
      if (!create_job(1, 1, 1, 0, 0)) fail("no rows for a one-cell release");
    end
    for (int k = 0; k < int'(Discards); k++) begin
      if (!create_job(1, 1, 0, 0, 0, $urandom_range(Ports - 1))) fail("no rows for a discard");
    end
    waited = 0;
    while (writes_pending()) begin
      step();
      if (++waited > 2000) fail("commits of the backlog did not finish");
    end

    force dut.read_free[0] = 1'b1;
    foreach (direct_frees[b]) begin
      direct_frees[b]  = 0;
      release_frees[b] = 0;
    end
    expected  = Releases + Discards;
    hold_jobs = 1'b0;
    waited    = 0;
    while (direct_frees[0] + release_frees[0] < expected) begin
      step();
      if (++waited > 4 * expected) fail("releases on a starved read list not freed");
    end
    release dut.read_free[0];
    grant_block = 1'b0;

    $display("%0d releases freed on the walker list, %0d discards, in %0d cycles",
             release_walker_frees, direct_frees[0], waited);
    if (release_frees[0] != Releases || release_walker_frees != Releases) begin
      fail($sformatf(
           "%0d of %0d releases freed, %0d on the walker list",
           release_frees[0],
           Releases,
           release_walker_frees
           ));
    end
    if (direct_frees[0] != Discards) begin
      fail($sformatf("%0d of %0d discards freed", direct_frees[0], Discards));
    end
    drain(400);
  endtask

  // Every source but one fills its own chains with jobs that wait for bank
  // 0, which is never granted, and keeps one more job waiting. The banks
  // among them fill the release pool as well. The remaining source then
  // offers two-cell jobs outside bank 0 every 5 cycles, as a port at one
  // beat per cycle writes them. Each of its chains frees such a job in 7
  // cycles, so every job must be taken in the cycle it is offered. The
  // remaining source is a port in the first round and a bank in the second.
  task automatic test_own_chains();
    localparam int unsigned VictimJobs = 40;
    localparam int unsigned Pace = 5;
    port_load_pct = 0;
    port_read_pct = 0;
    for (int round = 0; round < 2; round++) begin
      int          victim;
      int          victim_ids[$];
      int unsigned waited;
      int unsigned victim_wait;
      int unsigned victim_freed;

      victim = (round == 0) ? $urandom_range(Ports - 1) : Ports + $urandom_range(1, Banks - 1);
      bank_blocked[0] = 1'b1;
      for (int src = 0; src < int'(Ports + Banks); src++) begin
        int unsigned jobs;
        if (src == victim) continue;
        jobs = walk_source_chains(CFG, src) + 1;
        if (src >= int'(Ports)) jobs += PoolChains;
        for (int k = 0; k < int'(jobs); k++) begin
          bit made;
          if (src < int'(Ports)) made = create_job(2, 2, 0, 0, 0, src);
          else made = create_job(2, 2, 1, 0, src - Ports, -1, 0);
          if (!made) fail("no rows for a job held on bank 0");
        end
      end
      waited = 0;
      while (held_jobs.size() != 0) begin
        step();
        if (++waited > 2000) fail("jobs held on bank 0 not handed over");
      end
      repeat (20) step();
      for (int src = 0; src < int'(Ports + Banks); src++) begin
        if (src == victim) continue;
        for (int c = 0; c < int'(walk_source_chains(CFG, src)); c++) begin
          if (dut.u_free_walker.chain_idle[walk_source_base(CFG, src)+c]) begin
            fail($sformatf("source %0d has an idle chain with jobs held on bank 0", src));
          end
        end
        if ((src < int'(Ports) ? port_jobs[src].size() : bank_jobs[src-Ports].size()) == 0) begin
          fail($sformatf("source %0d has no job waiting behind its chains", src));
        end
      end
      for (int c = 0; c < int'(PoolChains); c++) begin
        if (dut.u_free_walker.chain_idle[PoolBase+c]) begin
          fail("the release pool has an idle chain with jobs held on bank 0");
        end
      end

      // Jobs of the remaining source, every cell outside bank 0
      avoid_bank  = 0;
      victim_wait = 0;
      for (int n = 0; n < int'(VictimJobs); n++) begin
        bit made;
        if (victim < int'(Ports)) made = create_job(2, 2, 0, 0, -1, victim);
        else made = create_job(2, 2, 1, 0, victim - Ports);
        if (!made) fail("no rows for a job outside bank 0");
        victim_ids.push_back(next_job - 1);
        repeat (Pace) begin
          step();
          if (source_wait[victim] > victim_wait) victim_wait = source_wait[victim];
        end
      end
      avoid_bank = -1;
      waited     = 0;
      do begin
        step();
        if (source_wait[victim] > victim_wait) victim_wait = source_wait[victim];
        victim_freed = 0;
        foreach (victim_ids[k]) victim_freed += job_freed[victim_ids[k]];
        if (++waited > 200) begin
          fail($sformatf("%0d of %0d cells of source %0d freed beside the held chains",
                         victim_freed, 2 * VictimJobs, victim));
        end
      end while (victim_freed != 2 * VictimJobs);
      $display("round %0d: source %0d freed %0d jobs beside %0d held sources, longest wait %0d",
               round, victim, VictimJobs, Ports + Banks - 1, victim_wait);
      if (victim_wait != 0) begin
        fail($sformatf("source %0d waited %0d cycles with chains held on bank 0 by other sources",
                       victim, victim_wait));
      end

      bank_blocked[0] = 1'b0;
      drain(4000);
    end
  endtask

  // Two ports keep all their chains and walk FIFOs busy with jobs whose first
  // cell lies in one bank, whose walker slot is granted once in 33 cycles.
  // Release jobs of other banks, one at a time, have their second cell in
  // that bank. While a release chain waits there, every grant of the bank
  // that refills the slot with another owner's cell is counted. The bound
  // is Owners - 1, and with three owners waiting the round robin gives at
  // most 2.
  task automatic test_slot_fair();
    localparam int unsigned Rounds = 12;
    localparam int unsigned PortJobs = 60;
    int          ports      [$];
    int unsigned worst;
    int unsigned total_waits;
    port_load_pct = 0;
    port_read_pct = 0;
    rare_bank     = $urandom_range(Banks - 1);
    rare_period   = 33;
    for (int p = 0; p < int'(Ports); p++) ports.push_back(p);
    ports.shuffle();
    for (int k = 0; k < int'(PortJobs); k++) begin
      for (int n = 0; n < 2; n++) begin
        if (!create_job(2, 2, 0, 0, rare_bank, ports[n])) fail("no rows for a port job");
      end
    end
    repeat (200) step();
    for (int n = 0; n < 2; n++) begin
      if (port_jobs[ports[n]].size() == 0) fail($sformatf("port %0d has no job queued", ports[n]));
    end

    worst       = 0;
    total_waits = 0;
    for (int round = 0; round < int'(Rounds); round++) begin
      int          bank;
      int          id;
      int unsigned waited;
      do bank = $urandom_range(Banks - 1); while (bank == rare_bank);
      if (!create_job(2, 2, 1, 0, bank, -1, rare_bank)) fail("no rows for a release job");
      id          = next_job - 1;
      rare_owner  = Ports + bank;
      rare_passed = 0;
      waited      = 0;
      while (job_freed[id] != 2) begin
        step();
        if (++waited > 40 * rare_period) fail("release chain at the rare bank not served");
      end
      rare_owner = -1;
      total_waits += rare_passed;
      if (rare_passed > worst) worst = rare_passed;
      if (port_jobs[ports[0]].size() == 0 || port_jobs[ports[1]].size() == 0) begin
        fail("a port ran out of jobs at the rare bank");
      end
    end
    $display("bank %0d: longest release wait %0d grants, %0d in %0d rounds, bound %0d", rare_bank,
             worst, total_waits, Rounds, Owners - 1);
    if (worst > Owners - 1) fail($sformatf("a release chain waited %0d grants", worst));
    if (worst > 2) fail($sformatf("a release chain waited %0d grants beside two ports", worst));
    if (total_waits == 0) fail("no release chain waited behind the ports");
    rare_bank = -1;
    drain(8000);
  endtask

  function automatic int unsigned pool_busy();
    int unsigned busy;
    busy = 0;
    for (int c = 0; c < int'(PoolChains); c++) begin
      busy += int'(!dut.u_free_walker.chain_idle[PoolBase+c]);
    end
    return busy;
  endfunction

  // Four banks offer 8-cell release jobs together every 12 cycles, faster
  // than their own 2 chains free them (one in 15.5 cycles), so the pool must
  // take the rest. One pool chain starts per cycle, round robin over the
  // banks, so no job waits more than Banks - 1 cycles. Then one bank fills
  // its own chains and the pool with jobs held on a bank that is never
  // granted, and every other bank must still take a two-cell job every 10
  // cycles in the cycle it is offered, on its own chains.
  task automatic test_release_pool();
    localparam int unsigned Jobs = 60;
    localparam int unsigned Pace = 12;
    localparam int unsigned Cells = 8;
    localparam int unsigned OtherJobs = 30;
    int          banks    [$];
    int          held_bank;
    int unsigned pool_peak;
    int unsigned wait_peak;
    int unsigned waited;
    port_load_pct = 0;
    port_read_pct = 0;
    for (int b = 1; b < int'(Banks); b++) banks.push_back(b);
    banks.shuffle();
    pool_peak = 0;
    wait_peak = 0;
    for (int n = 0; n < int'(Jobs); n++) begin
      for (int k = 0; k < 4; k++) begin
        if (!create_job(Cells, Cells, 1, 0, banks[k])) fail("no rows for a release job");
      end
      repeat (Pace) begin
        step();
        if (pool_busy() > pool_peak) pool_peak = pool_busy();
        for (int k = 0; k < 4; k++) begin
          if (source_wait[Ports+banks[k]] > wait_peak) wait_peak = source_wait[Ports+banks[k]];
        end
      end
    end
    drain(4000);
    $display("%0d release jobs of %0d cells from 4 banks, pool peak %0d chains, longest wait %0d",
             4 * Jobs, Cells, pool_peak, wait_peak);
    if (pool_peak == 0) fail("no release job went to the pool");
    if (wait_peak > Banks - 1) fail($sformatf("a release job waited %0d cycles", wait_peak));

    // One bank holds its own chains and the pool on bank 0
    held_bank       = banks[0];
    bank_blocked[0] = 1'b1;
    for (int k = 0; k < int'(WALK_BANK_CHAINS + PoolChains + 1); k++) begin
      if (!create_job(2, 2, 1, 0, held_bank, -1, 0)) fail("no rows for a job held on bank 0");
    end
    waited = 0;
    while (held_jobs.size() != 0) begin
      step();
      if (++waited > 2000) fail("jobs held on bank 0 not handed over");
    end
    repeat (20) step();
    if (pool_busy() != PoolChains) fail($sformatf("%0d pool chains busy", pool_busy()));
    if (bank_jobs[held_bank].size() == 0) fail("no job waits behind the held bank");

    avoid_bank = 0;
    wait_peak  = 0;
    for (int n = 0; n < int'(OtherJobs); n++) begin
      for (int b = 1; b < int'(Banks); b++) begin
        if (b == held_bank) continue;
        if (!create_job(2, 2, 1, 0, b)) fail("no rows for a job outside bank 0");
      end
      repeat (10) begin
        step();
        if (pool_busy() != PoolChains) fail("a pool chain went idle beside the held bank");
        for (int b = 1; b < int'(Banks); b++) begin
          if (b != held_bank && source_wait[Ports+b] > wait_peak) wait_peak = source_wait[Ports+b];
        end
      end
    end
    avoid_bank = -1;
    $display("bank %0d holds its chains and the pool, others waited at most %0d cycles", held_bank,
             wait_peak);
    if (wait_peak != 0) fail($sformatf("a bank waited %0d cycles beside the held pool", wait_peak));
    bank_blocked[0] = 1'b0;
    drain(4000);
  endtask

  // Last flags and pointers share a RAM word per row. Bursts in which every
  // port with a cell waiting on the bank ends its frame there fill all
  // pending slots, and random traffic reads rows while their flag is pending
  // and takes pending rows back for cells that are not last.
  task automatic test_link_flags();
    link_mode     = 1'b1;
    link_bank     = $urandom_range(Banks - 1);
    link_reads    = 0;
    pending_reads = 0;
    pending_drops = 0;
    pending_peak  = 0;
    foreach (link_state[r]) link_state[r] = LINK_UNSEEN;
    foreach (port_tail[p]) port_tail[p] = -1;
    for (int round = 0; round < 200; round++) begin
      // Every port leaves a cell waiting for its pointer on the bank
      link_burst      = 1'b0;
      link_commit_pct = 100;
      link_final_pct  = 0;
      link_other_pct  = 0;
      port_read_pct   = 60;
      while (pick_port(1'b0, -1) >= 0) step();
      // Each of them ends its frame on the same bank
      link_burst = 1'b1;
      while (pick_port(1'b1, -1) >= 0) step();
      // Random traffic
      link_burst      = 1'b0;
      link_commit_pct = $urandom_range(30, 100);
      link_final_pct  = $urandom_range(20, 80);
      link_other_pct  = $urandom_range(0, 100);
      port_read_pct   = $urandom_range(50, 100);
      repeat (100) step();
    end
    link_commit_pct = 0;
    link_other_pct  = 0;
    repeat (40) step();
    $display("%0d reads checked, %0d of a pending flag, %0d pending flags dropped, peak %0d slots",
             link_reads, pending_reads, pending_drops, pending_peak);
    if (pending_peak != Ports)
      fail($sformatf("bursts filled %0d slots, not %0d", pending_peak, Ports));
    if (pending_reads == 0) fail("no read of a row with its flag pending");
    if (pending_drops == 0) fail("no pending flag was dropped by a pointer write");
    link_mode = 1'b0;
  endtask

  task automatic test_reset();
    rel_pct = 60;
    for (int round = 0; round < 4; round++) begin
      port_load_pct = $urandom_range(10, 60);
      port_read_pct = 50;
      for (int c = 0; c < 800 + $urandom_range(400); c++) begin
        if ($urandom_range(99) < 50) begin
          int unsigned length;
          length = $urandom_range(1, 6);
          void'(create_job(length, length, -1, $urandom_range(4)));
        end
        step();
      end
      apply_reset(1 + $urandom_range(4));
    end
    for (int c = 0; c < 2000; c++) begin
      if ($urandom_range(99) < 50) begin
        int unsigned length;
        length = $urandom_range(1, 6);
        void'(create_job(length, length, -1, 0));
      end
      step();
    end
    drain(4000);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  task automatic run_one(input string name);
    test_name            = name;
    cycle                = 0;
    cycle_limit          = 200000;
    cells_freed          = 0;
    jobs_submitted       = 0;
    port_reads           = 0;
    max_wait             = 0;
    max_backlog          = 0;
    max_port_wait        = 0;
    max_rel_wait         = 0;
    max_port_queue       = 0;
    next_job             = 0;
    port_load_pct        = 30;
    port_read_pct        = 30;
    urgent_run_pct       = 0;
    rel_pct              = 50;
    link_mode            = 1'b0;
    grant_block          = 1'b0;
    rare_bank            = -1;
    rare_period          = 1;
    rare_owner           = -1;
    hold_jobs            = 1'b0;
    slot_frees           = 0;
    release_walker_frees = 0;
    foreach (read_free_before[b]) read_free_before[b] = 1'b0;
    max_release_count = 0;
    foreach (direct_frees[b]) begin
      direct_frees[b]  = 0;
      release_frees[b] = 0;
    end
    apply_reset(4);
    case (name)
      "directed":       test_directed();
      "short_count":    test_short_count();
      "random":         test_random();
      "rate":           run_rate(50, 6, 400, 20000, 256);
      "peak":           test_peak();
      "discard_pace":   test_discard_pace();
      "discard_busy":   test_discard_busy();
      "one_cell_rate":  test_one_cell_rate();
      "release_starve": test_release_starve();
      "own_chains":     test_own_chains();
      "slot_fair":      test_slot_fair();
      "release_pool":   test_release_pool();
      "reset":          test_reset();
      "link_flags":     test_link_flags();
      default:          fail("unknown test");
    endcase
    if (jobs_submitted == 0 && name != "link_flags") fail("no job was submitted");
    $display("TEST %s PASS", name);
  endtask

  initial begin
    string names[$];
    string name;
    names = '{
        "directed",
        "short_count",
        "random",
        "rate",
        "peak",
        "discard_pace",
        "discard_busy",
        "one_cell_rate",
        "release_starve",
        "own_chains",
        "slot_fair",
        "release_pool",
        "reset",
        "link_flags"
    };
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", name)) name = "all";
    trace    = $test$plusargs("trace");
    in_reset = 1'b1;
    rst_n    = 1'b0;
    quiet_inputs();
    @(negedge clk);
    if (name == "all") begin
      foreach (names[i]) run_one(names[i]);
    end else begin
      run_one(name);
    end
    $finish;
  end

endmodule
