// =============================================================================
// dtm_egress.sv : per-port cell reads, reassembly and frame output
// =============================================================================

module dtm_egress #(
    parameter  dtm_pkg::cfg_t CFG          = dtm_pkg::FULL_CFG,
    parameter  int unsigned   PORT         = 0,
    parameter  type           desc_t       = logic,
    parameter  type           rd_req_t     = logic,
    parameter  type           ptr_ret_t    = logic,
    parameter  type           rd_data_t    = logic,
    parameter  type           progress_t   = logic,
    parameter  type           walk_job_t   = logic,
    parameter  type           port_event_t = logic,
    parameter  type           rt_cfg_t     = logic,
    localparam int unsigned   Ports        = CFG.ports
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     deq_desc_valid,
    input  desc_t                                    deq_desc,
    output logic                                     egr_ready,
    output logic                                     rd_req_valid  [    2],
    output rd_req_t                                  rd_req        [    2],
    input  logic                                     rd_gnt        [    2],
    input  ptr_ret_t                                 ptr_ret,
    input  rd_data_t                                 rd_data,
    input  progress_t                                progress      [Ports],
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

  import dtm_pkg::*;

  localparam int unsigned SlotW = $clog2(EGR_FIFO_CELLS);
  localparam int unsigned CountW = SlotW + 1;
  localparam int unsigned Slots = dtm_pkg::EGR_FIFO_CELLS;
  localparam int unsigned NeedW = SlotW + 1;
  localparam int unsigned TailW = $clog2(CELL_BYTES);
  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned DescDepth = 4;
  localparam int unsigned DescCountW = $clog2(DescDepth + 1);
  localparam int unsigned MaxChosen = 6;
  localparam int unsigned ChosenW = $clog2(MaxChosen + 1) + 1;

  // Cell description kept per FIFO slot
  typedef struct packed {
    logic             sop;
    logic             eop;
    logic [TailW-1:0] tail;
    logic [NeedW-1:0] need;
    logic             ecn;
    logic             ct;
    logic [PortW-1:0] src;
  } slot_meta_t;

  // ---------------------------------------------------------------------------
  // Read engines and output stage
  // ---------------------------------------------------------------------------

  logic       [DescCountW-1:0] desc_count_next;
  logic                        slot_free;
  logic       [     SlotW-1:0] alloc_slot;
  logic       [    CountW-1:0] filled_count;
  logic       [    CountW-1:0] flight_count;
  logic                        sending;
  logic       [     Slots-1:0] pending_slots;
  logic       [    CountW-1:0] frame_held;
  logic                        create;
  slot_meta_t                  create_meta;
  logic                        hold_valid      [2];
  logic       [     SlotW-1:0] hold_slot       [2];
  logic                        age_wait        [2];
  logic                        read_idle;
  logic                        packet_gone;
  logic                        output_idle;

  dtm_egress_read #(
      .CFG        (CFG),
      .PORT       (PORT),
      .desc_t     (desc_t),
      .rd_req_t   (rd_req_t),
      .ptr_ret_t  (ptr_ret_t),
      .progress_t (progress_t),
      .walk_job_t (walk_job_t),
      .rt_cfg_t   (rt_cfg_t),
      .slot_meta_t(slot_meta_t)
  ) u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .deq_desc_valid (deq_desc_valid),
      .deq_desc       (deq_desc),
      .desc_count_next(desc_count_next),
      .slot_free      (slot_free),
      .alloc_slot     (alloc_slot),
      .filled_count   (filled_count),
      .flight_count   (flight_count),
      .sending        (sending),
      .pending_slots  (pending_slots),
      .frame_held     (frame_held),
      .create         (create),
      .create_meta    (create_meta),
      .rd_req_valid   (rd_req_valid),
      .rd_req         (rd_req),
      .rd_gnt         (rd_gnt),
      .ptr_ret        (ptr_ret),
      .progress       (progress),
      .port_urgent    (port_urgent),
      .mc_done_valid  (mc_done_valid),
      .mc_done        (mc_done),
      .mc_done_ready  (mc_done_ready),
      .hold_valid     (hold_valid),
      .hold_slot      (hold_slot),
      .age_wait       (age_wait),
      .read_idle      (read_idle),
      .cfg            (cfg)
  );

  dtm_egress_output #(
      .PORT        (PORT),
      .ptr_ret_t   (ptr_ret_t),
      .rd_data_t   (rd_data_t),
      .port_event_t(port_event_t),
      .rt_cfg_t    (rt_cfg_t),
      .slot_meta_t (slot_meta_t)
  ) u_output (
      .clk          (clk),
      .rst_n        (rst_n),
      .create       (create),
      .create_meta  (create_meta),
      .alloc_slot   (alloc_slot),
      .slot_free    (slot_free),
      .filled_count (filled_count),
      .flight_count (flight_count),
      .sending      (sending),
      .pending_slots(pending_slots),
      .frame_held   (frame_held),
      .ptr_ret      (ptr_ret),
      .rd_data      (rd_data),
      .hold_valid   (hold_valid),
      .hold_slot    (hold_slot),
      .age_wait     (age_wait),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .tx_event     (tx_event),
      .packet_gone  (packet_gone),
      .output_idle  (output_idle),
      .cfg          (cfg)
  );

  // ---------------------------------------------------------------------------
  // Chosen packets and egr_ready
  // ---------------------------------------------------------------------------
  // A packet counts from its descriptor until its first beat is transferred,
  // or until it is dropped whole before its start.

  logic [ChosenW-1:0] chosen_count;
  logic [ChosenW-1:0] chosen_count_next;

  assign chosen_count_next = chosen_count + ChosenW'(deq_desc_valid) - ChosenW'(packet_gone);

  // Two places are kept free below the bound. One covers a dequeue the
  // scheduler may already have in flight, the other the dequeue it can decide
  // while egr_ready is high. The descriptor queue term is still needed while
  // the older engine reads a packet that has already started.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen_count <= '0;
      egr_ready    <= 1'b0;
    end else begin
      chosen_count <= chosen_count_next;
      egr_ready    <= (chosen_count_next <= ChosenW'(MaxChosen - 2)) &&
                      (desc_count_next <= DescCountW'(DescDepth - 2));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_chosen_bound :
  assert property (@(posedge clk) disable iff (!rst_n) chosen_count <= ChosenW'(MaxChosen))
  else $error("port %0d: more than %0d chosen packets not started", PORT, MaxChosen);
  a_chosen_start :
  assert property (@(posedge clk) disable iff (!rst_n) packet_gone |-> chosen_count != '0)
  else $error("port %0d: frame start without a chosen packet", PORT);
  a_chosen_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_idle && output_idle |-> chosen_count == '0)
  else $error("port %0d: chosen packet count left over with the port empty", PORT);
`endif

endmodule
