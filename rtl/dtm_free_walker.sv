// =============================================================================
// dtm_free_walker.sv : frees the cell chains of discarded packets
// =============================================================================

module dtm_free_walker #(
    parameter  dtm_pkg::cfg_t CFG        = dtm_pkg::FULL_CFG,
    parameter  type           cell_id_t  = logic,
    parameter  type           walk_job_t = logic,
    parameter  type           rd_req_t   = logic,
    localparam int unsigned   Ports      = CFG.ports,
    localparam int unsigned   Chains     = dtm_pkg::WALK_CHAINS
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      walk_valid  [ Ports],
    input  walk_job_t walk_job    [ Ports],
    output logic      walk_ready  [ Ports],
    output logic      wk_req_valid[Chains],
    output rd_req_t   wk_req      [Chains],
    input  logic      wk_gnt      [Chains],
    input  logic      ptr_valid   [Chains],
    input  cell_id_t  ptr_next    [Chains]
);

  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned CellsW = dtm_pkg::CELLS_W;
  localparam int unsigned JobDepth = 4;
  localparam int unsigned JobCountW = $clog2(JobDepth + 1);

  // ---------------------------------------------------------------------------
  // Job intake
  // ---------------------------------------------------------------------------

  logic      [    Ports-1:0] intake_req;
  logic      [    Ports-1:0] intake_grant;
  logic      [    PortW-1:0] intake_idx;
  logic                      intake_any;
  logic                      job_push;
  logic                      job_pop;
  logic                      job_empty;
  logic                      job_full;
  // The count is read only by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [JobCountW-1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */
  walk_job_t                 job_head;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      intake_req[p] = walk_valid[p];
      walk_ready[p] = intake_grant[p] && !job_full;
    end
  end

  assign job_push = intake_any && !job_full;

  dtm_rr_arb #(
      .N(Ports)
  ) u_intake_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (intake_req),
      .advance    (job_push),
      .grant      (intake_grant),
      .grant_idx  (intake_idx),
      .grant_valid(intake_any)
  );

  dtm_fifo #(
      .T    (walk_job_t),
      .DEPTH(JobDepth)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (job_push),
      .push_data(walk_job[intake_idx]),
      .pop      (job_pop),
      .head     (job_head),
      .empty    (job_empty),
      .full     (job_full),
      .count    (job_count)
  );

  // ---------------------------------------------------------------------------
  // Chain start
  // ---------------------------------------------------------------------------

  logic [Chains-1:0] chain_busy;
  logic [Chains-1:0] chain_req;
  logic [Chains-1:0] chain_drain;
  logic [Chains-1:0] start_sel;
  logic              start_any;

  always_comb begin
    start_sel = '0;
    start_any = 1'b0;
    for (int i = 0; i < Chains; i++) begin
      if (!chain_busy[i] && !chain_drain[i] && !start_any) begin
        start_sel[i] = 1'b1;
        start_any    = 1'b1;
      end
    end
  end

  assign job_pop = start_any && !job_empty;

  // ---------------------------------------------------------------------------
  // Chain state
  // ---------------------------------------------------------------------------

  cell_id_t                     chain_addr [Chains];
  logic     [       CellsW-1:0] chain_left [Chains];
  logic     [        PortW-1:0] chain_src  [Chains];
  logic     [dtm_pkg::PG_W-1:0] chain_pg   [Chains];
  logic     [       Chains-1:0] chain_done;

  always_comb begin
    for (int i = 0; i < Chains; i++) begin
      chain_done[i] = wk_gnt[i] && chain_left[i] == CellsW'(1);
    end
  end

  // A job without cells is popped and dropped. The read of a chain's last
  // cell still returns a pointer, and the chain drains until that pointer has
  // passed to keep it off the next job.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_busy  <= '0;
      chain_req   <= '0;
      chain_drain <= '0;
      for (int i = 0; i < Chains; i++) begin
        chain_left[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Chains; i++) begin
        if (job_pop && start_sel[i]) begin
          chain_busy[i] <= job_head.cells != '0;
          chain_req[i]  <= job_head.cells != '0;
          chain_left[i] <= job_head.cells;
        end else if (wk_gnt[i]) begin
          chain_left[i]  <= chain_left[i] - 1'b1;
          chain_req[i]   <= 1'b0;
          chain_busy[i]  <= !chain_done[i];
          chain_drain[i] <= chain_done[i];
        end else if (ptr_valid[i] && chain_drain[i]) begin
          chain_drain[i] <= 1'b0;
        end else if (ptr_valid[i]) begin
          chain_req[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Chains; i++) begin
      if (job_pop && start_sel[i]) begin
        chain_addr[i] <= job_head.head;
        chain_src[i]  <= job_head.src;
        chain_pg[i]   <= job_head.pg;
      end else if (ptr_valid[i] && !chain_drain[i]) begin
        chain_addr[i] <= ptr_next[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests to the read scheduler
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int i = 0; i < Chains; i++) begin
      wk_req_valid[i] = chain_req[i];
      wk_req[i]       = '0;
      wk_req[i].addr  = chain_addr[i];
      wk_req[i].tag   = dtm_pkg::TAG_W'(i);
      wk_req[i].free  = 1'b1;
      wk_req[i].src   = chain_src[i];
      wk_req[i].pg    = chain_pg[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Job and cell bookkeeping
  int unsigned              jobs_taken;
  int unsigned              jobs_done;
  logic        [CellsW-1:0] job_cells      [Chains];
  logic        [CellsW-1:0] job_freed      [Chains];
  int unsigned              jobs_running;
  int unsigned              jobs_finishing;

  always_comb begin
    jobs_running   = 0;
    jobs_finishing = 0;
    for (int i = 0; i < Chains; i++) begin
      jobs_running += int'(chain_busy[i]);
      jobs_finishing += int'(chain_done[i] && chain_busy[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_taken <= 0;
      jobs_done  <= 0;
      for (int i = 0; i < Chains; i++) begin
        job_cells[i] <= '0;
        job_freed[i] <= '0;
      end
    end else begin
      jobs_taken <= jobs_taken + int'(job_push);
      jobs_done  <= jobs_done + jobs_finishing + int'(job_pop && job_head.cells == '0);
      for (int i = 0; i < Chains; i++) begin
        if (job_pop && start_sel[i]) begin
          job_cells[i] <= job_head.cells;
          job_freed[i] <= '0;
        end else if (wk_gnt[i]) begin
          job_freed[i] <= job_freed[i] + 1'b1;
        end
      end
    end
  end

  a_jobs_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobs_taken == jobs_done + int'(job_count) + jobs_running)
  else $error("walker lost or duplicated a job");

  a_walk_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> walk_valid[intake_idx])
  else $error("job taken without walk_valid");

  for (genvar i = 0; i < Chains; i++) begin : g_chain_checks
    logic [$bits(rd_req_t)-1:0] req_bits;
    logic [$bits(rd_req_t)-1:0] req_last;
    logic                       req_waiting;

    assign req_bits = wk_req[i];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_waiting <= 1'b0;
      end else begin
        req_waiting <= wk_req_valid[i] && !wk_gnt[i];
      end
    end

    always_ff @(posedge clk) begin
      req_last <= req_bits;
    end

    a_gnt_has_req :
    assert property (@(posedge clk) disable iff (!rst_n) wk_gnt[i] |-> wk_req_valid[i])
    else $error("chain %0d granted without a request", i);

    a_ptr_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
        ptr_valid[i] |-> (chain_busy[i] && !chain_req[i]) || chain_drain[i])
    else $error("chain %0d got a pointer it was not waiting for", i);

    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_waiting |-> wk_req_valid[i] && req_bits == req_last)
    else $error("chain %0d request changed before its grant", i);

    a_cells_per_job :
    assert property (@(posedge clk) disable iff (!rst_n)
        chain_done[i] |-> job_freed[i] + 1'b1 == job_cells[i])
    else $error("chain %0d freed a different cell count than its job", i);

    a_req_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        chain_req[i] |-> chain_busy[i] && !chain_drain[i])
    else $error("chain %0d requests while idle", i);
  end
`endif

endmodule
