// =============================================================================
// fv_read_sched.sv : formal wrapper of the read scheduler
// =============================================================================

module fv_read_sched (
    input logic         clk,
    input logic [511:0] free_bits
);

  localparam dtm_pkg::cfg_t CFG = '{
      ports: 4,
      banks: 4,
      bank_rows: 4,
      mc_groups: 4,
      slice_lanes: 2,
      lane_descs: 4
  };
  import dtm_pkg::*;
  `include "dtm_types.svh"

  // Most cycles a port or walker request waits. A plain request and the
  // aged walker are counted with no urgent port. A port request sees the
  // other ports twice each, loses one pick to the other request of its port
  // and sees one walker read. An urgent request, frame-urgent or Start, has
  // the same bound at its level. A due walker request waits for nobody,
  // whatever the urgency.
  localparam int unsigned PortBound = 2 * (Ports - 1) + 2;
  localparam int unsigned UrgentBound = 2 * (Ports - 1) + 2;
  localparam int unsigned WalkerBound = 16;
  localparam int unsigned WalkerDueBound = 32;
  localparam int unsigned WaitW = 6;

  // ===========================================================================
  // Reset and unit
  // ===========================================================================

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Free inputs come from one top-level vector, spread over the unit's
  // unpacked ports
  logic    [Ports-1:0][1:0] any_req_valid;
  rd_req_t [Ports-1:0][1:0] any_req;
  logic    [Banks-1:0]      any_wk_valid;
  rd_req_t [Banks-1:0]      any_wk_req;

  localparam int unsigned FreeUsed = $bits(
      any_req_valid
  ) + $bits(
      any_req
  ) + $bits(
      any_wk_valid
  ) + $bits(
      any_wk_req
  );

  if (FreeUsed > $bits(free_bits)) begin : g_free_check
    $error("free input vector too narrow");
  end

  assign {any_req_valid, any_req, any_wk_valid, any_wk_req} = free_bits[FreeUsed-1:0];

  logic    rd_req_valid[Ports] [2];
  rd_req_t rd_req      [Ports] [2];
  logic    wk_req_valid[Banks];
  rd_req_t wk_req      [Banks];

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        rd_req_valid[p][r]       = any_req_valid[p][r];
        rd_req[p][r]             = any_req[p][r];
        rd_req[p][r].bank_onehot = any_req_valid[p][r] ? Banks'(1) << any_req[p][r].addr.bank : '0;
        rd_req[p][r].held_onehot = HeldLevels'(1) << any_req[p][r].held;
      end
    end
    for (int b = 0; b < Banks; b++) begin
      wk_req_valid[b] = any_wk_valid[b];
      wk_req[b]       = any_wk_req[b];
    end
  end

  logic     rd_gnt      [Ports] [2];
  logic     wk_gnt      [Banks];
  bank_rd_t bank_rd     [Banks];
  release_t release_cell[Banks];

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

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Requests are held until granted, as the egress and the walker register
  // them. The level of a request (urgent, start and held) is left free in
  // every cycle, because the egress sets it from its FIFO also while a
  // request waits.

  logic    port_waited[Ports][2];
  rd_req_t port_fixed [Ports][2];
  rd_req_t port_held  [Ports][2];
  logic    walk_waited[Banks];
  rd_req_t walk_held  [Banks];

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        port_fixed[p][r]             = rd_req[p][r];
        port_fixed[p][r].urgent      = 1'b0;
        port_fixed[p][r].start       = 1'b0;
        port_fixed[p][r].held        = '0;
        port_fixed[p][r].held_onehot = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        port_waited[p][r] <= rst_n && rd_req_valid[p][r] && !rd_gnt[p][r];
        port_held[p][r]   <= port_fixed[p][r];
      end
    end
    for (int b = 0; b < Banks; b++) begin
      walk_waited[b] <= rst_n && wk_req_valid[b] && !wk_gnt[b];
      walk_held[b]   <= wk_req[b];
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        for (int r = 0; r < 2; r++) begin
          if (port_waited[p][r]) begin
            assume (rd_req_valid[p][r] && port_fixed[p][r] == port_held[p][r]);
          end
        end
      end
      for (int b = 0; b < Banks; b++) begin
        if (wk_req_valid[b]) begin
          assume (wk_req[b].addr.bank == BankW'(b));
        end
        if (walk_waited[b]) begin
          assume (wk_req_valid[b] && wk_req[b] == walk_held[b]);
        end
      end
    end
  end

  // ===========================================================================
  // One read per bank and one grant per port
  // ===========================================================================

  logic [BankW:0] bank_grants   [Banks];
  logic           bank_granted_q[Banks];
  logic           any_urgent;

  always_comb begin
    any_urgent = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      bank_grants[b] = '0;
      for (int p = 0; p < Ports; p++) begin
        for (int r = 0; r < 2; r++) begin
          if (rd_gnt[p][r] && rd_req[p][r].addr.bank == BankW'(b)) begin
            bank_grants[b] = bank_grants[b] + 1'b1;
          end
        end
      end
      for (int w = 0; w < Banks; w++) begin
        if (wk_gnt[w] && wk_req[w].addr.bank == BankW'(b)) begin
          bank_grants[b] = bank_grants[b] + 1'b1;
        end
      end
    end
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        any_urgent = any_urgent || (rd_req_valid[p][r] && rd_req[p][r].urgent);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      bank_granted_q[b] <= rst_n && bank_grants[b] != '0;
    end
  end

`ifndef FV_DEADLINE
  always_comb begin
    if (rst_n) begin
      for (int b = 0; b < Banks; b++) begin
        assert (bank_grants[b] <= 1);
        assert (bank_rd[b].valid == bank_granted_q[b]);
        assert (!wk_gnt[b] || wk_req_valid[b]);
      end
      for (int p = 0; p < Ports; p++) begin
        assert (!(rd_gnt[p][0] && rd_gnt[p][1]));
        for (int r = 0; r < 2; r++) begin
          assert (!rd_gnt[p][r] || rd_req_valid[p][r]);
        end
      end
    end
  end
`endif

  // ===========================================================================
  // Levels
  // ===========================================================================
  // Levels, highest first: frame-urgent at held 0 to 3, Start, plain. No
  // request is granted while another request of its bank is urgent at a
  // higher level. A port whose request at the higher level is not granted
  // lost that bank to another port at that level or above, or to the walker.

  logic [2:0] rank         [Ports][2];
  logic       higher_rival [Ports][2];
  logic       level_rival  [Ports][2];
  logic       outranked    [Ports][2];

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        rank[p][r] = !rd_req[p][r].urgent ? 3'd5 : rd_req[p][r].start ? 3'd4 :
                     {1'b0, rd_req[p][r].held};
      end
    end
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        higher_rival[p][r] = 1'b0;
        level_rival[p][r]  = 1'b0;
        outranked[p][r]    = rd_req_valid[p][1-r] && rank[p][1-r] < rank[p][r];
        for (int q = 0; q < Ports; q++) begin
          for (int s = 0; s < 2; s++) begin
            if ((q != p || s != r) && rd_req_valid[q][s] && rd_req[q][s].urgent &&
                rd_req[q][s].addr.bank == rd_req[p][r].addr.bank && rank[q][s] < rank[p][r]) begin
              higher_rival[p][r] = 1'b1;
              if (!rd_req[q][s].start) begin
                outranked[p][r] = 1'b1;
              end
            end
            if (q != p && rd_req_valid[q][s] && rd_req[q][s].addr.bank == rd_req[p][r].addr.bank &&
                rank[q][s] <= rank[p][r]) begin
              level_rival[p][r] = 1'b1;
            end
          end
        end
      end
    end
  end

`ifndef FV_DEADLINE
  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        for (int r = 0; r < 2; r++) begin
          if (rd_gnt[p][r]) begin
            assert (!higher_rival[p][r]);
          end
          if (rd_gnt[p][r] && rd_req_valid[p][1-r] && rank[p][1-r] < rank[p][r]) begin
            assert (level_rival[p][1-r] || wk_gnt[rd_req[p][1-r].addr.bank]);
          end
        end
      end
    end
  end
`endif

  // ===========================================================================
  // Waiting bounds
  // ===========================================================================
  // Plain requests are counted while no port request is urgent, because an
  // urgent request holds them off by design. An urgent request is counted
  // while it stays urgent, no frame-urgent request of its bank ranks above
  // it and the other request of its port does not either, because that one
  // wins when both are picked. A walker request is counted in every cycle.

  logic [WaitW-1:0] port_wait      [Ports] [2];
  logic [WaitW-1:0] urgent_wait    [Ports] [2];
  logic [WaitW-1:0] walker_wait    [Banks];
  logic [WaitW-1:0] walker_due_wait[Banks];
  logic             calm;

  assign calm = !any_urgent;

  always_ff @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      for (int r = 0; r < 2; r++) begin
        if (!rst_n || !rd_req_valid[p][r] || rd_gnt[p][r] || !calm) begin
          port_wait[p][r] <= '0;
        end else if (port_wait[p][r] != '1) begin
          port_wait[p][r] <= port_wait[p][r] + 1'b1;
        end
        if (!rst_n || !rd_req_valid[p][r] || rd_gnt[p][r] || !rd_req[p][r].urgent ||
            outranked[p][r]) begin
          urgent_wait[p][r] <= '0;
        end else if (urgent_wait[p][r] != '1) begin
          urgent_wait[p][r] <= urgent_wait[p][r] + 1'b1;
        end
      end
    end
    for (int b = 0; b < Banks; b++) begin
      if (!rst_n || !wk_req_valid[b] || wk_gnt[b] || !calm) begin
        walker_wait[b] <= '0;
      end else if (walker_wait[b] != '1) begin
        walker_wait[b] <= walker_wait[b] + 1'b1;
      end
      if (!rst_n || !wk_req_valid[b] || wk_gnt[b]) begin
        walker_due_wait[b] <= '0;
      end else if (walker_due_wait[b] != '1) begin
        walker_due_wait[b] <= walker_due_wait[b] + 1'b1;
      end
    end
  end

  // The deadline proof takes the urgent and due bounds alone, because
  // PDR settles the two sets apart in less CPU time than together.
  always_comb begin
    if (rst_n) begin
`ifdef FV_DEADLINE
      for (int p = 0; p < Ports; p++) begin
        assert (urgent_wait[p][0] <= WaitW'(UrgentBound));
        assert (urgent_wait[p][1] <= WaitW'(UrgentBound));
      end
      for (int b = 0; b < Banks; b++) begin
        assert (walker_due_wait[b] <= WaitW'(WalkerDueBound));
      end
`else
      for (int p = 0; p < Ports; p++) begin
        assert (port_wait[p][0] <= WaitW'(PortBound));
        assert (port_wait[p][1] <= WaitW'(PortBound));
      end
      for (int b = 0; b < Banks; b++) begin
        assert (walker_wait[b] <= WaitW'(WalkerBound));
      end
`endif
    end
  end

endmodule
