// =============================================================================
// dtm_top.sv : Debrecen-TM traffic manager top level
// =============================================================================

module dtm_top #(
    parameter  dtm_pkg::cfg_t CFG = dtm_pkg::FULL_CFG,
    localparam int unsigned   P   = CFG.ports
) (
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    // Ingress streams
    input  logic               [                   P-1:0]                       s_axis_tvalid,
    output logic               [                   P-1:0]                       s_axis_tready,
    input  logic               [                   P-1:0][ dtm_pkg::BEAT_W-1:0] s_axis_tdata,
    input  logic               [                   P-1:0][ dtm_pkg::KEEP_W-1:0] s_axis_tkeep,
    input  logic               [                   P-1:0]                       s_axis_tlast,
    input  dtm_pkg::in_user_t  [                   P-1:0]                       s_axis_tuser,
    // Egress streams
    output logic               [                   P-1:0]                       m_axis_tvalid,
    input  logic               [                   P-1:0]                       m_axis_tready,
    output logic               [                   P-1:0][ dtm_pkg::BEAT_W-1:0] m_axis_tdata,
    output logic               [                   P-1:0][ dtm_pkg::KEEP_W-1:0] m_axis_tkeep,
    output logic               [                   P-1:0]                       m_axis_tlast,
    output dtm_pkg::out_user_t [                   P-1:0]                       m_axis_tuser,
    // Priority flow control
    input  logic               [                   P-1:0][dtm_pkg::CLASSES-1:0] pause_rx,
    output logic               [                   P-1:0][dtm_pkg::CLASSES-1:0] xoff_tx,
    // Control
    input  logic                                                                s_axil_awvalid,
    output logic                                                                s_axil_awready,
    input  logic               [dtm_pkg::AXIL_ADDR_W-1:0]                       s_axil_awaddr,
    input  logic               [                     2:0]                       s_axil_awprot,
    input  logic                                                                s_axil_wvalid,
    output logic                                                                s_axil_wready,
    input  logic               [dtm_pkg::AXIL_DATA_W-1:0]                       s_axil_wdata,
    input  logic               [                     3:0]                       s_axil_wstrb,
    output logic                                                                s_axil_bvalid,
    input  logic                                                                s_axil_bready,
    output logic               [                     1:0]                       s_axil_bresp,
    input  logic                                                                s_axil_arvalid,
    output logic                                                                s_axil_arready,
    input  logic               [dtm_pkg::AXIL_ADDR_W-1:0]                       s_axil_araddr,
    input  logic               [                     2:0]                       s_axil_arprot,
    output logic                                                                s_axil_rvalid,
    input  logic                                                                s_axil_rready,
    output logic               [dtm_pkg::AXIL_DATA_W-1:0]                       s_axil_rdata,
    output logic               [                     1:0]                       s_axil_rresp,
    output logic                                                                irq
);

  import dtm_pkg::*;

  // Shared definitions are declared once here and handed to every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "dtm_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // One copy of the last stage per ingress port and one for control gate the
  // chip's ready outputs, so no chip output path runs through the reset tree.
  localparam int unsigned ReadyResets = Ports + 1;
  localparam int unsigned ControlReady = Ports;

  logic                   rst_sync_n;
  logic [ReadyResets-1:0] ready_rst_n;

  dtm_reset_sync #(
      .COPIES(ReadyResets)
  ) u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n),
      .rst_copy_n(ready_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Nets between units
  // ---------------------------------------------------------------------------

  rt_cfg_t                                 cfg;
  logic                                    cfg_commit;

  // Header path
  logic                                    hdr_valid     [ Ports];
  hdr_req_t                                hdr           [ Ports];
  logic                                    adm_req_valid [ Ports];
  adm_req_t                                adm_req       [ Ports];
  logic                                    adm_rsp_valid [ Ports];
  adm_rsp_t                                adm_rsp       [ Ports];

  // Write path
  logic                                    wr_req_valid  [ Ports];
  wr_req_t                                 wr_req        [ Ports];
  cell_t                                   cell_data     [ Ports];
  logic                                    wr_gnt_valid  [ Ports];
  cell_id_t                                wr_gnt_cell   [ Ports];
  bank_wr_t                                bank_wr       [ Banks];
  link_wr_t                                link_wr       [ Banks];
  logic        [CellCountW-1:0]            free_cells;

  // Enqueue streams
  progress_t                               progress      [ Ports];
  logic                                    enq_valid     [ Ports];
  enq_req_t                                enq_req       [ Ports];
  logic                                    enq_ready     [ Ports];
  logic                                    stream_valid  [ Ports];
  enq_req_t                                stream_head   [ Ports];
  port_mask_t                              stream_ack    [ Ports];
  logic        [           1:0]            slice_ack     [Slices] [Ports];

  // Queues and scheduling, per egress port
  logic        [   CLASSES-1:0]            q_ready       [ Ports];
  logic        [   CLASSES-1:0][LEN_W-1:0] q_len         [ Ports];
  logic        [   CLASSES-1:0]            q_backlog     [ Ports];
  logic                                    deq_valid     [ Ports];
  logic        [   CLASS_W-1:0]            deq_tc        [ Ports];
  logic                                    deq_desc_valid[ Ports];
  desc_t                                   deq_desc      [ Ports];
  logic                                    egr_ready     [ Ports];

  // Read path
  logic                                    rd_req_valid  [ Ports] [    2];
  rd_req_t                                 rd_req        [ Ports] [    2];
  logic                                    rd_gnt        [ Ports] [    2];
  logic                                    wk_req_valid  [ Banks];
  rd_req_t                                 wk_req        [ Banks];
  logic                                    wk_gnt        [ Banks];
  bank_rd_t                                bank_rd       [ Banks];
  logic                                    wk_free_valid [ Banks];
  rd_req_t                                 wk_free       [ Banks];
  logic                                    rel_free_valid[ Banks];
  rd_req_t                                 rel_free      [ Banks];
  release_t                                release_cell  [ Banks];
  ptr_ret_t                                ptr_ret       [ Ports];
  rd_data_t                                rd_data       [ Ports];

  // Freeing and accounting
  logic                                    walk_valid    [ Ports];
  walk_job_t                               walk_job      [ Ports];
  logic                                    walk_ready    [ Ports];
  logic                                    single_valid  [ Ports];
  walk_job_t                               single_job    [ Ports];
  charge_ret_t                             charge_ret    [ Ports];
  logic        [CellCountW-1:0]            queue_cells   [Queues];
  logic        [       PGS-1:0]            xoff          [ Ports];
  pg_usage_t                               pg_usage      [ Ports] [PGS];
  logic        [CellCountW-1:0]            shared_used;

  // Multicast copies and release
  logic                                    mc_done_valid [ Ports];
  walk_job_t                               mc_done       [ Ports];
  logic                                    mc_done_ready [ Ports];
  logic                                    rel_valid     [ Banks];
  walk_job_t                               rel_job       [ Banks];
  logic                                    rel_ready     [ Banks];
  logic                                    gt_req_valid;
  gt_req_t                                 gt_req;
  logic                                    gt_rsp_valid;
  port_mask_t                              gt_rsp;

  // Shapers
  logic                                    port_urgent   [ Ports];

  // Statistics
  port_event_t                             rx_event      [ Ports];
  port_event_t                             tx_event      [ Ports];
  adm_event_t                              adm_event     [ Ports];
  ecc_report_t                             ecc_report    [ Banks];

  // ---------------------------------------------------------------------------
  // Ingress ports
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < Ports; port++) begin : g_ingress
    dtm_ingress #(
        .CFG         (CFG),
        .PORT        (port),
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
        .rst_n        (rst_sync_n),
        .ready_rst_n  (ready_rst_n[port]),
        .s_axis_tvalid(s_axis_tvalid[port]),
        .s_axis_tready(s_axis_tready[port]),
        .s_axis_tdata (s_axis_tdata[port]),
        .s_axis_tkeep (s_axis_tkeep[port]),
        .s_axis_tlast (s_axis_tlast[port]),
        .s_axis_tuser (s_axis_tuser[port]),
        .hdr_valid    (hdr_valid[port]),
        .hdr          (hdr[port]),
        .adm_rsp_valid(adm_rsp_valid[port]),
        .adm_rsp      (adm_rsp[port]),
        .wr_req_valid (wr_req_valid[port]),
        .wr_req       (wr_req[port]),
        .cell_data    (cell_data[port]),
        .wr_gnt_valid (wr_gnt_valid[port]),
        .wr_gnt_cell  (wr_gnt_cell[port]),
        .progress     (progress[port]),
        .enq_valid    (enq_valid[port]),
        .enq_req      (enq_req[port]),
        .enq_ready    (enq_ready[port]),
        .walk_valid   (walk_valid[port]),
        .walk_job     (walk_job[port]),
        .walk_ready   (walk_ready[port]),
        .single_valid (single_valid[port]),
        .single_job   (single_job[port]),
        .charge_ret   (charge_ret[port]),
        .rx_event     (rx_event[port]),
        .cfg          (cfg)
    );
  end

  // ---------------------------------------------------------------------------
  // Multicast replicator
  // ---------------------------------------------------------------------------

  dtm_replicator #(
      .CFG        (CFG),
      .hdr_req_t  (hdr_req_t),
      .adm_req_t  (adm_req_t),
      .enq_req_t  (enq_req_t),
      .port_mask_t(port_mask_t),
      .gt_req_t   (gt_req_t),
      .rt_cfg_t   (rt_cfg_t)
  ) u_replicator (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .hdr_valid    (hdr_valid),
      .hdr          (hdr),
      .adm_req_valid(adm_req_valid),
      .adm_req      (adm_req),
      .enq_valid    (enq_valid),
      .enq_req      (enq_req),
      .enq_ready    (enq_ready),
      .stream_valid (stream_valid),
      .stream_head  (stream_head),
      .stream_ack   (stream_ack),
      .gt_req_valid (gt_req_valid),
      .gt_req       (gt_req),
      .gt_rsp_valid (gt_rsp_valid),
      .gt_rsp       (gt_rsp),
      .cfg          (cfg)
  );

  dtm_mc_refcount #(
      .CFG       (CFG),
      .bank_wr_t (bank_wr_t),
      .walk_job_t(walk_job_t)
  ) u_mc_refcount (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .bank_wr      (bank_wr),
      .mc_done_valid(mc_done_valid),
      .mc_done      (mc_done),
      .mc_done_ready(mc_done_ready),
      .rel_valid    (rel_valid),
      .rel_job      (rel_job),
      .rel_ready    (rel_ready)
  );

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------

  dtm_admission #(
      .CFG         (CFG),
      .adm_req_t   (adm_req_t),
      .adm_rsp_t   (adm_rsp_t),
      .admit_t     (admit_t),
      .release_t   (release_t),
      .rd_req_t    (rd_req_t),
      .charge_ret_t(charge_ret_t),
      .adm_event_t (adm_event_t),
      .pg_usage_t  (pg_usage_t),
      .rt_cfg_t    (rt_cfg_t)
  ) u_admission (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .adm_req_valid(adm_req_valid),
      .adm_req      (adm_req),
      .adm_rsp_valid(adm_rsp_valid),
      .adm_rsp      (adm_rsp),
      .release_cell (release_cell),
      .wk_free_valid(wk_free_valid),
      .wk_free      (wk_free),
      .rel_free_valid(rel_free_valid),
      .rel_free     (rel_free),
      .charge_ret   (charge_ret),
      .deq_valid    (deq_desc_valid),
      .adm_event    (adm_event),
      .queue_cells  (queue_cells),
      .pg_usage     (pg_usage),
      .shared_used_total(shared_used),
      .xoff         (xoff),
      .cfg          (cfg)
  );

  for (genvar port = 0; port < Ports; port++) begin : g_xoff
    assign xoff_tx[port] = xoff[port];
  end

  // ---------------------------------------------------------------------------
  // Distributor, buffer and link memory
  // ---------------------------------------------------------------------------

  dtm_distributor #(
      .CFG      (CFG),
      .wr_req_t (wr_req_t),
      .cell_id_t(cell_id_t),
      .bank_wr_t(bank_wr_t),
      .link_wr_t(link_wr_t),
      .bank_rd_t(bank_rd_t),
      .rd_req_t (rd_req_t)
  ) u_distributor (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .wr_req_valid(wr_req_valid),
      .wr_req      (wr_req),
      .wr_gnt_valid(wr_gnt_valid),
      .wr_gnt_cell (wr_gnt_cell),
      .bank_wr     (bank_wr),
      .link_wr     (link_wr),
      .bank_rd     (bank_rd),
      .wk_free_valid(wk_free_valid),
      .wk_free     (wk_free),
      .rel_free_valid(rel_free_valid),
      .rel_free    (rel_free),
      .free_cells  (free_cells)
  );

  dtm_buffer #(
      .CFG         (CFG),
      .bank_wr_t   (bank_wr_t),
      .bank_rd_t   (bank_rd_t),
      .rd_data_t   (rd_data_t),
      .ecc_report_t(ecc_report_t)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .bank_wr   (bank_wr),
      .cell_data (cell_data),
      .bank_rd   (bank_rd),
      .rd_data   (rd_data),
      .ecc_report(ecc_report)
  );

  dtm_link_memory #(
      .CFG       (CFG),
      .cell_id_t (cell_id_t),
      .link_wr_t (link_wr_t),
      .bank_rd_t (bank_rd_t),
      .bank_wr_t (bank_wr_t),
      .ptr_ret_t (ptr_ret_t),
      .walk_job_t(walk_job_t),
      .rd_req_t  (rd_req_t)
  ) u_link_memory (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .link_wr     (link_wr),
      .bank_wr     (bank_wr),
      .bank_rd     (bank_rd),
      .ptr_ret     (ptr_ret),
      .walk_valid  (walk_valid),
      .walk_job    (walk_job),
      .walk_ready  (walk_ready),
      .single_valid(single_valid),
      .single_job  (single_job),
      .rel_valid   (rel_valid),
      .rel_job     (rel_job),
      .rel_ready   (rel_ready),
      .wk_req_valid(wk_req_valid),
      .wk_req      (wk_req),
      .wk_gnt      (wk_gnt),
      .wk_free_valid(wk_free_valid),
      .wk_free     (wk_free),
      .rel_free_valid(rel_free_valid),
      .rel_free    (rel_free)
  );

  // ---------------------------------------------------------------------------
  // Queue manager slices
  // ---------------------------------------------------------------------------

  for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
    logic  [CLASSES-1:0]            slice_q_ready   [2];
    logic  [CLASSES-1:0][LEN_W-1:0] slice_q_len     [2];
    logic  [CLASSES-1:0]            slice_q_backlog [2];
    logic                           slice_deq_valid [2];
    logic  [CLASS_W-1:0]            slice_deq_tc    [2];
    logic                           slice_desc_valid[2];
    desc_t                          slice_desc      [2];

    dtm_qm_slice #(
        .CFG      (CFG),
        .SLICE    (slice),
        .enq_req_t(enq_req_t),
        .desc_t   (desc_t)
    ) u_qm_slice (
        .clk           (clk),
        .rst_n         (rst_sync_n),
        .stream_valid  (stream_valid),
        .stream_head   (stream_head),
        .stream_ack    (slice_ack[slice]),
        .q_ready       (slice_q_ready),
        .q_len         (slice_q_len),
        .q_backlog     (slice_q_backlog),
        .deq_valid     (slice_deq_valid),
        .deq_tc        (slice_deq_tc),
        .deq_desc_valid(slice_desc_valid),
        .deq_desc      (slice_desc)
    );

    for (genvar half = 0; half < 2; half++) begin : g_port
      assign q_ready[2*slice+half]        = slice_q_ready[half];
      assign q_len[2*slice+half]          = slice_q_len[half];
      assign q_backlog[2*slice+half]      = slice_q_backlog[half];
      assign slice_deq_valid[half]        = deq_valid[2*slice+half];
      assign slice_deq_tc[half]           = deq_tc[2*slice+half];
      assign deq_desc_valid[2*slice+half] = slice_desc_valid[half];
      assign deq_desc[2*slice+half]       = slice_desc[half];
    end
  end

  // Each slice answers for the two target bits of its own ports
  for (genvar stream = 0; stream < Ports; stream++) begin : g_stream_ack
    for (genvar slice = 0; slice < Slices; slice++) begin : g_slice_bits
      assign stream_ack[stream][2*slice+:2] = slice_ack[slice][stream];
    end
  end

  // ---------------------------------------------------------------------------
  // Egress schedulers and egress ports
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < Ports; port++) begin : g_egress
    dtm_egress_sched #(
        .CFG     (CFG),
        .PORT    (port),
        .rt_cfg_t(rt_cfg_t)
    ) u_egress_sched (
        .clk        (clk),
        .rst_n      (rst_sync_n),
        .q_ready    (q_ready[port]),
        .q_len      (q_len[port]),
        .q_backlog  (q_backlog[port]),
        .pause      (pause_rx[port]),
        .egr_ready  (egr_ready[port]),
        .deq_valid  (deq_valid[port]),
        .deq_tc     (deq_tc[port]),
        .port_urgent(port_urgent[port]),
        .cfg_commit (cfg_commit),
        .cfg        (cfg)
    );

    dtm_egress #(
        .CFG         (CFG),
        .PORT        (port),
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
        .rst_n         (rst_sync_n),
        .deq_desc_valid(deq_desc_valid[port]),
        .deq_desc      (deq_desc[port]),
        .egr_ready     (egr_ready[port]),
        .rd_req_valid  (rd_req_valid[port]),
        .rd_req        (rd_req[port]),
        .rd_gnt        (rd_gnt[port]),
        .ptr_ret       (ptr_ret[port]),
        .rd_data       (rd_data[port]),
        .progress      (progress),
        .port_urgent   (port_urgent[port]),
        .mc_done_valid (mc_done_valid[port]),
        .mc_done       (mc_done[port]),
        .mc_done_ready (mc_done_ready[port]),
        .m_axis_tvalid (m_axis_tvalid[port]),
        .m_axis_tready (m_axis_tready[port]),
        .m_axis_tdata  (m_axis_tdata[port]),
        .m_axis_tkeep  (m_axis_tkeep[port]),
        .m_axis_tlast  (m_axis_tlast[port]),
        .m_axis_tuser  (m_axis_tuser[port]),
        .tx_event      (tx_event[port]),
        .cfg           (cfg)
    );
  end

  // ---------------------------------------------------------------------------
  // Read scheduler
  // ---------------------------------------------------------------------------

  dtm_read_sched #(
      .CFG      (CFG),
      .rd_req_t (rd_req_t),
      .bank_rd_t(bank_rd_t),
      .release_t(release_t)
  ) u_read_sched (
      .clk         (clk),
      .rst_n       (rst_sync_n),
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
  // Control
  // ---------------------------------------------------------------------------

  dtm_control #(
      .CFG         (CFG),
      .port_event_t(port_event_t),
      .adm_event_t (adm_event_t),
      .ecc_report_t(ecc_report_t),
      .pg_usage_t  (pg_usage_t),
      .desc_t      (desc_t),
      .enq_req_t   (enq_req_t),
      .gt_req_t    (gt_req_t),
      .port_mask_t (port_mask_t),
      .rt_cfg_t    (rt_cfg_t)
  ) u_control (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .ready_rst_n   (ready_rst_n[ControlReady]),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .cfg           (cfg),
      .cfg_commit    (cfg_commit),
      .gt_req_valid  (gt_req_valid),
      .gt_req        (gt_req),
      .gt_rsp_valid  (gt_rsp_valid),
      .gt_rsp        (gt_rsp),
      .rx_event      (rx_event),
      .tx_event      (tx_event),
      .adm_event     (adm_event),
      .ecc_report    (ecc_report),
      .queue_cells   (queue_cells),
      .pg_usage      (pg_usage),
      .shared_used   (shared_used),
      .free_cells    (free_cells),
      .stream_valid  (stream_valid),
      .stream_head   (stream_head),
      .stream_ack    (stream_ack),
      .deq_desc_valid(deq_desc_valid),
      .deq_desc      (deq_desc),
      .irq           (irq)
  );

endmodule
