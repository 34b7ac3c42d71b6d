// =============================================================================
// dtm_pnr_qm_slice_main.sv : slice enqueue match, lane lists and prefetch
// =============================================================================

module dtm_pnr_qm_slice_main
  import dtm_pnr_pkg::*;
(
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic     [Ports-1:0]                                           stream_valid,
    input  enq_req_t [Ports-1:0]                                           stream_head,
    output logic     [Ports-1:0][                 1:0]                     stream_ack,
    output logic     [      1:0][dtm_pkg::CLASSES-1:0]                     q_ready,
    output logic     [      1:0][dtm_pkg::CLASSES-1:0][dtm_pkg::LEN_W-1:0] q_len,
    output logic     [      1:0][dtm_pkg::CLASSES-1:0]                     q_backlog,
    input  logic     [      1:0]                                           deq_valid,
    input  logic     [      1:0][dtm_pkg::CLASS_W-1:0]                     deq_tc,
    output logic     [      1:0]                                           deq_desc_valid,
    output desc_t    [      1:0]                                           deq_desc
);

  // ---------------------------------------------------------------------------
  // Unpacked unit ports
  // ---------------------------------------------------------------------------

  logic                                                unit_stream_valid  [Ports];
  enq_req_t                                            unit_stream_head   [Ports];
  logic     [                 1:0]                     unit_stream_ack    [Ports];
  logic     [dtm_pkg::CLASSES-1:0]                     unit_q_ready       [    2];
  logic     [dtm_pkg::CLASSES-1:0][dtm_pkg::LEN_W-1:0] unit_q_len         [    2];
  logic     [dtm_pkg::CLASSES-1:0]                     unit_q_backlog     [    2];
  logic                                                unit_deq_valid     [    2];
  logic     [dtm_pkg::CLASS_W-1:0]                     unit_deq_tc        [    2];
  logic                                                unit_deq_desc_valid[    2];
  desc_t                                               unit_deq_desc      [    2];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign unit_stream_valid[port] = stream_valid[port];
    assign unit_stream_head[port]  = stream_head[port];
    assign stream_ack[port]        = unit_stream_ack[port];
  end

  for (genvar half = 0; half < 2; half++) begin : g_half
    assign q_ready[half]        = unit_q_ready[half];
    assign q_len[half]          = unit_q_len[half];
    assign q_backlog[half]      = unit_q_backlog[half];
    assign unit_deq_valid[half] = deq_valid[half];
    assign unit_deq_tc[half]    = deq_tc[half];
    assign deq_desc_valid[half] = unit_deq_desc_valid[half];
    assign deq_desc[half]       = unit_deq_desc[half];
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  // The eight descriptor pools are laid out as four qm_slice_lanes partitions.
  // qm_slice_cut.tcl removes them before synthesis and turns their ports into
  // partition ports named lane<n>_<port>.

  dtm_qm_slice #(
      .CFG      (CFG),
      .SLICE    (0),
      .enq_req_t(enq_req_t),
      .desc_t   (desc_t)
  ) u_qm_slice (
      .clk           (clk),
      .rst_n         (rst_n),
      .stream_valid  (unit_stream_valid),
      .stream_head   (unit_stream_head),
      .stream_ack    (unit_stream_ack),
      .q_ready       (unit_q_ready),
      .q_len         (unit_q_len),
      .q_backlog     (unit_q_backlog),
      .deq_valid     (unit_deq_valid),
      .deq_tc        (unit_deq_tc),
      .deq_desc_valid(unit_deq_desc_valid),
      .deq_desc      (unit_deq_desc)
  );

endmodule
