// =============================================================================
// dtm_pnr_egress_sched.sv : egress scheduler block for place and route
// =============================================================================

module dtm_pnr_egress_sched
  import dtm_pnr_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic    [dtm_pkg::CLASSES-1:0]                     q_ready,
    input  logic    [dtm_pkg::CLASSES-1:0][dtm_pkg::LEN_W-1:0] q_len,
    input  logic    [dtm_pkg::CLASSES-1:0]                     q_backlog,
    input  logic    [dtm_pkg::CLASSES-1:0]                     pause,
    input  logic                                               egr_ready,
    output logic                                               deq_valid,
    output logic    [dtm_pkg::CLASS_W-1:0]                     deq_tc,
    output logic                                               port_urgent,
    input  logic                                               cfg_commit,
    input  rt_cfg_t                                            cfg
);

  dtm_egress_sched #(
      .CFG     (CFG),
      .PORT    (0),
      .rt_cfg_t(rt_cfg_t)
  ) u_egress_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .q_ready    (q_ready),
      .q_len      (q_len),
      .q_backlog  (q_backlog),
      .pause      (pause),
      .egr_ready  (egr_ready),
      .deq_valid  (deq_valid),
      .deq_tc     (deq_tc),
      .port_urgent(port_urgent),
      .cfg_commit (cfg_commit),
      .cfg        (cfg)
  );

endmodule
