// =============================================================================
// dtm_pnr_ingress.sv : ingress port block for place and route
// =============================================================================

module dtm_pnr_ingress
  import dtm_pnr_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    ready_rst_n,
    input  logic                                    s_axis_tvalid,
    output logic                                    s_axis_tready,
    input  logic              [dtm_pkg::BEAT_W-1:0] s_axis_tdata,
    input  logic              [dtm_pkg::KEEP_W-1:0] s_axis_tkeep,
    input  logic                                    s_axis_tlast,
    input  dtm_pkg::in_user_t                       s_axis_tuser,
    output logic                                    hdr_valid,
    output hdr_req_t                                hdr,
    input  logic                                    adm_rsp_valid,
    input  adm_rsp_t                                adm_rsp,
    output logic                                    wr_req_valid,
    output wr_req_t                                 wr_req,
    output dtm_pkg::cell_t                          cell_data,
    input  logic                                    wr_gnt_valid,
    input  cell_id_t                                wr_gnt_cell,
    output progress_t                               progress,
    output logic                                    enq_valid,
    output enq_req_t                                enq_req,
    input  logic                                    enq_ready,
    output logic                                    walk_valid,
    output walk_job_t                               walk_job,
    input  logic                                    walk_ready,
    output logic                                    single_valid,
    output walk_job_t                               single_job,
    output charge_ret_t                             charge_ret,
    output port_event_t                             rx_event,
    input  rt_cfg_t                                 cfg
);

  dtm_ingress #(
      .CFG         (CFG),
      .PORT        (0),
      .hdr_req_t   (hdr_req_t),
      .adm_rsp_t   (adm_rsp_t),
      .wr_req_t    (wr_req_t),
      .cell_id_t   (cell_id_t),
      .progress_t  (progress_t),
      .enq_req_t   (enq_req_t),
      .walk_job_t  (walk_job_t),
      .charge_ret_t(charge_ret_t),
      .port_event_t(port_event_t),
      .rt_cfg_t    (rt_cfg_t)
  ) u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .ready_rst_n  (ready_rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .hdr_valid    (hdr_valid),
      .hdr          (hdr),
      .adm_rsp_valid(adm_rsp_valid),
      .adm_rsp      (adm_rsp),
      .wr_req_valid (wr_req_valid),
      .wr_req       (wr_req),
      .cell_data    (cell_data),
      .wr_gnt_valid (wr_gnt_valid),
      .wr_gnt_cell  (wr_gnt_cell),
      .progress     (progress),
      .enq_valid    (enq_valid),
      .enq_req      (enq_req),
      .enq_ready    (enq_ready),
      .walk_valid   (walk_valid),
      .walk_job     (walk_job),
      .walk_ready   (walk_ready),
      .single_valid (single_valid),
      .single_job   (single_job),
      .charge_ret   (charge_ret),
      .rx_event     (rx_event),
      .cfg          (cfg)
  );

endmodule
