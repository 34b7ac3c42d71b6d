// =============================================================================
// dtm_pnr_egress.sv : egress port block for place and route
// =============================================================================

module dtm_pnr_egress
  import dtm_pnr_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     deq_desc_valid,
    input  desc_t                                    deq_desc,
    output logic                                     egr_ready,
    output logic               [                1:0] rd_req_valid,
    output rd_req_t            [                1:0] rd_req,
    input  logic               [                1:0] rd_gnt,
    input  ptr_ret_t                                 ptr_ret,
    input  rd_data_t                                 rd_data,
    input  progress_t          [          Ports-1:0] progress,
    input  logic                                     port_urgent,
    output logic                                     mc_done_valid,
    output walk_job_t                                mc_done,
    input  logic                                     mc_done_ready,
    output logic                                     m_axis_tvalid,
    input  logic                                     m_axis_tready,
    output logic               [dtm_pkg::BEAT_W-1:0] m_axis_tdata,
    output logic               [dtm_pkg::KEEP_W-1:0] m_axis_tkeep,
    output logic                                     m_axis_tlast,
    output dtm_pkg::out_user_t                       m_axis_tuser,
    output port_event_t                              tx_event,
    input  rt_cfg_t                                  cfg
);

  // ---------------------------------------------------------------------------
  // Unpacked unit ports
  // ---------------------------------------------------------------------------

  logic      unit_rd_req_valid[    2];
  rd_req_t   unit_rd_req      [    2];
  logic      unit_rd_gnt      [    2];
  progress_t unit_progress    [Ports];

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    assign rd_req_valid[slot] = unit_rd_req_valid[slot];
    assign rd_req[slot]       = unit_rd_req[slot];
    assign unit_rd_gnt[slot]  = rd_gnt[slot];
  end

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign unit_progress[port] = progress[port];
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  dtm_egress #(
      .CFG         (CFG),
      .PORT        (0),
      .desc_t      (desc_t),
      .rd_req_t    (rd_req_t),
      .ptr_ret_t   (ptr_ret_t),
      .rd_data_t   (rd_data_t),
      .progress_t  (progress_t),
      .walk_job_t  (walk_job_t),
      .port_event_t(port_event_t),
      .rt_cfg_t    (rt_cfg_t)
  ) u_egress (
      .clk           (clk),
      .rst_n         (rst_n),
      .deq_desc_valid(deq_desc_valid),
      .deq_desc      (deq_desc),
      .egr_ready     (egr_ready),
      .rd_req_valid  (unit_rd_req_valid),
      .rd_req        (unit_rd_req),
      .rd_gnt        (unit_rd_gnt),
      .ptr_ret       (ptr_ret),
      .rd_data       (rd_data),
      .progress      (unit_progress),
      .port_urgent   (port_urgent),
      .mc_done_valid (mc_done_valid),
      .mc_done       (mc_done),
      .mc_done_ready (mc_done_ready),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .tx_event      (tx_event),
      .cfg           (cfg)
  );

endmodule
