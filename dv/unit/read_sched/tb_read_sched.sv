// =============================================================================
// tb_read_sched.sv : read scheduler unit testbench
// =============================================================================

module tb_read_sched;

  localparam dtm_pkg::cfg_t CFG = dtm_pkg::FULL_CFG;
  import dtm_pkg::*;
  `include "dtm_types.svh"

  localparam int unsigned WalkerAge = 16;
  localparam int unsigned WalkerDeadline = 32;
  localparam int unsigned PortWaitLimit = 4 * Ports;

  // Two rounds of the other ports, one pick lost to the other request of the
  // port, and an aged walker read for every 16 cycles of that window
  localparam int unsigned RequestWaitLimit = 2 * Ports - 1 + (2 * Ports + WalkerAge - 1) / WalkerAge;

  // The same round among urgent requests, and a due walker read for every 33
  // cycles of that window
  localparam int unsigned UrgentWaitLimit = 2 * Ports - 1 +
      (2 * Ports + WalkerDeadline) / (WalkerDeadline + 1);

  // ---------------------------------------------------------------------------
  // Clock, reset and unit
  // ---------------------------------------------------------------------------

  logic     clk;
  logic     rst_n;
  logic     rd_req_valid[Ports] [2];
  rd_req_t  rd_req      [Ports] [2];
  logic     rd_gnt      [Ports] [2];
  logic     wk_req_valid[Banks];
  rd_req_t  wk_req      [Banks];
  logic     wk_gnt      [Banks];
  bank_rd_t bank_rd     [Banks];
  release_t release_cell[Banks];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  dtm_read_sched #(
      .CFG      (CFG),
      .rd_req_t (rd_req_t),
      .bank_rd_t(bank_rd_t),
      .release_t(release_t)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_req_valid(rd_req_valid),
      .rd_req      (rd_req),
      .rd_gnt      (rd_gnt),
      .wk_req_valid(wk_req_valid),
      .wk_req      (wk_req),
      .wk_gnt      (wk_gnt),
      .bank_rd     (bank_rd),
      .release_cell(release_cell)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  string       test_name;
  int unsigned seed;
  int unsigned cycle;
  int unsigned cycle_limit;
  bit          in_reset;
  bit          trace;

  // Requests held by the port and walker models, one walker request per bank
  bit          port_valid          [Ports] [2];
  rd_req_t     port_req            [Ports] [2];
  bit          walker_valid        [Banks];
  rd_req_t     walker_req          [Banks];
  int unsigned walker_age          [Banks];
  int unsigned port_wait           [Ports];
  bit          check_port_wait;

  // Turn of each port, calm and urgent waiting of each request
  bit          second_turn         [Ports];
  int unsigned request_wait        [Ports] [2];
  int unsigned urgent_wait         [Ports] [2];
  int unsigned longest_urgent_wait;
  int unsigned turn_contests;

  // Grants seen in the current cycle
  bit          granted_port        [Ports] [2];
  bit          granted_walker      [Banks];

  // Expected bank reads one cycle after the grant
  bit          expect_valid        [Banks];
  bank_rd_t    expect_rd           [Banks];

  // Statistics for coverage checks
  int unsigned total_grants;
  int unsigned walker_grants;
  int unsigned aged_walker_wins;
  int unsigned due_walker_wins;
  int unsigned urgent_contests;
  int unsigned held_contests;
  int unsigned start_contests;

  // ---------------------------------------------------------------------------
  // Pass and fail
  // ---------------------------------------------------------------------------

  task automatic fail(input string reason);
    $display("TEST %s FAIL: %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1, "test failed");
  endtask

  function automatic rd_req_t random_req(input bit urgent, input int bank);
    rd_req_t request;
    request.addr.bank = BankW'(bank);
    request.addr.row  = RowW'($urandom_range(Rows - 1));
    request.tag       = TAG_W'($urandom);
    request.free      = 1'($urandom);
    request.urgent    = urgent;
    request.start     = 1'b0;
    request.held      = '0;
    request.src       = PortW'($urandom_range(Ports - 1));
    request.pg        = PG_W'($urandom);
    request.tc        = CLASS_W'($urandom);
    return request;
  endfunction

  // The walker frees every cell it reads. Its tag is 0, but any tag must be
  // copied to bank_rd, so the tag stays random here.
  function automatic rd_req_t walker_request(input int bank);
    rd_req_t request;
    request        = random_req(1'b0, bank);
    request.tag    = TAG_W'($urandom);
    request.free   = 1'b1;
    request.urgent = 1'b0;
    request.tc     = '0;
    return request;
  endfunction

  // Level of a request at its bank, lower first: held 0 to 3, Start, plain
  function automatic int rank_of(input rd_req_t request);
    if (!request.urgent) return HeldLevels + 1;
    if (request.start) return HeldLevels;
    return int'(request.held);
  endfunction

  // A read of a packet that has not started, as the egress sends it
  function automatic rd_req_t start_req(input int bank);
    rd_req_t request;
    request       = random_req(1'b1, bank);
    request.start = 1'b1;
    request.held  = '1;
    return request;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive, sample and check one cycle
  // ---------------------------------------------------------------------------

  task automatic drive_inputs();
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        rd_req_valid[p][r]       = port_valid[p][r];
        rd_req[p][r]             = port_req[p][r];
        rd_req[p][r].bank_onehot = port_valid[p][r] ? Banks'(1) << port_req[p][r].addr.bank : '0;
        rd_req[p][r].held_onehot = HeldLevels'(1) << port_req[p][r].held;
      end
    end
    for (int b = 0; b < Banks; b++) begin
      wk_req_valid[b] = walker_valid[b];
      wk_req[b]       = walker_req[b];
    end
  endtask

  task automatic check_bank_reads();
    for (int b = 0; b < Banks; b++) begin
      if (bank_rd[b].valid !== expect_valid[b]) begin
        fail($sformatf("bank_rd[%0d].valid %0b, expected %0b", b, bank_rd[b].valid, expect_valid[b]
             ));
      end
      if (release_cell[b].valid !== expect_valid[b]) begin
        fail($sformatf(
             "release_cell[%0d].valid %0b, expected %0b", b, release_cell[b].valid, expect_valid[b]
             ));
      end
      if (expect_valid[b]) begin
        bank_rd_t seen;
        bank_rd_t want;
        seen = bank_rd[b];
        want = expect_rd[b];
        if (seen.walker !== want.walker || seen.row !== want.row || seen.free !== want.free ||
            seen.src !== want.src || seen.pg !== want.pg || seen.tc !== want.tc ||
            seen.tag !== want.tag || seen.port !== want.port) begin
          fail($sformatf(
               "bank_rd[%0d] walker %0b port %0d row %0d tag %0d free %0b, expected %0b %0d %0d %0d %0b",
               b,
               seen.walker,
               seen.port,
               seen.row,
               seen.tag,
               seen.free,
               want.walker,
               want.port,
               want.row,
               want.tag,
               want.free
               ));
        end
        if (release_cell[b].buf_cell !== want.free || release_cell[b].queue_cell !== !want.walker) begin
          fail($sformatf(
               "release_cell[%0d] flags buf_cell %0b queue %0b, expected %0b %0b",
               b,
               release_cell[b].buf_cell,
               release_cell[b].queue_cell,
               want.free,
               !want.walker
               ));
        end
        if (want.free && (release_cell[b].src !== want.src || release_cell[b].pg !== want.pg)) begin
          fail($sformatf(
               "release_cell[%0d] group %0d/%0d, expected %0d/%0d",
               b,
               release_cell[b].src,
               release_cell[b].pg,
               want.src,
               want.pg
               ));
        end
        if (release_cell[b].dst !== want.port ||
            (!want.walker && release_cell[b].tc !== want.tc)) begin
          fail($sformatf(
               "release_cell[%0d] queue %0d/%0d, expected %0d/%0d",
               b,
               release_cell[b].dst,
               release_cell[b].tc,
               want.port,
               want.tc
               ));
        end
      end
    end
  endtask

  task automatic check_grants();
    int bank_owner  [Banks];
    bit bank_urgent [Banks];
    int bank_rank   [Banks];
    bit bank_walker [Banks];
    bit port_wants  [Banks];
    bit urgent_wants[Banks];
    bit port_got    [Ports];

    for (int b = 0; b < Banks; b++) begin
      bank_owner[b]   = -1;
      bank_urgent[b]  = 1'b0;
      bank_rank[b]    = 0;
      bank_walker[b]  = 1'b0;
      port_wants[b]   = 1'b0;
      urgent_wants[b] = 1'b0;
    end

    // Port grants
    for (int p = 0; p < Ports; p++) begin
      port_got[p] = 1'b0;
      for (int r = 0; r < 2; r++) begin
        granted_port[p][r] = 1'b0;
        if (rd_gnt[p][r] === 1'bx || rd_gnt[p][r] === 1'bz) begin
          fail($sformatf("rd_gnt[%0d][%0d] unknown", p, r));
        end
        if (port_valid[p][r]) port_wants[port_req[p][r].addr.bank] = 1'b1;
        if (port_valid[p][r] && port_req[p][r].urgent)
          urgent_wants[port_req[p][r].addr.bank] = 1'b1;
        if (rd_gnt[p][r]) begin
          int b;
          if (!port_valid[p][r]) fail($sformatf("rd_gnt[%0d][%0d] without a request", p, r));
          if (port_got[p]) fail($sformatf("port %0d granted twice", p));
          b = int'(port_req[p][r].addr.bank);
          if (bank_owner[b] != -1) fail($sformatf("bank %0d granted twice", b));
          port_got[p]        = 1'b1;
          bank_owner[b]      = p;
          bank_urgent[b]     = port_req[p][r].urgent;
          bank_rank[b]       = rank_of(port_req[p][r]);
          granted_port[p][r] = 1'b1;
        end
      end
    end

    // Walker grants
    for (int b = 0; b < Banks; b++) begin
      granted_walker[b] = 1'b0;
      if (wk_gnt[b] === 1'bx || wk_gnt[b] === 1'bz) fail($sformatf("wk_gnt[%0d] unknown", b));
      if (wk_gnt[b]) begin
        if (!walker_valid[b]) fail($sformatf("wk_gnt[%0d] without a request", b));
        if (bank_owner[b] != -1) fail($sformatf("bank %0d granted to a port and the walker", b));
        bank_owner[b]     = Ports + b;
        bank_walker[b]    = 1'b1;
        granted_walker[b] = 1'b1;
      end
    end

    // Urgent ports that got nothing must not lose their bank to a lesser request
    for (int p = 0; p < Ports; p++) begin
      if (port_got[p]) continue;
      for (int r = 0; r < 2; r++) begin
        int b;
        if (!port_valid[p][r] || !port_req[p][r].urgent) continue;
        b = int'(port_req[p][r].addr.bank);
        if (bank_owner[b] != -1) urgent_contests++;
        if (bank_walker[b] && walker_age[b] >= WalkerDeadline) continue;
        if (bank_owner[b] != -1 && (bank_walker[b] || !bank_urgent[b])) begin
          fail($sformatf("urgent port %0d lost bank %0d to a non-urgent request", p, b));
        end
        if (bank_owner[b] != -1 && !bank_walker[b] && bank_rank[b] != rank_of(port_req[p][r])) begin
          held_contests++;
          if (port_req[p][r].start || bank_rank[b] == HeldLevels) start_contests++;
        end
        if (bank_owner[b] != -1 && !bank_walker[b] && bank_rank[b] > rank_of(port_req[p][r])) begin
          fail($sformatf(
               "urgent port %0d at level %0d lost bank %0d to level %0d",
               p,
               rank_of(port_req[p][r]),
               b,
               bank_rank[b]
               ));
        end
      end
    end

    // A port keeps its request at the higher level, so the other one is
    // granted only when its rival at the bank of the higher one is another
    // port at that level or above, or the due walker
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        int b;
        bit rival;
        if (!granted_port[p][r] || !port_valid[p][1-r]) continue;
        if (rank_of(port_req[p][1-r]) >= rank_of(port_req[p][r])) continue;
        b     = int'(port_req[p][1-r].addr.bank);
        rival = bank_walker[b] && walker_age[b] >= WalkerDeadline;
        for (int q = 0; q < Ports; q++) begin
          for (int s = 0; s < 2; s++) begin
            if (q != p && port_valid[q][s] && int'(port_req[q][s].addr.bank) == b &&
                rank_of(port_req[q][s]) <= rank_of(port_req[p][1-r])) begin
              rival = 1'b1;
            end
          end
        end
        if (!rival) begin
          fail($sformatf(
               "port %0d granted request %0d at level %0d over its request %0d at level %0d on bank %0d",
               p,
               r,
               rank_of(port_req[p][r]),
               1 - r,
               rank_of(port_req[p][1-r]),
               b
               ));
        end
      end
    end

    // Walker rules
    for (int b = 0; b < Banks; b++) begin
      if (!walker_valid[b]) continue;
      if (trace) begin
        $display("cycle %0d walker bank %0d age %0d owner %0d urgent %0b wanted %0b %0b", cycle, b,
                 walker_age[b], bank_owner[b], bank_urgent[b], port_wants[b], urgent_wants[b]);
      end
      if (!port_wants[b] && !bank_walker[b]) begin
        fail($sformatf("walker not granted bank %0d that no port wants", b));
      end
      if (walker_age[b] >= WalkerAge) begin
        // An urgent request served on its other bank may leave this one idle
        if ((bank_owner[b] == -1 && !urgent_wants[b]) ||
            (bank_owner[b] != -1 && !bank_walker[b] && !bank_urgent[b])) begin
          fail($sformatf(
               "walker waited %0d cycles and lost bank %0d to %s",
               walker_age[b],
               b,
               (bank_owner[b] == -1) ? "no one" : $sformatf(
                   "port %0d", bank_owner[b]
               )
               ));
        end
        if (granted_walker[b] && port_wants[b]) aged_walker_wins++;
      end
      if (walker_age[b] >= WalkerDeadline) begin
        if (!granted_walker[b]) begin
          fail($sformatf("walker waited %0d cycles and was not granted bank %0d", walker_age[b], b
               ));
        end
        if (urgent_wants[b]) due_walker_wins++;
      end
    end

    // Expected bank reads for the next cycle
    for (int b = 0; b < Banks; b++) begin
      expect_valid[b] = (bank_owner[b] != -1);
      expect_rd[b]    = '0;
      if (bank_owner[b] == -1) continue;
      total_grants++;
      if (bank_owner[b] >= Ports) begin
        rd_req_t request;
        request = walker_req[b];
        walker_grants++;
        expect_rd[b].walker = 1'b1;
        expect_rd[b].port   = '0;
        expect_rd[b].tag    = request.tag;
        expect_rd[b].row    = request.addr.row;
        expect_rd[b].free   = request.free;
        expect_rd[b].src    = request.src;
        expect_rd[b].pg     = request.pg;
        expect_rd[b].tc     = request.tc;
      end else begin
        int p;
        rd_req_t request;
        p                   = bank_owner[b];
        request             = granted_port[p][0] ? port_req[p][0] : port_req[p][1];
        expect_rd[b].walker = 1'b0;
        expect_rd[b].port   = PortW'(p);
        expect_rd[b].tag    = request.tag;
        expect_rd[b].row    = request.addr.row;
        expect_rd[b].free   = request.free;
        expect_rd[b].src    = request.src;
        expect_rd[b].pg     = request.pg;
        expect_rd[b].tc     = request.tc;
      end
      expect_rd[b].valid = 1'b1;
    end

    // Both requests of a port on one bank at one level: the bank serves the
    // one whose turn it is
    for (int p = 0; p < Ports; p++) begin
      if (port_valid[p][0] && port_valid[p][1] &&
          port_req[p][0].addr.bank == port_req[p][1].addr.bank &&
          rank_of(port_req[p][0]) == rank_of(port_req[p][1]) && port_got[p]) begin
        turn_contests++;
        if (!granted_port[p][int'(second_turn[p])]) begin
          fail($sformatf("port %0d served request %0d out of turn", p, int'(!second_turn[p])));
        end
      end
    end

    // Waiting time per request while no port request is urgent
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        bit calm;
        calm = 1'b1;
        for (int q = 0; q < Ports; q++) begin
          for (int s = 0; s < 2; s++) begin
            if (port_valid[q][s] && port_req[q][s].urgent) calm = 1'b0;
          end
        end
        if (port_valid[p][r] && !granted_port[p][r] && calm) begin
          request_wait[p][r]++;
          if (request_wait[p][r] > RequestWaitLimit) begin
            fail($sformatf(
                 "port %0d request %0d waited more than %0d cycles", p, r, RequestWaitLimit));
          end
        end else begin
          request_wait[p][r] = 0;
        end
      end
    end

    // Waiting time per request while it stays urgent, no frame-urgent request
    // of its bank ranks above it and the other request of its port does not
    // either, whatever the others do
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        bit outranked;
        outranked = port_valid[p][1-r] && rank_of(port_req[p][1-r]) < rank_of(port_req[p][r]);
        for (int q = 0; q < Ports; q++) begin
          for (int s = 0; s < 2; s++) begin
            if (port_valid[q][s] && port_req[q][s].urgent && !port_req[q][s].start &&
                port_req[q][s].addr.bank == port_req[p][r].addr.bank &&
                rank_of(port_req[q][s]) < rank_of(port_req[p][r])) begin
              outranked = 1'b1;
            end
          end
        end
        if (port_valid[p][r] && port_req[p][r].urgent && !granted_port[p][r] && !outranked) begin
          urgent_wait[p][r]++;
          if (urgent_wait[p][r] > longest_urgent_wait) longest_urgent_wait = urgent_wait[p][r];
          if (urgent_wait[p][r] > UrgentWaitLimit) begin
            fail($sformatf(
                 "port %0d urgent request %0d waited more than %0d cycles", p, r, UrgentWaitLimit));
          end
        end else begin
          urgent_wait[p][r] = 0;
        end
      end
    end

    // Next turns
    for (int p = 0; p < Ports; p++) begin
      second_turn[p] = port_valid[p][1] && !granted_port[p][1] &&
                       (second_turn[p] || granted_port[p][0]);
    end

    // Waiting time per port
    for (int p = 0; p < Ports; p++) begin
      if ((port_valid[p][0] || port_valid[p][1]) && !port_got[p]) begin
        port_wait[p]++;
        if (check_port_wait && port_wait[p] > PortWaitLimit) begin
          fail($sformatf("port %0d waited more than %0d cycles", p, PortWaitLimit));
        end
      end else begin
        port_wait[p] = 0;
      end
    end
  endtask

  // Inputs change just after the falling edge, once the test thread has set
  // up the cycle, and outputs are sampled just before the rising edge, where
  // same-cycle grants have settled.
  always begin
    @(negedge clk);
    #1;
    drive_inputs();
    #3;
    if (in_reset) begin
      for (int b = 0; b < Banks; b++) begin
        if (bank_rd[b].valid !== 1'b0 || release_cell[b].valid !== 1'b0) begin
          fail($sformatf("bank %0d read valid in reset", b));
        end
        expect_valid[b] = 1'b0;
      end
      for (int p = 0; p < Ports; p++) begin
        for (int r = 0; r < 2; r++) begin
          granted_port[p][r] = 1'b0;
          request_wait[p][r] = 0;
          urgent_wait[p][r]  = 0;
        end
        port_wait[p]   = 0;
        second_turn[p] = 1'b0;
      end
      for (int b = 0; b < Banks; b++) granted_walker[b] = 1'b0;
    end else begin
      check_bank_reads();
      check_grants();
    end
    cycle++;
    if (cycle > cycle_limit) fail("watchdog expired");

    // Granted requests leave, the rest age
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        if (granted_port[p][r]) port_valid[p][r] = 1'b0;
      end
    end
    for (int b = 0; b < Banks; b++) begin
      if (granted_walker[b]) begin
        walker_valid[b] = 1'b0;
        walker_age[b]   = 0;
      end else if (walker_valid[b]) begin
        walker_age[b]++;
      end
    end
  end

  task automatic step();
    @(negedge clk);
  endtask

  task automatic clear_ports();
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        port_valid[p][r] = 1'b0;
        port_req[p][r]   = '0;
      end
      port_wait[p] = 0;
    end
  endtask

  task automatic clear_requests();
    clear_ports();
    for (int b = 0; b < Banks; b++) begin
      walker_valid[b] = 1'b0;
      walker_req[b]   = '0;
      walker_age[b]   = 0;
    end
  endtask

  task automatic apply_reset(input int unsigned cycles);
    clear_requests();
    rst_n    = 1'b0;
    in_reset = 1'b1;
    repeat (cycles) step();
    rst_n = 1'b1;

    // The unit may hold its own reset stage, so idle two more cycles
    repeat (2) step();
    in_reset = 1'b0;
    for (int b = 0; b < Banks; b++) expect_valid[b] = 1'b0;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) step();
  endtask

  // ---------------------------------------------------------------------------
  // Request policies
  // ---------------------------------------------------------------------------

  // A new walker read of the bank, not yet aged
  task automatic post_walker(input int bank);
    walker_valid[bank] = 1'b1;
    walker_req[bank]   = walker_request(bank);
    walker_age[bank]   = 0;
  endtask

  // Random traffic: each free request slot is refilled with some probability.
  // An urgent request is a Start one with probability start_pct, at held 3.
  // With split ranks one request of a port reads the frame being sent, urgent
  // at any held level with start clear, and the other a packet not started,
  // Start or plain, as the egress ranks them.
  task automatic refill_random(input int unsigned load_pct, input int unsigned urgent_pct,
                               input int unsigned walker_pct, input int unsigned bank_span,
                               input bit vary_held = 1'b0, input bit split_rank = 1'b0,
                               input int unsigned start_pct = 0);
    for (int p = 0; p < Ports; p++) begin
      bit                urgent      [2];
      bit                start       [2];
      logic [HELD_W-1:0] held        [2];
      int                frame_read;
      urgent[0]  = ($urandom_range(99) < urgent_pct);
      start[0]   = urgent[0] && ($urandom_range(99) < start_pct);
      held[0]    = start[0] ? '1 : vary_held ? HELD_W'($urandom) : '0;
      urgent[1]  = urgent[0];
      start[1]   = start[0];
      held[1]    = held[0];
      frame_read = $urandom_range(1);
      if (split_rank) begin
        urgent[frame_read]   = 1'b1;
        start[frame_read]    = 1'b0;
        held[frame_read]     = vary_held ? HELD_W'($urandom) : '0;
        urgent[1-frame_read] = ($urandom_range(99) < urgent_pct);
        start[1-frame_read]  = urgent[1-frame_read];
        held[1-frame_read]   = '1;
      end
      for (int r = 0; r < 2; r++) begin
        if (port_valid[p][r]) begin
          port_req[p][r].urgent = urgent[r];
          port_req[p][r].start  = start[r];
          port_req[p][r].held   = held[r];
        end else if ($urandom_range(99) < load_pct) begin
          port_valid[p][r]     = 1'b1;
          port_req[p][r]       = random_req(urgent[r], $urandom_range(bank_span - 1));
          port_req[p][r].start = start[r];
          port_req[p][r].held  = held[r];
        end
      end
    end
    for (int b = 0; b < Banks; b++) begin
      if (!walker_valid[b] && $urandom_range(99) < walker_pct) begin
        post_walker(b);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Every port alone on every bank, both request slots
  task automatic test_basic();
    for (int p = 0; p < Ports; p++) begin
      for (int b = 0; b < Banks; b++) begin
        int r;
        r = (p + b) % 2;
        port_valid[p][r] = 1'b1;
        port_req[p][r] = random_req(1'($urandom), b);
        step();
        if (!granted_port[p][r])
          fail($sformatf("lone request of port %0d bank %0d not granted", p, b));
      end
    end
    idle(2);
    if (total_grants != Ports * Banks) fail("grant count differs from requests");
  endtask

  // Request 0 goes before request 1 when nothing else competes
  task automatic test_request_order();
    for (int trial = 0; trial < 64; trial++) begin
      int p;
      int bank0;
      int bank1;
      bit urgent;
      p                = $urandom_range(Ports - 1);
      bank0            = $urandom_range(Banks - 1);
      bank1            = (bank0 + 1 + $urandom_range(Banks - 2)) % Banks;
      urgent           = 1'($urandom);
      port_valid[p][0] = 1'b1;
      port_valid[p][1] = 1'b1;
      port_req[p][0]   = random_req(urgent, bank0);
      port_req[p][1]   = random_req(urgent, bank1);
      step();
      if (!granted_port[p][0]) fail($sformatf("port %0d request 0 not granted first", p));
      step();
      if (!granted_port[p][1]) fail($sformatf("port %0d request 1 not granted after request 0", p));
      idle(1);
    end
  endtask

  // All ports on one bank: one grant per cycle, each port once
  task automatic test_bank_conflict();
    for (int round = 0; round < 8; round++) begin
      int bank;
      int served;
      bank = $urandom_range(Banks - 1);
      for (int p = 0; p < Ports; p++) begin
        port_valid[p][0] = 1'b1;
        port_req[p][0]   = random_req(1'b0, bank);
      end
      served = 0;
      for (int c = 0; c < Ports; c++) begin
        int grants;
        step();
        grants = 0;
        for (int p = 0; p < Ports; p++) grants += int'(granted_port[p][0]);
        if (grants != 1)
          fail($sformatf("bank %0d gave %0d grants with %0d waiting", bank, grants, Ports - served
               ));
        served += grants;
      end
      for (int p = 0; p < Ports; p++) begin
        if (port_valid[p][0]) fail($sformatf("port %0d not served in %0d cycles", p, Ports));
      end
      idle(1);
    end
  endtask

  // Urgent requests against a crowd of non-urgent ones on the same banks
  task automatic test_urgent();
    check_port_wait = 1'b0;
    for (int c = 0; c < 2000; c++) begin
      for (int p = 0; p < Ports; p++) begin
        for (int r = 0; r < 2; r++) begin
          if (!port_valid[p][r] && $urandom_range(99) < 70) begin
            port_valid[p][r] = 1'b1;
            port_req[p][r]   = random_req(1'b0, $urandom_range(3));
          end
        end
      end
      // A waiting request is held and only turns urgent, as at the egress
      if ($urandom_range(99) < 30) begin
        int p;
        p = $urandom_range(Ports - 1);
        for (int r = 0; r < 2; r++) begin
          if (port_valid[p][r]) begin
            port_req[p][r].urgent = 1'b1;
          end else begin
            port_valid[p][r] = 1'b1;
            port_req[p][r]   = random_req(1'b1, $urandom_range(3));
          end
        end
      end
      step();
    end
    if (urgent_contests == 0) fail("no urgent request met contention");
  endtask

  // Walker alone on banks no port wants
  task automatic test_walker_idle();
    for (int c = 0; c < 500; c++) begin
      for (int p = 0; p < Ports; p++) begin
        if (!port_valid[p][0] && $urandom_range(99) < 60) begin
          port_valid[p][0] = 1'b1;
          port_req[p][0]   = random_req(1'($urandom), $urandom_range(Banks / 2 - 1));
        end
      end
      for (int b = Banks / 2; b < Banks; b++) begin
        if (!walker_valid[b] && $urandom_range(99) < 70) begin
          walker_valid[b] = 1'b1;
          walker_req[b]   = walker_request(b);
        end
      end
      step();
    end
    if (walker_grants == 0) fail("walker never granted");
  endtask

  // Four deadlines of a walker on one bank that every port keeps asking for
  // with urgent reads, Start ones when start_reads is set. The walker must win
  // exactly at its deadline. Beside Start reads each port also holds a plain
  // read of the bank, which must never be served.
  task automatic due_walker_rounds(input bit start_reads, input string rivals);
    int bank;
    int waited;
    bank = $urandom_range(Banks - 1);
    post_walker(bank);
    waited = 0;
    for (int c = 0; c < 4 * (WalkerDeadline + 1); c++) begin
      for (int p = 0; p < Ports; p++) begin
        if (!port_valid[p][0]) begin
          port_valid[p][0] = 1'b1;
          port_req[p][0]   = start_reads ? start_req(bank) : random_req(1'b1, bank);
        end
        if (start_reads && !port_valid[p][1]) begin
          port_valid[p][1] = 1'b1;
          port_req[p][1]   = random_req(1'b0, bank);
        end
      end
      step();
      for (int p = 0; p < Ports; p++) begin
        if (granted_port[p][1]) begin
          fail($sformatf("plain request of port %0d served beside %s", p, rivals));
        end
      end
      if (granted_walker[bank]) begin
        if (waited != WalkerDeadline) begin
          fail($sformatf("walker granted after %0d cycles beside %s", waited, rivals));
        end
        post_walker(bank);
        waited = 0;
      end else begin
        waited++;
      end
    end
    if (due_walker_wins != 4)
      fail($sformatf("%0d due walker grants beside %s in 4 deadlines", due_walker_wins, rivals));
    clear_requests();
    idle(2);
  endtask

  // Walker behind a bank that non-urgent ports keep busy
  task automatic test_walker_age();
    for (int round = 0; round < 10; round++) begin
      int bank;
      int waited;
      bank = $urandom_range(Banks - 1);
      post_walker(bank);
      waited = 0;
      while (walker_valid[bank]) begin
        for (int p = 0; p < Ports; p++) begin
          if (!port_valid[p][0]) begin
            port_valid[p][0] = 1'b1;
            port_req[p][0]   = random_req(1'b0, bank);
          end
        end
        step();
        if (walker_valid[bank]) waited++;
        if (waited > WalkerAge)
          fail($sformatf("walker waited %0d cycles on bank %0d", waited, bank));
      end
      clear_requests();
      idle(2);
    end
    if (aged_walker_wins == 0) fail("walker never had to win by age");

    // Urgent ports keep the bank from an aged walker until it is due
    due_walker_rounds(1'b0, "urgent ports");
  endtask

  // Heavy contention at one urgency level, every port served within the bound
  task automatic test_fairness();
    check_port_wait = 1'b1;
    for (int c = 0; c < 4000; c++) begin
      refill_random(90, (c < 2000) ? 0 : 100, 0, 3);
      step();
    end
    $display("longest urgent wait %0d cycles, bound %0d", longest_urgent_wait, UrgentWaitLimit);
    if (longest_urgent_wait < Ports) fail("urgent requests never crowded a bank");
  endtask

  // Request 0 of port 0 is granted as soon as it is presented, on another bank
  // or on the bank of request 1, while the other ports crowd that bank.
  // Request 1 must still be served within the bound.
  task automatic test_second_wait();
    int unsigned second_grants;
    check_port_wait = 1'b0;
    second_grants   = 0;
    for (int round = 0; round < 40; round++) begin
      int crowded;
      int other;
      crowded = $urandom_range(Banks - 1);
      other = (round % 2 == 0) ? (crowded + 1 + $urandom_range(Banks - 2)) % Banks : crowded;
      port_valid[0][1] = 1'b1;
      port_req[0][1] = random_req(1'b0, crowded);
      while (port_valid[0][1]) begin
        if (!port_valid[0][0]) begin
          port_valid[0][0] = 1'b1;
          port_req[0][0]   = random_req(1'b0, other);
        end
        for (int p = 1; p < Ports; p++) begin
          if (!port_valid[p][0]) begin
            port_valid[p][0] = 1'b1;
            port_req[p][0]   = random_req(1'b0, crowded);
          end
        end
        step();
        if (granted_port[0][1]) second_grants++;
      end
      clear_requests();
      idle(2);
    end
    if (second_grants != 40) fail("request 1 of port 0 not served in every round");
    if (turn_contests == 0) fail("no bank held both requests of a port");
  endtask

  // The two requests of a port on different banks at different levels, each
  // picked by its bank. The urgent one goes first, also when the plain one has
  // the turn, and the plain one keeps its turn. Plain requests of the other
  // ports crowd the bank of the urgent one.
  task automatic test_urgent_turn();
    int urgent_bank;
    check_port_wait = 1'b0;
    for (int round = 0; round < 64; round++) begin
      int          p;
      int          bank0;
      int          bank1;
      int unsigned start;
      bit          turn_case;
      int          urgent_slot;
      p           = $urandom_range(Ports - 1);
      bank0       = $urandom_range(Banks - 1);
      bank1       = (bank0 + 1 + $urandom_range(Banks - 2)) % Banks;
      turn_case   = (round % 2 == 0);
      urgent_slot = turn_case ? 0 : 1;

      // Give request 1 the turn by granting a lone request 0 first
      if (turn_case) begin
        port_valid[p][0] = 1'b1;
        port_valid[p][1] = 1'b1;
        port_req[p][0]   = random_req(1'b0, bank0);
        port_req[p][1]   = random_req(1'b0, bank1);
        step();
        if (!granted_port[p][0] || !second_turn[p])
          fail($sformatf("port %0d request 1 did not get the turn", p));
      end

      // Urgent request on one bank, plain request on the other
      port_valid[p][0] = 1'b1;
      port_valid[p][1] = 1'b1;
      port_req[p][0] = random_req(turn_case, bank0);
      port_req[p][1] = random_req(!turn_case, bank1);
      urgent_bank = turn_case ? bank0 : bank1;
      for (int q = 0; q < Ports; q++) begin
        if (q == p) continue;
        port_valid[q][0] = 1'b1;
        port_req[q][0]   = random_req(1'b0, urgent_bank);
      end
      step();
      if (!granted_port[p][urgent_slot]) begin
        fail($sformatf(
             "port %0d urgent request %0d not granted (%s)",
             p,
             urgent_slot,
             turn_case ? "plain request 1 has the turn" : "no turn"
             ));
      end
      if (turn_case && !second_turn[p]) fail($sformatf("port %0d request 1 lost its turn", p));

      // The plain request is served within the calm bound
      start = cycle;
      while (port_valid[p][0] || port_valid[p][1]) begin
        step();
        if (cycle - start > RequestWaitLimit)
          fail($sformatf("port %0d plain request not served after the urgent one", p));
      end
      clear_requests();
      idle(2);
    end
  endtask

  // Urgent ports crowd one bank, each holding 0 to 3 cells, as at the egress
  // both requests of a port at one count. A port that drops to fewer cells
  // than the crowd is served next, and the crowd keeps its round robin.
  task automatic test_held_order();
    int unsigned jumps;
    check_port_wait = 1'b0;
    jumps           = 0;
    for (int round = 0; round < 200; round++) begin
      int                bank;
      int                needy;
      logic [HELD_W-1:0] crowd_held;
      bank       = $urandom_range(Banks - 1);
      needy      = $urandom_range(Ports - 1);
      crowd_held = HELD_W'($urandom_range(1, 2 ** HELD_W - 1));
      for (int c = 0; c < 3 * Ports; c++) begin
        for (int p = 0; p < Ports; p++) begin
          if (p == needy) continue;
          for (int r = 0; r < 2; r++) begin
            if (!port_valid[p][r] && $urandom_range(99) < 60) begin
              port_valid[p][r]    = 1'b1;
              port_req[p][r]      = random_req(1'b1, bank);
              port_req[p][r].held = crowd_held;
            end
          end
        end
        step();
      end

      // The needy port turns up holding fewer cells than the crowd
      port_valid[needy][0]    = 1'b1;
      port_req[needy][0]      = random_req(1'b1, bank);
      port_req[needy][0].held = HELD_W'($urandom_range(0, int'(crowd_held) - 1));
      step();
      if (!granted_port[needy][0]) begin
        fail($sformatf(
             "port %0d holding %0d cells not served ahead of a crowd holding %0d",
             needy,
             port_req[needy][0].held,
             crowd_held
             ));
      end
      jumps++;
      clear_requests();
      idle(2);
    end

    // Random counts on few banks, checked by the rules of every cycle
    for (int c = 0; c < 10000; c++) begin
      refill_random(80, 90, 20, 2, 1'b1);
      step();
    end
    if (held_contests == 0 || jumps != 200) fail("no urgent request met one holding other counts");
  endtask

  // Start requests rank below frame-urgent ones and above plain requests and
  // the aged walker, and share their bank round robin
  task automatic test_start_level();
    check_port_wait = 1'b0;

    // Start requests of most ports and plain requests of the others on one
    // bank, with one frame-urgent request at any held level
    for (int round = 0; round < 64; round++) begin
      int bank;
      int frame_port;
      int starters;
      int last_grant[Ports];
      bank       = $urandom_range(Banks - 1);
      frame_port = $urandom_range(Ports - 1);
      starters   = 0;
      for (int p = 0; p < Ports; p++) begin
        last_grant[p] = -1;
        if (p == frame_port || $urandom_range(99) < 75) begin
          port_valid[p][0] = 1'b1;
          port_req[p][0]   = start_req(bank);
          starters++;
        end
        port_valid[p][1] = 1'b1;
        port_req[p][1]   = random_req(p == frame_port, bank);
        port_req[p][1].held = HELD_W'($urandom);
      end
      step();
      if (!granted_port[frame_port][1]) begin
        fail($sformatf("frame-urgent request of port %0d at held %0d not served ahead of Start",
                       frame_port, port_req[frame_port][1].held));
      end

      // Start requests come back as soon as they are granted, so each port
      // is served once in every round of the Start ports
      for (int c = 0; c < 4 * starters; c++) begin
        int grants;
        step();
        grants = 0;
        for (int p = 0; p < Ports; p++) begin
          if (granted_port[p][1]) begin
            fail($sformatf("plain request of port %0d served beside Start requests", p));
          end
          if (!granted_port[p][0]) continue;
          grants++;
          if (last_grant[p] != -1 && c - last_grant[p] != starters) begin
            fail($sformatf("Start request of port %0d served %0d cycles after its last, %0d ports",
                           p, c - last_grant[p], starters));
          end
          last_grant[p]    = c;
          port_valid[p][0] = 1'b1;
          port_req[p][0]   = start_req(bank);
        end
        if (grants != 1) fail($sformatf("%0d Start grants in one cycle on bank %0d", grants, bank));
      end
      for (int p = 0; p < Ports; p++) begin
        if (port_valid[p][0] && last_grant[p] == -1) begin
          fail($sformatf("Start request of port %0d never served", p));
        end
      end

      // Plain requests follow once the Start requests are gone
      for (int p = 0; p < Ports; p++) port_valid[p][0] = 1'b0;
      for (int c = 0; c < Ports + 2; c++) step();
      for (int p = 0; p < Ports; p++) begin
        if (port_valid[p][1]) fail($sformatf("plain request of port %0d not served after Start", p));
      end
      clear_requests();
      idle(2);
    end

    // Start requests keep their bank from an aged walker until it is due
    due_walker_rounds(1'b1, "Start requests");

    // Frame reads and Start reads of split ports on few banks, checked by the
    // rules of every cycle
    for (int c = 0; c < 4000; c++) begin
      refill_random(80, 60, 20, 3, 1'b1, c >= 2000, 40);
      step();
    end
    if (start_contests == 0) fail("no Start request met a request at another level");
  endtask

  // The two requests of a port on two banks, each alone on its bank, so both
  // banks pick the port in one cycle. At different urgent levels the port
  // keeps the higher one whichever request has the turn, and at one level
  // the one with the turn. The other bank stays idle for the cycle.
  task automatic test_port_levels();
    int unsigned split_levels;
    check_port_wait = 1'b0;
    split_levels    = 0;
    for (int round = 0; round < 256; round++) begin
      int p;
      int bank[2];
      int level[2];
      bit turn;
      int keep;
      p       = $urandom_range(Ports - 1);
      bank[0] = $urandom_range(Banks - 1);
      bank[1] = (bank[0] + 1 + $urandom_range(Banks - 2)) % Banks;
      turn    = round[0];

      // Levels 0 to 3 are frame-urgent at that held, level 4 is Start
      level[0] = $urandom_range(HeldLevels);
      level[1] = (round % 4 == 3) ? level[0] : $urandom_range(HeldLevels);
      if (round % 8 == 1) begin
        // Request 0 reads the next packet at held 3, request 1 the frame
        // being sent at held 1, and request 0 goes first
        level[0] = HeldLevels;
        level[1] = 1;
      end

      // Request 1 gets the turn when a lone request 0 is granted before it
      if (turn) begin
        port_valid[p][0] = 1'b1;
        port_valid[p][1] = 1'b1;
        port_req[p][0]   = random_req(1'b0, bank[0]);
        port_req[p][1]   = random_req(1'b0, bank[1]);
        step();
        if (!granted_port[p][0] || !second_turn[p])
          fail($sformatf("port %0d request 1 did not get the turn", p));
      end

      // A waiting request takes its new level in place, as at the egress
      for (int r = 0; r < 2; r++) begin
        if (!port_valid[p][r]) begin
          port_valid[p][r] = 1'b1;
          port_req[p][r]   = random_req(1'b1, bank[r]);
        end
        port_req[p][r].urgent = 1'b1;
        port_req[p][r].start  = (level[r] == HeldLevels);
        port_req[p][r].held   = (level[r] == HeldLevels) ? '1 : HELD_W'(level[r]);
      end
      if (level[0] != level[1]) begin
        keep = (level[1] < level[0]) ? 1 : 0;
        split_levels++;
      end else begin
        keep = int'(turn);
      end
      step();
      if (!granted_port[p][keep] || granted_port[p][1-keep]) begin
        fail($sformatf(
             "port %0d kept request %0d at level %0d over request %0d at level %0d (turn %0b)",
             p,
             1 - keep,
             level[1-keep],
             keep,
             level[keep],
             turn
             ));
      end

      // The other request is alone on its bank in the next cycle
      step();
      if (!granted_port[p][1-keep])
        fail($sformatf("port %0d request %0d not served after the conflict", p, 1 - keep));
      clear_requests();
      idle(2);
    end
    if (split_levels < 64) fail("too few conflicts at different levels");
  endtask

  task automatic test_random();
    check_port_wait = 1'b0;
    for (int c = 0; c < 20000; c++) begin
      refill_random($urandom_range(20, 90), $urandom_range(0, 40), 30, Banks, 1'b1, c >= 10000, 30);
      step();
    end
    if (walker_grants == 0 || total_grants < 20000) fail("random traffic too thin");
  endtask

  task automatic test_reset();
    check_port_wait = 1'b0;
    for (int round = 0; round < 4; round++) begin
      for (int c = 0; c < 500 + $urandom_range(200); c++) begin
        refill_random(70, 20, 30, Banks, 1'b1);
        step();
      end
      apply_reset(1 + $urandom_range(4));
      for (int c = 0; c < 300; c++) begin
        refill_random(70, 20, 30, Banks);
        step();
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  task automatic run_one(input string name);
    test_name           = name;
    cycle               = 0;
    cycle_limit         = 100000;
    total_grants        = 0;
    walker_grants       = 0;
    aged_walker_wins    = 0;
    due_walker_wins     = 0;
    urgent_contests     = 0;
    held_contests       = 0;
    start_contests      = 0;
    longest_urgent_wait = 0;
    turn_contests       = 0;
    check_port_wait     = 1'b0;
    apply_reset(4);
    case (name)
      "basic":         test_basic();
      "request_order": test_request_order();
      "bank_conflict": test_bank_conflict();
      "urgent":        test_urgent();
      "walker_idle":   test_walker_idle();
      "walker_age":    test_walker_age();
      "fairness":      test_fairness();
      "second_wait":   test_second_wait();
      "urgent_turn":   test_urgent_turn();
      "held_order":    test_held_order();
      "start_level":   test_start_level();
      "port_levels":   test_port_levels();
      "random":        test_random();
      "reset":         test_reset();
      default:         fail("unknown test");
    endcase

    // The walker holds a request until it is granted, so the ports leave
    // first and every waiting walker request gets its idle bank
    clear_ports();
    idle(2);
    clear_requests();
    idle(3);
    $display("TEST %s PASS", name);
  endtask

  initial begin
    string names[$];
    string name;
    names = '{
        "basic",
        "request_order",
        "bank_conflict",
        "urgent",
        "walker_idle",
        "walker_age",
        "fairness",
        "second_wait",
        "urgent_turn",
        "held_order",
        "start_level",
        "port_levels",
        "random",
        "reset"
    };
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", name)) name = "all";
    trace = $test$plusargs("trace");
    rst_n    = 1'b0;
    in_reset = 1'b1;
    clear_requests();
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
