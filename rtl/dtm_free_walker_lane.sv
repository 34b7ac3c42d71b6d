// =============================================================================
// dtm_free_walker_lane.sv : walker job intake and start for one chain group
// =============================================================================

module dtm_free_walker_lane #(
    parameter  type         walk_job_t = logic,
    parameter  int unsigned SOURCES    = 2,
    parameter  int unsigned CHAINS     = 8,
    parameter  int unsigned JOB_DEPTH  = 8,
    localparam int unsigned CountW     = $clog2(JOB_DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   src_valid [SOURCES],
    input  walk_job_t              src_job   [SOURCES],
    output logic                   src_ready [SOURCES],
    input  logic      [CHAINS-1:0] chain_idle,
    output logic      [CHAINS-1:0] start,
    output walk_job_t              start_job,
    output logic                   drop_empty,
    output logic      [CountW-1:0] queued
);

  localparam int unsigned SourceW = (SOURCES <= 2) ? 1 : $clog2(SOURCES);

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------

  logic      [SOURCES-1:0] intake_req;
  logic      [SOURCES-1:0] intake_grant;
  logic      [SourceW-1:0] intake_idx;
  logic                    intake_any;
  logic                    job_push;
  logic                    job_pop;
  logic                    job_room;
  logic                    job_empty;
  logic                    job_full;
  walk_job_t               job_head;

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    assign intake_req[s] = src_valid[s];
    assign src_ready[s]  = intake_grant[s] && job_room;
  end

  // A full queue takes a job in the cycle its head leaves
  assign job_room = !job_full || job_pop;
  assign job_push = intake_any && job_room;

  dtm_rr_arb #(
      .N(SOURCES)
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
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (job_push),
      .push_data(src_job[intake_idx]),
      .pop      (job_pop),
      .head     (job_head),
      .empty    (job_empty),
      .full     (job_full),
      .count    (queued)
  );

  // ---------------------------------------------------------------------------
  // Chain start
  // ---------------------------------------------------------------------------
  // A job without cells leaves the queue without taking a chain.

  logic [CHAINS-1:0] first_idle;
  logic              head_empty_job;

  assign first_idle     = chain_idle & ~(chain_idle - 1'b1);
  assign head_empty_job = (job_head.cells == '0);
  assign job_pop        = !job_empty && (head_empty_job || (chain_idle != '0));
  assign drop_empty     = job_pop && head_empty_job;
  assign start          = (job_pop && !head_empty_job) ? first_idle : '0;
  assign start_job      = job_head;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_push_valid :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> src_valid[intake_idx])
  else $error("walker job taken without valid");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (start & ~chain_idle) == '0)
  else $error("walker job started on a busy chain");

  a_start_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start))
  else $error("walker job started on two chains");

  for (genvar s = 0; s < SOURCES; s++) begin : g_source_checks
    a_ready_valid :
    assert property (@(posedge clk) disable iff (!rst_n) src_ready[s] |-> src_valid[s])
    else $error("walker ready without valid on source %0d", s);
  end
`endif

endmodule
