// =============================================================================
// dtm_ingress_intake.sv : ingress beat intake, staging and decisions
// =============================================================================

module dtm_ingress_intake #(
    parameter dtm_pkg::cfg_t CFG          = dtm_pkg::FULL_CFG,
    parameter type           hdr_req_t    = logic,
    parameter type           adm_rsp_t    = logic,
    parameter type           beat_side_t  = logic,
    parameter type           beat_t       = logic,
    parameter type           frame_info_t = logic,
    parameter type           decision_t   = logic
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
    input  logic              [                1:0] stage_pops,
    input  logic                                    info_pop,
    input  logic                                    decision_pop,
    output logic                                    have_one,
    output logic                                    have_two,
    output beat_t                                   head0,
    output beat_t                                   head1,
    output frame_info_t                             info_head,
    output logic                                    info_empty,
    output decision_t                               decision_head,
    output logic                                    decision_empty
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned StageBeats = 16;
  localparam int unsigned StagePtrW = $clog2(StageBeats);
  localparam int unsigned StageCountW = $clog2(StageBeats + 1);
  localparam int unsigned BeatBytesW = $clog2(dtm_pkg::BEAT_BYTES + 1);
  localparam int unsigned CopiesW = PortW + 1;

  // ===========================================================================
  // Intake and header
  // ===========================================================================

  logic                          in_frame;
  logic                          beat_accept;
  logic                          first_accept;
  beat_t                         beat_in;
  frame_info_t                   info_in;

  logic        [  StagePtrW-1:0] stage_wr_ptr;
  logic        [  StagePtrW-1:0] stage_rd_ptr;
  logic        [StageCountW-1:0] stage_count;
  logic                          stage_full;

  // Ready is gated by a copy of the synchronizer's last stage, not by rst_n.
  // A flop cleared by the reset would hold tready low for a cycle after
  // reset, and rst_n itself would put the reset tree on a chip output path.
  assign s_axis_tready = ready_rst_n && !stage_full;
  assign beat_accept   = s_axis_tvalid && s_axis_tready;
  assign first_accept  = beat_accept && !in_frame;

  always_comb begin
    beat_in.data       = s_axis_tdata;
    beat_in.side.bytes = BeatBytesW'($countones(s_axis_tkeep));
    beat_in.side.last  = s_axis_tlast;
    beat_in.side.err   = s_axis_tuser.err;
  end

  always_comb begin
    info_in.len   = s_axis_tuser.sb.len;
    info_in.tc    = s_axis_tuser.sb.tc;
    info_in.pg    = s_axis_tuser.sb.pg;
    info_in.cells = dtm_pkg::len_to_cells(s_axis_tuser.sb.len);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame  <= 1'b0;
      hdr_valid <= 1'b0;
    end else begin
      if (beat_accept) begin
        in_frame <= !s_axis_tlast;
      end
      hdr_valid <= first_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (first_accept) begin
      hdr.sb <= s_axis_tuser.sb;
    end
  end

  // ===========================================================================
  // Staging buffer, frame info and decisions
  // ===========================================================================
  // A frame's info entry and its decision are both popped with its first beat.
  // Each frame holding an entry still has its first beat in staging, so
  // neither FIFO can hold more frames than staging holds beats.

  logic                                 info_full;
  logic      [$clog2(StageBeats+1)-1:0] info_count;

  decision_t                            decision_in;
  logic                                 decision_full;
  logic      [$clog2(StageBeats+1)-1:0] decision_count;

  always_comb begin
    decision_in.accept  = adm_rsp.accept;
    decision_in.ecn     = adm_rsp.ecn;
    decision_in.ct      = adm_rsp.ct;
    decision_in.copies  = CopiesW'($countones(adm_rsp.targets));
    decision_in.mcast   = ($countones(adm_rsp.targets) > 1);
    decision_in.targets = adm_rsp.targets;
  end

  // Data and side band are kept in separate arrays so that neither exceeds
  // the 4,096 bits the flow accepts for an array in flops. Two read ports let
  // the drain take two beats per cycle and work off the backlog that builds
  // up while a frame waits for its decision.
  logic       [dtm_pkg::BEAT_W-1:0] stage_data[StageBeats];
  beat_side_t                       stage_side[StageBeats];

  assign stage_full = (stage_count == StageCountW'(StageBeats));
  assign have_one   = (stage_count != '0);
  assign have_two   = (stage_count > StageCountW'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_wr_ptr <= '0;
      stage_rd_ptr <= '0;
      stage_count  <= '0;
    end else begin
      stage_wr_ptr <= stage_wr_ptr + StagePtrW'(beat_accept);
      stage_rd_ptr <= stage_rd_ptr + StagePtrW'(stage_pops);
      stage_count  <= stage_count + StageCountW'(beat_accept) - StageCountW'(stage_pops);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      stage_data[stage_wr_ptr] <= beat_in.data;
      stage_side[stage_wr_ptr] <= beat_in.side;
    end
  end

  always_comb begin
    head0.data = stage_data[stage_rd_ptr];
    head0.side = stage_side[stage_rd_ptr];
    head1.data = stage_data[stage_rd_ptr+1'b1];
    head1.side = stage_side[stage_rd_ptr+1'b1];
  end

  dtm_fifo #(
      .T    (frame_info_t),
      .DEPTH(StageBeats)
  ) u_info (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (first_accept),
      .push_data(info_in),
      .pop      (info_pop),
      .head     (info_head),
      .empty    (info_empty),
      .full     (info_full),
      .count    (info_count)
  );

  dtm_fifo #(
      .T    (decision_t),
      .DEPTH(StageBeats)
  ) u_decision (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (adm_rsp_valid),
      .push_data(decision_in),
      .pop      (decision_pop),
      .head     (decision_head),
      .empty    (decision_empty),
      .full     (decision_full),
      .count    (decision_count)
  );

  // Drop reasons are counted by admission
  // verilator lint_off UNUSEDSIGNAL
  dtm_pkg::drop_e reason_unused;
  assign reason_unused = adm_rsp.reason;
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Headers still waiting for their decision, and those past the latency bound
  localparam int unsigned AdmLatMax = dtm_pkg::ADM_LAT_MAX;

  logic [AdmLatMax-1:0] hdr_history;
  int                   hdr_pending;
  int                   hdr_overdue;
  int                   hdr_overdue_now;

  assign hdr_overdue_now = hdr_overdue + int'(hdr_history[AdmLatMax-1]) - int'(adm_rsp_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_history <= '0;
      hdr_pending <= 0;
      hdr_overdue <= 0;
    end else begin
      hdr_history <= {hdr_history[AdmLatMax-2:0], hdr_valid};
      hdr_pending <= hdr_pending + int'(hdr_valid) - int'(adm_rsp_valid);
      hdr_overdue <= hdr_overdue_now;
    end
  end

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("tready high in reset");

  a_rsp_has_header :
  assert property (@(posedge clk) disable iff (!rst_n) adm_rsp_valid |-> hdr_pending > 0)
  else $error("admission answer without a header waiting");

  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_overdue_now <= 0)
  else $error("admission answer later than %0d cycles after its header", AdmLatMax);

  a_stage_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(info_count) <= int'(stage_count) && int'(decision_count) <= int'(stage_count))
  else $error("more frames pending than beats staged");

  a_no_decision_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_rsp_valid |-> !decision_full || decision_pop)
  else $error("decision FIFO overflow");

  a_info_room :
  assert property (@(posedge clk) disable iff (!rst_n) first_accept |-> !info_full || info_pop)
  else $error("frame info FIFO overflow");

  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) stage_count <= StageCountW'(StageBeats))
  else $error("staging count out of range");
`endif

endmodule
