// =============================================================================
// dtm_ingress.sv : per-port frame intake, cell assembly and enqueue
// =============================================================================

module dtm_ingress #(
    parameter dtm_pkg::cfg_t CFG          = dtm_pkg::FULL_CFG,
    parameter int unsigned   PORT         = 0,
    parameter type           hdr_req_t    = logic,
    parameter type           adm_rsp_t    = logic,
    parameter type           wr_req_t     = logic,
    parameter type           cell_id_t    = logic,
    parameter type           progress_t   = logic,
    parameter type           enq_req_t    = logic,
    parameter type           walk_job_t   = logic,
    parameter type           charge_ret_t = logic,
    parameter type           port_event_t = logic,
    parameter type           rt_cfg_t     = logic
) (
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

  // ===========================================================================
  // Sizes and shared types
  // ===========================================================================

  localparam int unsigned Ports = CFG.ports;
  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned BeatBytesW = $clog2(dtm_pkg::BEAT_BYTES + 1);
  localparam int unsigned CellsW = dtm_pkg::CELLS_W;
  localparam int unsigned CopiesW = PortW + 1;

  typedef logic [Ports-1:0] target_mask_t;

  typedef struct packed {
    logic [BeatBytesW-1:0] bytes;
    logic                  last;
    logic                  err;
  } beat_side_t;

  typedef struct packed {
    logic [dtm_pkg::BEAT_W-1:0] data;
    beat_side_t                 side;
  } beat_t;

  typedef struct packed {
    logic [dtm_pkg::LEN_W-1:0]   len;
    logic [dtm_pkg::CLASS_W-1:0] tc;
    logic [dtm_pkg::PG_W-1:0]    pg;
    logic [CellsW-1:0]           cells;
  } frame_info_t;

  typedef struct packed {
    logic               accept;
    logic               ecn;
    logic               ct;
    logic               mcast;
    logic [CopiesW-1:0] copies;
    target_mask_t       targets;
  } decision_t;

  // ===========================================================================
  // Intake and staging
  // ===========================================================================

  logic              have_one;
  logic              have_two;
  beat_t             head0;
  beat_t             head1;
  frame_info_t       info_head;
  logic              info_empty;
  decision_t         decision_head;
  logic              decision_empty;
  logic        [1:0] stage_pops;
  logic              info_pop;
  logic              decision_pop;

  dtm_ingress_intake #(
      .CFG         (CFG),
      .hdr_req_t   (hdr_req_t),
      .adm_rsp_t   (adm_rsp_t),
      .beat_side_t (beat_side_t),
      .beat_t      (beat_t),
      .frame_info_t(frame_info_t),
      .decision_t  (decision_t)
  ) u_intake (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready_rst_n   (ready_rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .hdr_valid     (hdr_valid),
      .hdr           (hdr),
      .adm_rsp_valid (adm_rsp_valid),
      .adm_rsp       (adm_rsp),
      .stage_pops    (stage_pops),
      .info_pop      (info_pop),
      .decision_pop  (decision_pop),
      .have_one      (have_one),
      .have_two      (have_two),
      .head0         (head0),
      .head1         (head1),
      .info_head     (info_head),
      .info_empty    (info_empty),
      .decision_head (decision_head),
      .decision_empty(decision_empty)
  );

  // ===========================================================================
  // Cell assembly, write request and enqueue
  // ===========================================================================

  dtm_ingress_cells #(
      .CFG         (CFG),
      .PORT        (PORT),
      .wr_req_t    (wr_req_t),
      .cell_id_t   (cell_id_t),
      .progress_t  (progress_t),
      .enq_req_t   (enq_req_t),
      .walk_job_t  (walk_job_t),
      .charge_ret_t(charge_ret_t),
      .port_event_t(port_event_t),
      .beat_t      (beat_t),
      .frame_info_t(frame_info_t),
      .decision_t  (decision_t)
  ) u_cells (
      .clk           (clk),
      .rst_n         (rst_n),
      .have_one      (have_one),
      .have_two      (have_two),
      .head0         (head0),
      .head1         (head1),
      .info_head     (info_head),
      .info_empty    (info_empty),
      .decision_head (decision_head),
      .decision_empty(decision_empty),
      .stage_pops    (stage_pops),
      .info_pop      (info_pop),
      .decision_pop  (decision_pop),
      .wr_req_valid  (wr_req_valid),
      .wr_req        (wr_req),
      .cell_data     (cell_data),
      .wr_gnt_valid  (wr_gnt_valid),
      .wr_gnt_cell   (wr_gnt_cell),
      .progress      (progress),
      .enq_valid     (enq_valid),
      .enq_req       (enq_req),
      .enq_ready     (enq_ready),
      .walk_valid    (walk_valid),
      .walk_job      (walk_job),
      .walk_ready    (walk_ready),
      .single_valid  (single_valid),
      .single_job    (single_job),
      .charge_ret    (charge_ret),
      .rx_event      (rx_event)
  );

  // The cut-through choice arrives with the decision, so the run-time
  // configuration is not read here
  // verilator lint_off UNUSEDSIGNAL
  rt_cfg_t cfg_unused;
  assign cfg_unused = cfg;
  // verilator lint_on UNUSEDSIGNAL

endmodule
