// =============================================================================
// dtm_read_sched.sv : per-bank read arbitration for egress and walker
// =============================================================================

module dtm_read_sched #(
    parameter  dtm_pkg::cfg_t CFG       = dtm_pkg::FULL_CFG,
    parameter  type           rd_req_t  = logic,
    parameter  type           bank_rd_t = logic,
    parameter  type           release_t = logic,
    localparam int unsigned   Ports     = CFG.ports,
    localparam int unsigned   Banks     = CFG.banks
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     rd_req_valid[Ports][2],
    input  rd_req_t  rd_req      [Ports][2],
    output logic     rd_gnt      [Ports][2],
    input  logic     wk_req_valid[Banks],
    input  rd_req_t  wk_req      [Banks],
    output logic     wk_gnt      [Banks],
    output bank_rd_t bank_rd     [Banks],
    output release_t release_cell[Banks]
);

  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned BankW = dtm_pkg::bank_w(CFG);
  localparam int unsigned WalkerPatience = 16;
  localparam int unsigned WalkerDeadline = 32;
  localparam int unsigned AgeW = $clog2(WalkerDeadline + 1);

  // ---------------------------------------------------------------------------
  // Walker ageing
  // ---------------------------------------------------------------------------
  // Both flags are flops, loaded one cycle ahead of the age they mark, so the
  // bank pick only sees a register. walk_old lets the walker ahead of plain
  // requests. walk_due takes the bank from urgent requests too, and is set
  // after WalkerDeadline cycles of waiting.

  logic [AgeW-1:0] walk_age[Banks];
  logic            walk_old[Banks];
  logic            walk_due[Banks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < Banks; b++) begin
        walk_age[b] <= '0;
        walk_old[b] <= 1'b0;
        walk_due[b] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (!wk_req_valid[b] || wk_gnt[b]) begin
          walk_age[b] <= '0;
          walk_old[b] <= 1'b0;
          walk_due[b] <= 1'b0;
        end else begin
          walk_age[b] <= walk_age[b] + 1'b1;
          walk_old[b] <= walk_old[b] || (walk_age[b] == AgeW'(WalkerPatience - 1));
          walk_due[b] <= walk_due[b] || (walk_age[b] == AgeW'(WalkerDeadline - 1));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request turns
  // ---------------------------------------------------------------------------
  // A port whose request 0 is granted while its request 1 waits gives request 1
  // the next turn. Without it request 1 can lose every pick of its bank to a
  // grant of request 0 on another bank, and wait without bound.

  logic second_turn[Ports];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        second_turn[p] <= 1'b0;
      end
    end else begin
      for (int p = 0; p < Ports; p++) begin
        second_turn[p] <= rd_req_valid[p][1] && !rd_gnt[p][1] && (second_turn[p] || rd_gnt[p][0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank pickers
  // ---------------------------------------------------------------------------
  // Levels of a bank, highest first: due walker, urgent at held 0 to 3 with
  // start clear, Start (urgent with start set), aged walker, plain, and the
  // walker on an idle bank. The walker offers at most one request per bank.
  //
  // The grant is on the path from the egress request flops back into the
  // egress, so each bank picks among the 2P requests as one vector. The bank
  // match, with the valid folded in, and the held level come one-hot from
  // the egress flops. The four held levels, the Start level and the plain
  // level are picked side by side, and the highest level asked for is chosen
  // after the picks, which keeps that search off the grant path. The grant of
  // a request is then an OR over banks.
  // Request 0 of a port goes ahead of its request 1 unless request 1 has the
  // turn, in which case request 0 is hidden from a bank that request 1 also
  // asks for at the same level.

  localparam int unsigned Slots = 2 * Ports;
  localparam int unsigned HeldLevels = 2 ** dtm_pkg::HELD_W;

  logic [Slots-1:0] slot_pick  [Banks];
  logic [PortW-1:0] port_idx   [Banks];
  logic             port_valid [Banks];
  logic             port_second[Banks];
  logic             walk_valid [Banks];
  logic             same_held  [Ports];

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      same_held[p] = (rd_req[p][0].held == rd_req[p][1].held);
    end
  end

  // Round-robin pick over ports in the order given by the ports ahead of
  // each one, request 0 of a port before its request 1. The precedence
  // comes from the pointer flop, so only one AND-OR over the ports and the
  // final AND sit on the request path. A port takes part when either of its
  // requests does, and the turn hides request 0 only where request 1 asks,
  // so the port's presence is taken from the requests before the turn.
  function automatic logic [Slots-1:0] rr_pick(logic [Slots-1:0] slots, logic [Slots-1:0] asked,
                                               logic [Ports-1:0] ahead[Ports]);
    logic [Ports-1:0] port_any;
    logic [Slots-1:0] pick;
    for (int p = 0; p < Ports; p++) begin
      port_any[p] = asked[2*p] || asked[2*p+1];
    end
    for (int p = 0; p < Ports; p++) begin
      pick[2*p]   = slots[2*p] && ((port_any & ahead[p]) == '0);
      pick[2*p+1] = slots[2*p+1] && !slots[2*p] && ((port_any & ahead[p]) == '0);
    end
    return pick;
  endfunction

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic [Slots-1:0] slot_hit;
    logic [Slots-1:0] slot_hit_urgent;
    logic [Slots-1:0] slot_hit_frame;
    logic [Slots-1:0] slot_hit_start;
    logic [Slots-1:0] slot_req;
    logic [Slots-1:0] slot_frame;
    logic [Slots-1:0] slot_start;
    logic [Slots-1:0] slot_held       [HeldLevels];
    logic [Slots-1:0] asked_held      [HeldLevels];
    logic [Slots-1:0] pick_held       [HeldLevels];
    logic             level_first     [HeldLevels];
    logic [Slots-1:0] pick_start;
    logic [Slots-1:0] pick_urgent;
    logic [Slots-1:0] pick_plain;
    logic [Ports-1:0] ports_ahead     [     Ports];
    logic [PortW-1:0] next_port;
    logic             any_urgent;
    logic             any_frame;
    logic             any_port;
    logic             walk_first;

    // Requests for this bank, slot 2p + r. The bank one-hot of a request is
    // zero while it is not valid. A due walker hides every port request at
    // the bank match.
    always_comb begin
      for (int p = 0; p < Ports; p++) begin
        for (int r = 0; r < 2; r++) begin
          slot_hit[2*p+r]        = rd_req[p][r].bank_onehot[b] && !walk_due[b];
          slot_hit_urgent[2*p+r] = slot_hit[2*p+r] && rd_req[p][r].urgent;
          slot_hit_frame[2*p+r]  = slot_hit_urgent[2*p+r] && !rd_req[p][r].start;
          slot_hit_start[2*p+r]  = slot_hit_urgent[2*p+r] && rd_req[p][r].start;
        end
      end
    end

    // Turn order within a port
    always_comb begin
      for (int p = 0; p < Ports; p++) begin
        slot_req[2*p] = slot_hit[2*p] && !(second_turn[p] && slot_hit[2*p+1]);
        slot_req[2*p+1] = slot_hit[2*p+1];
        slot_frame[2*p]   = slot_hit_frame[2*p] &&
                            !(second_turn[p] && slot_hit_frame[2*p+1] && same_held[p]);
        slot_frame[2*p+1] = slot_hit_frame[2*p+1];
        slot_start[2*p]   = slot_hit_start[2*p] && !(second_turn[p] && slot_hit_start[2*p+1]);
        slot_start[2*p+1] = slot_hit_start[2*p+1];
      end
    end

    // Frame-urgent requests by held level
    always_comb begin
      for (int level = 0; level < HeldLevels; level++) begin
        for (int slot = 0; slot < Slots; slot++) begin
          slot_held[level][slot]  = slot_frame[slot] && rd_req[slot/2][slot%2].held_onehot[level];
          asked_held[level][slot] = slot_hit_frame[slot] &&
                                    rd_req[slot/2][slot%2].held_onehot[level];
        end
      end
    end

    // Priority level
    assign any_urgent = |slot_hit_urgent;
    assign any_frame  = |slot_hit_frame;
    assign any_port   = |slot_hit;
    assign walk_first = !any_urgent && wk_req_valid[b] && walk_old[b];

    // Ports ahead of each port, from next_port round to next_port - 1
    always_comb begin
      for (int p = 0; p < Ports; p++) begin
        for (int q = 0; q < Ports; q++) begin
          ports_ahead[p][q] = ((PortW'(q) >= next_port) == (PortW'(p) >= next_port)) ? (q < p) :
                              (PortW'(q) >= next_port);
        end
      end
    end

    for (genvar level = 0; level < HeldLevels; level++) begin : g_level
      assign pick_held[level] = rr_pick(slot_held[level], asked_held[level], ports_ahead);
    end

    assign pick_start = rr_pick(slot_start, slot_hit_start, ports_ahead);

    // Highest level chosen after the picks. A held level is taken when no
    // lower one is asked for, Start when no held level is, and the plain
    // pick only when no urgent request is.
    always_comb begin
      level_first[0] = 1'b1;
      for (int level = 1; level < HeldLevels; level++) begin
        level_first[level] = level_first[level-1] && (asked_held[level-1] == '0);
      end
      pick_urgent = any_frame ? '0 : pick_start;
      for (int level = 0; level < HeldLevels; level++) begin
        pick_urgent |= level_first[level] ? pick_held[level] : '0;
      end
    end

    assign pick_plain = rr_pick(slot_req, slot_hit, ports_ahead);

    assign port_valid[b] = any_port && !walk_first;
    assign slot_pick[b] = pick_urgent | ((any_urgent || walk_first) ? '0 : pick_plain);

    always_comb begin
      port_idx[b]    = '0;
      port_second[b] = 1'b0;
      for (int p = 0; p < Ports; p++) begin
        if (slot_pick[b][2*p] || slot_pick[b][2*p+1]) begin
          port_idx[b] = PortW'(p);
        end
        if (slot_pick[b][2*p+1]) begin
          port_second[b] = 1'b1;
        end
      end
    end

    // The pointer moves past every pick, also one that the port resolution
    // drops, so a port that keeps losing there cannot hold this bank.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        next_port <= '0;
      end else if (port_valid[b]) begin
        next_port <= (port_idx[b] == PortW'(Ports - 1)) ? '0 : port_idx[b] + 1'b1;
      end
    end

    // Walker on an idle bank, aged or due
    assign walk_valid[b] = walk_first || (!any_port && wk_req_valid[b]);

`ifndef SYNTHESIS
    logic needier_frame;
    logic picked_frame;
    logic other_level;

    // Picks checked against held compared directly
    always_comb begin
      needier_frame = 1'b0;
      picked_frame  = (slot_pick[b] & slot_hit_frame) != '0;
      for (int slot = 0; slot < Slots; slot++) begin
        for (int other = 0; other < Slots; other++) begin
          if (slot_pick[b][slot] && slot_hit_frame[slot] && slot_hit_frame[other] &&
              rd_req[other/2][other%2].held < rd_req[slot/2][slot%2].held) begin
            needier_frame = 1'b1;
          end
        end
      end
    end

    // Other request of the picked port at this bank and the picked level
    always_comb begin
      logic [PortW:0] other;
      other = {port_idx[b], !port_second[b]};
      if (!any_urgent) begin
        other_level = slot_hit[other];
      end else if (picked_frame) begin
        other_level = slot_hit_frame[other] && same_held[port_idx[b]];
      end else begin
        other_level = slot_hit_start[other];
      end
    end

    a_port_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) port_valid[b] |-> $onehot(slot_pick[b]))
    else $error("port pick not one-hot");
    a_urgent_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_valid[b] && any_urgent |-> (slot_pick[b] & ~slot_hit_urgent) == '0)
    else $error("plain request picked over an urgent one");
    a_frame_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_valid[b] && any_frame |-> (slot_pick[b] & slot_hit_start) == '0)
    else $error("start request picked over a frame-urgent one");
    a_neediest_first :
    assert property (@(posedge clk) disable iff (!rst_n) port_valid[b] |-> !needier_frame)
    else $error("frame-urgent request picked over one holding fewer cells");
    a_turn_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_valid[b] && (port_second[b] != second_turn[port_idx[b]]) |-> !other_level)
    else $error("request of a port picked out of its turn");
    a_walk_yields :
    assert property (@(posedge clk) disable iff (!rst_n)
        walk_valid[b] && any_port |-> !any_urgent && walk_old[b])
    else $error("walker took a port bank without ageing");
    a_walk_due :
    assert property (@(posedge clk) disable iff (!rst_n) walk_due[b] |-> wk_gnt[b])
    else $error("due walker request on bank %0d not granted", b);
`endif
  end

  // ---------------------------------------------------------------------------
  // One grant per port
  // ---------------------------------------------------------------------------
  // A port picked by two banks keeps the request at the higher level: the
  // lower held of two frame-urgent requests, a frame-urgent request over a
  // Start one, and an urgent request over a plain one. The request with the
  // turn is kept when both are at one level. The bank that picked the other
  // request stays idle for the cycle.
  // The precedence is formed from the request flops alongside the bank picks,
  // so it adds nothing to the path from rd_req to rd_gnt.

  logic [Slots-1:0] picked;
  logic [Slots-1:0] granted;
  logic [Ports-1:0] first_higher;
  logic [Ports-1:0] second_higher;
  logic [Ports-1:0] keep_second;
  logic             bank_port_win[Banks];

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      first_higher[p]  = rd_req[p][0].urgent &&
                         (!rd_req[p][1].urgent || (!rd_req[p][0].start &&
                          (rd_req[p][1].start || rd_req[p][0].held < rd_req[p][1].held)));
      second_higher[p] = rd_req[p][1].urgent &&
                         (!rd_req[p][0].urgent || (!rd_req[p][1].start &&
                          (rd_req[p][0].start || rd_req[p][1].held < rd_req[p][0].held)));
      keep_second[p]   = second_higher[p] || (!first_higher[p] && second_turn[p]);
    end
  end

  always_comb begin
    picked = '0;
    for (int b = 0; b < Banks; b++) begin
      picked |= slot_pick[b];
    end
    for (int p = 0; p < Ports; p++) begin
      granted[2*p]   = picked[2*p] && !(picked[2*p+1] && keep_second[p]);
      granted[2*p+1] = picked[2*p+1] && !(picked[2*p] && !keep_second[p]);
    end
  end

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      rd_gnt[p][0] = granted[2*p];
      rd_gnt[p][1] = granted[2*p+1];
    end
    for (int b = 0; b < Banks; b++) begin
      wk_gnt[b]        = walk_valid[b];
      bank_port_win[b] = (slot_pick[b] & granted) != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank read and release registers
  // ---------------------------------------------------------------------------

  logic                bank_valid_q [Banks];
  logic                bank_walker_q[Banks];
  logic    [PortW-1:0] bank_port_q  [Banks];
  rd_req_t             bank_req_q   [Banks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < Banks; b++) begin
        bank_valid_q[b] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        bank_valid_q[b] <= bank_port_win[b] || walk_valid[b];
      end
    end
  end

  // A walker read carries the walker's tag, 0, and port 0.
  always_ff @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      bank_walker_q[b] <= !bank_port_win[b];
      if (bank_port_win[b]) begin
        bank_port_q[b] <= port_idx[b];
        bank_req_q[b]  <= rd_req[port_idx[b]][port_second[b]];
      end else begin
        bank_port_q[b] <= '0;
        bank_req_q[b]  <= wk_req[b];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_rd[b]                 = '0;
      bank_rd[b].valid           = bank_valid_q[b];
      bank_rd[b].walker          = bank_walker_q[b];
      bank_rd[b].port            = bank_port_q[b];
      bank_rd[b].tag             = bank_req_q[b].tag;
      bank_rd[b].row             = bank_req_q[b].addr.row;
      bank_rd[b].free            = bank_req_q[b].free;
      bank_rd[b].src             = bank_req_q[b].src;
      bank_rd[b].pg              = bank_req_q[b].pg;
      bank_rd[b].tc              = bank_req_q[b].tc;

      release_cell[b]            = '0;
      release_cell[b].valid      = bank_valid_q[b];
      release_cell[b].buf_cell   = bank_req_q[b].free;
      release_cell[b].queue_cell = !bank_walker_q[b];
      release_cell[b].src        = bank_req_q[b].src;
      release_cell[b].pg         = bank_req_q[b].pg;
      release_cell[b].dst        = bank_port_q[b];
      release_cell[b].tc         = bank_req_q[b].tc;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [Ports+Banks-1:0] grant_bank_hits[Banks];
  logic [      Banks-1:0] bank_granted;
  logic [      Banks-1:0] frame_at_bank;
  logic                   checks_armed;
  int unsigned            request_rank   [Ports]      [2];

  // Level of each request, lower first: held 0 to 3, Start, plain
  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        if (!rd_req[p][r].urgent) begin
          request_rank[p][r] = HeldLevels + 1;
        end else if (rd_req[p][r].start) begin
          request_rank[p][r] = HeldLevels;
        end else begin
          request_rank[p][r] = int'(rd_req[p][r].held);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_armed <= 1'b0;
    end else begin
      checks_armed <= 1'b1;
    end
  end

  always_comb begin
    frame_at_bank = '0;
    for (int b = 0; b < Banks; b++) begin
      grant_bank_hits[b] = '0;
    end
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        if (rd_req_valid[p][r] && rd_req[p][r].urgent && !rd_req[p][r].start) begin
          frame_at_bank[rd_req[p][r].addr.bank] = 1'b1;
        end
      end
    end
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        if (rd_gnt[p][r]) begin
          grant_bank_hits[rd_req[p][r].addr.bank][p] = 1'b1;
        end
      end
    end
    for (int w = 0; w < Banks; w++) begin
      if (wk_gnt[w]) begin
        grant_bank_hits[wk_req[w].addr.bank][Ports+w] = 1'b1;
      end
    end
    for (int b = 0; b < Banks; b++) begin
      bank_granted[b] = (grant_bank_hits[b] != '0);
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_port_checks
    for (genvar r = 0; r < 2; r++) begin : g_decoded
      a_decoded_fields :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_req[p][r].bank_onehot ==
          (rd_req_valid[p][r] ? Banks'(1) << rd_req[p][r].addr.bank : '0) &&
          (!rd_req_valid[p][r] || rd_req[p][r].held_onehot == HeldLevels'(1) << rd_req[p][r].held))
      else $error("port %0d request %0d one-hot fields differ from its bank and level", p, r);
    end
    a_one_per_port :
    assert property (@(posedge clk) disable iff (!rst_n) !(rd_gnt[p][0] && rd_gnt[p][1]))
    else $error("two grants to one port");
    a_port_level :
    assert property (@(posedge clk) disable iff (!rst_n)
        picked[2*p] && picked[2*p+1] |-> rd_gnt[p][0] != rd_gnt[p][1] &&
        rd_gnt[p][1] == (request_rank[p][1] < request_rank[p][0] ||
                         (request_rank[p][1] == request_rank[p][0] && second_turn[p])))
    else $error("port %0d picked by two banks kept the wrong request", p);
    for (genvar r = 0; r < 2; r++) begin : g_req
      a_grant_valid :
      assert property (@(posedge clk) disable iff (!rst_n) rd_gnt[p][r] |-> rd_req_valid[p][r])
      else $error("grant without request");
      a_start_after_frame :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_gnt[p][r] && rd_req[p][r].urgent && rd_req[p][r].start |->
          !frame_at_bank[rd_req[p][r].addr.bank])
      else $error("port %0d start request %0d granted beside a frame-urgent request", p, r);
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_walk_checks
    a_walk_grant_valid :
    assert property (@(posedge clk) disable iff (!rst_n) wk_gnt[b] |-> wk_req_valid[b])
    else $error("walker grant without request");
    a_walk_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        wk_req_valid[b] |-> wk_req[b].addr.bank == BankW'(b))
    else $error("walker request on bank %0d names another bank", b);
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank_checks
    a_one_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_bank_hits[b]))
    else $error("two grants to one bank");
    a_bank_rd_follows :
    assert property (@(posedge clk) disable iff (!rst_n) checks_armed |-> bank_rd[b].valid == $past(
        bank_granted[b]
    ))
    else $error("bank read does not match the grants");
  end
`endif

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Waiting bounds
  // ---------------------------------------------------------------------------
  // The plain bounds are counted only while no port request is urgent,
  // because an urgent request holds off plain ones by design. The urgent
  // bound, of frame-urgent and Start requests alike, restarts while a
  // frame-urgent request of the bank ranks above the request, or the other
  // request of its port does, because that one wins a port conflict.
  // A port request sees every other port twice and loses one pick to the
  // other request of its port. Walker reads that win a requested bank are at
  // least 17 cycles apart, so they add one cycle per 16 of the window. An
  // urgent request has the same round at its level, and a due walker read, at
  // least 33 cycles after the last walker read of the bank, takes one more
  // cycle.

  localparam int unsigned PortWaitBound = 2 * Ports - 1 +
      (2 * Ports + WalkerPatience - 1) / WalkerPatience;
  localparam int unsigned UrgentWaitBound = 2 * Ports - 1 +
      (2 * Ports + WalkerDeadline) / (WalkerDeadline + 1);
  localparam int unsigned WalkerWaitBound = WalkerPatience;
  localparam int unsigned WalkerDueBound = WalkerDeadline;

  logic        any_urgent_req;
  logic        urgent_at_bank [Banks];
  logic        outranked      [Ports] [2];
  int unsigned port_wait      [Ports] [2];
  int unsigned urgent_wait    [Ports] [2];
  int unsigned walker_wait    [Banks];

  always_comb begin
    any_urgent_req = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      urgent_at_bank[b] = 1'b0;
    end
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        if (rd_req_valid[p][r] && rd_req[p][r].urgent) begin
          any_urgent_req = 1'b1;
          urgent_at_bank[rd_req[p][r].addr.bank] = 1'b1;
        end
      end
    end
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        outranked[p][r] = rd_req_valid[p][1-r] &&
                          request_rank[p][1-r] < request_rank[p][r];
        for (int q = 0; q < Ports; q++) begin
          for (int s = 0; s < 2; s++) begin
            if (rd_req_valid[q][s] && rd_req[q][s].urgent && !rd_req[q][s].start &&
                rd_req[q][s].addr.bank == rd_req[p][r].addr.bank &&
                request_rank[q][s] < request_rank[p][r]) begin
              outranked[p][r] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        for (int r = 0; r < 2; r++) begin
          port_wait[p][r]   <= 0;
          urgent_wait[p][r] <= 0;
        end
      end
      for (int b = 0; b < Banks; b++) begin
        walker_wait[b] <= 0;
      end
    end else begin
      for (int p = 0; p < Ports; p++) begin
        for (int r = 0; r < 2; r++) begin
          if (!rd_req_valid[p][r] || rd_gnt[p][r] || any_urgent_req) begin
            port_wait[p][r] <= 0;
          end else begin
            port_wait[p][r] <= port_wait[p][r] + 1;
          end
          if (!rd_req_valid[p][r] || rd_gnt[p][r] || !rd_req[p][r].urgent ||
              outranked[p][r]) begin
            urgent_wait[p][r] <= 0;
          end else begin
            urgent_wait[p][r] <= urgent_wait[p][r] + 1;
          end
        end
      end
      for (int b = 0; b < Banks; b++) begin
        if (!wk_req_valid[b] || wk_gnt[b] || any_urgent_req) begin
          walker_wait[b] <= 0;
        end else begin
          walker_wait[b] <= walker_wait[b] + 1;
        end
      end
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_port_wait
    a_first_wait :
    assert property (@(posedge clk) disable iff (!rst_n) port_wait[p][0] <= PortWaitBound)
    else $error("port %0d request 0 waited %0d cycles", p, port_wait[p][0]);
    a_second_wait :
    assert property (@(posedge clk) disable iff (!rst_n) port_wait[p][1] <= PortWaitBound)
    else $error("port %0d request 1 waited %0d cycles", p, port_wait[p][1]);
    a_first_urgent_wait :
    assert property (@(posedge clk) disable iff (!rst_n) urgent_wait[p][0] <= UrgentWaitBound)
    else $error("port %0d urgent request 0 waited %0d cycles", p, urgent_wait[p][0]);
    a_second_urgent_wait :
    assert property (@(posedge clk) disable iff (!rst_n) urgent_wait[p][1] <= UrgentWaitBound)
    else $error("port %0d urgent request 1 waited %0d cycles", p, urgent_wait[p][1]);
    c_urgent_crowded :
    cover property (@(posedge clk) disable iff (!rst_n)
        urgent_wait[p][0] >= Ports || urgent_wait[p][1] >= Ports);
  end

  for (genvar b = 0; b < Banks; b++) begin : g_walker_wait
    a_walker_wait :
    assert property (@(posedge clk) disable iff (!rst_n) walker_wait[b] <= WalkerWaitBound)
    else $error("bank %0d walker request waited %0d cycles", b, walker_wait[b]);
    a_walker_due_wait :
    assert property (@(posedge clk) disable iff (!rst_n) walk_age[b] <= AgeW'(WalkerDueBound))
    else $error("bank %0d walker request waited %0d cycles beside urgent reads", b, walk_age[b]);
  end

  for (genvar b = 0; b < Banks; b++) begin : g_walker_cover
    c_walker_aged :
    cover property (@(posedge clk) disable iff (!rst_n) walk_old[b] && wk_gnt[b] && g_bank[b].any_port);
    c_walker_due :
    cover property (@(posedge clk) disable iff (!rst_n)
        walk_due[b] && wk_gnt[b] && urgent_at_bank[b]);
  end
`endif

endmodule
