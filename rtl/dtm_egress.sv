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

  localparam int unsigned Slots = EGR_FIFO_CELLS;
  localparam int unsigned SlotW = TAG_W;
  localparam int unsigned CountW = SlotW + 1;
  localparam int unsigned BeatIdxW = $clog2(CELL_BEATS);
  localparam int unsigned ByteIdxW = $clog2(BEAT_BYTES);
  localparam int unsigned TailW = BeatIdxW + ByteIdxW;
  localparam int unsigned NeedW = 4;
  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned AddrW = dtm_pkg::bank_w(CFG) + dtm_pkg::row_w(CFG);
  localparam int unsigned DescDepth = 4;
  localparam int unsigned DescCountW = $clog2(DescDepth + 1);
  localparam int unsigned MaxInFlight = 4;
  localparam int unsigned MaxChosen = 6;
  localparam int unsigned ChosenW = $clog2(MaxChosen + 1) + 1;

  typedef logic [AddrW-1:0] addr_t;

  // Packet fields kept by a read engine
  typedef struct packed {
    logic [LEN_W-1:0]   len;
    logic [TailW-1:0]   tail;
    logic [NeedW-1:0]   need;
    logic               ecn;
    logic [PortW-1:0]   src;
    logic [PG_W-1:0]    pg;
    logic [CLASS_W-1:0] tc;
  } packet_t;

  // Per-slot cell description for the output side
  typedef struct packed {
    logic             sop;
    logic             eop;
    logic [TailW-1:0] tail;
    logic [NeedW-1:0] need;
    logic             ecn;
    logic [LEN_W-1:0] len;
  } slot_meta_t;

  typedef enum logic [1:0] {
    ENGINE_IDLE,
    ENGINE_SLOT,
    ENGINE_REQ,
    ENGINE_PTR
  } engine_state_e;

  // ---------------------------------------------------------------------------
  // Descriptor queue
  // ---------------------------------------------------------------------------

  desc_t                  desc_head;
  logic                   desc_empty;
  logic                   desc_full;
  logic  [DescCountW-1:0] desc_count;
  logic                   desc_pop;
  logic  [DescCountW-1:0] desc_count_next;

  dtm_fifo #(
      .T    (desc_t),
      .DEPTH(DescDepth)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (deq_desc_valid),
      .push_data(deq_desc),
      .pop      (desc_pop),
      .head     (desc_head),
      .empty    (desc_empty),
      .full     (desc_full),
      .count    (desc_count)
  );

  assign desc_count_next = desc_count + DescCountW'(deq_desc_valid) - DescCountW'(desc_pop);

  // Packet fields of the queue head
  packet_t             desc_packet;
  logic    [NeedW-1:0] start_cells;

  // A start threshold of 0 is taken as 1, so a frame never starts empty. One
  // above the FIFO size is taken as the FIFO size, the most that can wait.
  always_comb begin
    if (cfg.egr_start == '0) begin
      start_cells = NeedW'(1);
    end else if (cfg.egr_start > NeedW'(Slots)) begin
      start_cells = NeedW'(Slots);
    end else begin
      start_cells = cfg.egr_start;
    end
  end

  always_comb begin
    desc_packet.len = desc_head.len;
    desc_packet.tail = TailW'(desc_head.len) - 1'b1;
    desc_packet.need = (desc_head.cells < CELLS_W'(start_cells)) ? NeedW'(desc_head.cells)
                                                                 : start_cells;
    desc_packet.ecn = desc_head.ecn;
    desc_packet.src = desc_head.src;
    desc_packet.pg = desc_head.pg;
    desc_packet.tc = desc_head.tc;
  end

  // ---------------------------------------------------------------------------
  // Cell slots
  // ---------------------------------------------------------------------------
  // Slots are reserved in output order when a read is requested, and the slot
  // index is the read tag.

  logic       [ SlotW-1:0] head_slot;
  logic       [ SlotW-1:0] alloc_slot;
  logic       [CountW-1:0] reserved_count;
  logic       [CountW-1:0] filled_count;
  logic       [CountW-1:0] outstanding;
  logic       [ Slots-1:0] filled;
  logic       [ Slots-1:0] slot_dbe;
  slot_meta_t              slot_meta      [Slots];
  logic                    slot_free;
  logic                    create;
  slot_meta_t              create_meta;
  logic                    pop;

  // Reads requested and not yet returned are held to four, which bounds the
  // reads in flight per port.
  assign slot_free = (reserved_count != CountW'(Slots)) && (outstanding != CountW'(MaxInFlight));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_slot      <= '0;
      alloc_slot     <= '0;
      reserved_count <= '0;
      filled_count   <= '0;
      outstanding    <= '0;
      filled         <= '0;
    end else begin
      if (create) begin
        alloc_slot <= alloc_slot + 1'b1;
      end
      if (pop) begin
        head_slot <= head_slot + 1'b1;
      end
      reserved_count <= reserved_count + CountW'(create) - CountW'(pop);
      filled_count   <= filled_count + CountW'(rd_data.valid) - CountW'(pop);
      outstanding    <= outstanding + CountW'(create) - CountW'(rd_data.valid);
      for (int s = 0; s < Slots; s++) begin
        if (rd_data.valid && rd_data.tag == SlotW'(s)) begin
          filled[s] <= 1'b1;
        end else if (pop && head_slot == SlotW'(s)) begin
          filled[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (create) begin
      slot_meta[alloc_slot] <= create_meta;
    end
    if (rd_data.valid) begin
      slot_dbe[rd_data.tag] <= rd_data.dbe;
    end
  end

  // Cell storage
  logic              ram_rd_en;
  logic [CELL_W-1:0] ram_rd_data;

  dtm_ram_1r1w #(
      .DEPTH(Slots),
      .WIDTH(CELL_W)
  ) u_cell_ram (
      .clk    (clk),
      .wr_en  (rd_data.valid),
      .wr_addr(rd_data.tag),
      .wr_data(rd_data.data),
      .rd_en  (ram_rd_en),
      .rd_addr(head_slot),
      .rd_data(ram_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Read engines
  // ---------------------------------------------------------------------------
  // Each engine follows one packet chain and owns request slot rd_req[e]. Only
  // the older packet reserves slots while it has cells left to request, so the
  // younger one starts once the older one has asked for its last cell.

  engine_state_e               engine_state   [2];
  logic          [CELLS_W-1:0] engine_left    [2];
  logic                        engine_first   [2];
  addr_t                       engine_addr    [2];
  logic          [  SlotW-1:0] engine_wait_tag[2];
  packet_t                     engine_packet  [2];
  logic                        older;
  logic                        engine_active  [2];
  logic                        engine_more    [2];
  logic                        engine_load    [2];
  logic                        engine_ptr_hit [2];
  logic                        engine_allowed [2];
  logic                        engine_want    [2];
  logic                        engine_create  [2];
  addr_t                       create_addr    [2];
  packet_t                     create_packet  [2];
  logic                        create_first   [2];
  logic          [CELLS_W-1:0] create_left    [2];
  rd_req_t                     request_q      [2];
  logic                        request_valid_q[2];

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      engine_active[e] = (engine_state[e] != ENGINE_IDLE);
      engine_more[e] = (engine_left[e] != '0);
      engine_ptr_hit[e] = (engine_state[e] == ENGINE_PTR) && ptr_ret.valid &&
                          (ptr_ret.tag == engine_wait_tag[e]);
    end

    engine_load[0] = !desc_empty && !engine_active[0];
    engine_load[1] = !desc_empty && !engine_active[1] && engine_active[0];
    desc_pop       = engine_load[0] || engine_load[1];

    for (int e = 0; e < 2; e++) begin
      engine_allowed[e] = !(engine_active[1-e] && engine_more[1-e] &&
                            (!engine_active[e] || older == 1'(1 - e)));
      engine_want[e]    = engine_allowed[e] && (engine_load[e] ||
                          (engine_state[e] == ENGINE_SLOT) || engine_ptr_hit[e]);
      engine_create[e] = engine_want[e] && slot_free;

      // Source of the next request
      if (!engine_active[e]) begin
        create_addr[e]   = addr_t'(desc_head.head);
        create_packet[e] = desc_packet;
        create_first[e]  = 1'b1;
        create_left[e]   = desc_head.cells;
      end else begin
        create_addr[e]   = (engine_state[e] == ENGINE_PTR) ? addr_t'(ptr_ret.next) : engine_addr[e];
        create_packet[e] = engine_packet[e];
        create_first[e]  = engine_first[e];
        create_left[e]   = engine_left[e];
      end
    end
  end

  assign create = engine_create[0] || engine_create[1];

  logic create_engine;

  assign create_engine = engine_create[1];

  always_comb begin
    create_meta.sop  = create_first[create_engine];
    create_meta.eop  = (create_left[create_engine] == CELLS_W'(1));
    create_meta.tail = create_packet[create_engine].tail;
    create_meta.need = create_packet[create_engine].need;
    create_meta.ecn  = create_packet[create_engine].ecn;
    create_meta.len  = create_packet[create_engine].len;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older <= 1'b0;
      for (int e = 0; e < 2; e++) begin
        engine_state[e]    <= ENGINE_IDLE;
        engine_left[e]     <= '0;
        request_valid_q[e] <= 1'b0;
      end
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (engine_load[e]) begin
          older <= engine_active[1-e] ? 1'(1 - e) : 1'(e);
        end

        if (engine_create[e]) begin
          engine_state[e]    <= ENGINE_REQ;
          engine_left[e]     <= create_left[e] - 1'b1;
          request_valid_q[e] <= 1'b1;
        end else if (engine_load[e] || engine_ptr_hit[e]) begin
          engine_state[e] <= ENGINE_SLOT;
          engine_left[e]  <= create_left[e];
        end else if (engine_state[e] == ENGINE_REQ && rd_gnt[e]) begin
          engine_state[e]    <= engine_more[e] ? ENGINE_PTR : ENGINE_IDLE;
          request_valid_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < 2; e++) begin
      if (engine_load[e]) begin
        engine_packet[e] <= desc_packet;
      end
      if (engine_load[e] || engine_ptr_hit[e]) begin
        engine_addr[e]  <= create_addr[e];
        engine_first[e] <= create_first[e];
      end
      if (engine_create[e]) begin
        engine_first[e]     <= 1'b0;
        request_q[e]        <= '0;
        request_q[e].addr   <= create_addr[e];
        request_q[e].tag    <= alloc_slot;
        request_q[e].free   <= 1'b1;
        request_q[e].urgent <= (filled_count < CountW'(cfg.egr_low_mark));
        request_q[e].src    <= create_packet[e].src;
        request_q[e].pg     <= create_packet[e].pg;
        request_q[e].tc     <= create_packet[e].tc;
      end
      if (engine_state[e] == ENGINE_REQ && rd_gnt[e]) begin
        engine_wait_tag[e] <= request_q[e].tag;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      rd_req_valid[e] = request_valid_q[e];
      rd_req[e]       = request_q[e];
    end
  end

  // ---------------------------------------------------------------------------
  // Beat issue
  // ---------------------------------------------------------------------------

  slot_meta_t                head_meta;
  logic                      head_ready;
  logic       [   Slots-1:0] filled_from_head;
  logic       [   Slots-1:0] need_mask;
  logic                      start_ok;
  logic                      in_frame;
  logic                      discarding;
  logic       [BeatIdxW-1:0] beat_idx;
  logic                      frame_err;
  logic                      frame_ecn;
  logic       [   LEN_W-1:0] frame_len;
  logic       [BeatIdxW-1:0] cell_last_beat;
  logic                      beat_is_last;
  logic                      issue_beat;
  logic                      issue_abort;
  logic                      cell_done;
  logic                      discard_pop;
  logic                      out_free;

  // Beat stage between the RAM read and the output register
  logic                      stage_valid;
  logic       [BeatIdxW-1:0] stage_beat;
  logic                      stage_last;
  logic                      stage_abort;
  logic       [  KEEP_W-1:0] stage_keep;
  logic                      stage_err;
  logic                      stage_ecn;
  logic       [   LEN_W-1:0] stage_len;
  logic                      stage_free;

  assign head_meta  = slot_meta[head_slot];
  assign head_ready = (reserved_count != '0) && filled[head_slot];

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      filled_from_head[i] = filled[SlotW'(head_slot+SlotW'(i))];
      need_mask[i]        = (NeedW'(i) < head_meta.need);
    end
  end

  assign start_ok = head_ready && ((filled_from_head & need_mask) == need_mask);
  assign cell_last_beat = head_meta.eop ? head_meta.tail[TailW-1:ByteIdxW]
                                        : BeatIdxW'(CELL_BEATS - 1);
  assign beat_is_last = head_meta.eop && (beat_idx == cell_last_beat);

  assign out_free = !m_axis_tvalid || m_axis_tready;
  assign stage_free = !stage_valid || out_free;

  // A frame starts only at its start threshold. Inside a frame a missing cell
  // is an underrun: the frame is cut with an error beat and the rest of its
  // cells are dropped as they arrive.
  always_comb begin
    issue_beat  = 1'b0;
    issue_abort = 1'b0;
    if (!discarding && stage_free) begin
      if (!in_frame) begin
        issue_beat = start_ok;
      end else if (beat_idx != '0 || head_ready) begin
        issue_beat = 1'b1;
      end else begin
        issue_abort = 1'b1;
      end
    end
  end

  assign cell_done   = issue_beat && (beat_idx == cell_last_beat);
  assign discard_pop = discarding && head_ready;
  assign pop         = cell_done || discard_pop;
  assign ram_rd_en   = issue_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame    <= 1'b0;
      discarding  <= 1'b0;
      beat_idx    <= '0;
      stage_valid <= 1'b0;
    end else begin
      if (issue_beat) begin
        in_frame <= !beat_is_last;
        beat_idx <= cell_done ? '0 : beat_idx + 1'b1;
      end
      if (issue_abort) begin
        in_frame   <= 1'b0;
        discarding <= 1'b1;
      end
      if (discard_pop && head_meta.eop) begin
        discarding <= 1'b0;
      end
      if (issue_beat || issue_abort) begin
        stage_valid <= 1'b1;
      end else if (out_free) begin
        stage_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_beat && !in_frame) begin
      frame_ecn <= head_meta.ecn;
      frame_len <= head_meta.len;
    end
    if (issue_beat) begin
      if (cell_done) begin
        frame_err <= (in_frame && frame_err) || slot_dbe[head_slot];
      end else if (!in_frame) begin
        frame_err <= 1'b0;
      end
    end
    if (issue_beat || issue_abort) begin
      stage_beat <= beat_idx;
      stage_abort <= issue_abort;
      stage_last <= issue_abort || beat_is_last;
      stage_err   <= issue_abort || (beat_is_last &&
                                     ((in_frame && frame_err) || slot_dbe[head_slot]));
      stage_ecn <= in_frame ? frame_ecn : head_meta.ecn;
      stage_len <= in_frame ? frame_len : head_meta.len;
      for (int k = 0; k < KEEP_W; k++) begin
        stage_keep[k] <= issue_abort || !beat_is_last ||
                         (ByteIdxW'(k) <= head_meta.tail[ByteIdxW-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register and frame event
  // ---------------------------------------------------------------------------

  logic             frame_sent;
  logic [LEN_W-1:0] frame_bytes;

  assign frame_sent = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      tx_event      <= '0;
    end else begin
      if (out_free) begin
        m_axis_tvalid <= stage_valid;
      end
      tx_event       <= '0;
      tx_event.pkt   <= frame_sent;
      tx_event.err   <= frame_sent && m_axis_tuser.err;
      tx_event.bytes <= frame_sent ? frame_bytes : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && stage_valid) begin
      m_axis_tdata     <= stage_abort ? '0 : ram_rd_data[stage_beat*BEAT_W+:BEAT_W];
      m_axis_tkeep     <= stage_keep;
      m_axis_tlast     <= stage_last;
      m_axis_tuser.err <= stage_err;
      m_axis_tuser.ecn <= stage_ecn;
      frame_bytes      <= stage_len;
    end
  end

  // ---------------------------------------------------------------------------
  // Chosen packets and egr_ready
  // ---------------------------------------------------------------------------
  // A packet counts from its descriptor until its first beat is transferred.
  // No chosen packet is dropped before it starts, because an underrun can only
  // cut a frame that has already begun.

  logic               output_in_frame;
  logic               frame_started;
  logic [ChosenW-1:0] chosen_count;
  logic [ChosenW-1:0] chosen_count_next;

  assign frame_started = m_axis_tvalid && m_axis_tready && !output_in_frame;
  assign chosen_count_next = chosen_count + ChosenW'(deq_desc_valid) - ChosenW'(frame_started);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_in_frame <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      output_in_frame <= !m_axis_tlast;
    end
  end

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

  // Cut-through progress, multicast and the cell tag are not used yet
  logic unused_progress;
  logic unused_inputs;

  always_comb begin
    unused_progress = 1'b0;
    for (int p = 0; p < Ports; p++) begin
      unused_progress ^= ^progress[p];
    end
  end

  assign unused_inputs = ^{unused_progress, cfg, desc_head.seq, desc_head.mcast, desc_head.ct,
                           rd_data.cell_tag, desc_full};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [ Slots-1:0] in_flight;
  logic [CountW-1:0] in_flight_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (rd_data.valid && rd_data.tag == SlotW'(s)) begin
          in_flight[s] <= 1'b0;
        end
        for (int e = 0; e < 2; e++) begin
          if (rd_req_valid[e] && rd_gnt[e] && rd_req[e].tag == SlotW'(s)) begin
            in_flight[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    in_flight_count = '0;
    for (int s = 0; s < Slots; s++) begin
      in_flight_count += CountW'(in_flight[s]);
    end
  end

  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n) deq_desc_valid |-> !desc_full)
  else $error("port %0d: descriptor queue overflow", PORT);
  a_desc_cells :
  assert property (@(posedge clk) disable iff (!rst_n) deq_desc_valid |-> deq_desc.cells != '0)
  else $error("port %0d: descriptor with no cells", PORT);
  a_one_create :
  assert property (@(posedge clk) disable iff (!rst_n) !(engine_want[0] && engine_want[1]))
  else $error("port %0d: both engines reserve a slot", PORT);
  a_reserved_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved_count <= CountW'(Slots) && filled_count <= reserved_count)
  else $error("port %0d: slot counts out of range", PORT);
  a_arrival_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_data.valid |-> in_flight[rd_data.tag] && !filled[rd_data.tag])
  else $error("port %0d: cell data for a slot not in flight", PORT);
  a_in_flight_limit :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_count <= CountW'(MaxInFlight))
  else $error("port %0d: more than four reads in flight", PORT);
  a_grant_valid_0 :
  assert property (@(posedge clk) disable iff (!rst_n) rd_gnt[0] |-> rd_req_valid[0])
  else $error("port %0d: grant without request", PORT);
  a_grant_valid_1 :
  assert property (@(posedge clk) disable iff (!rst_n) rd_gnt[1] |-> rd_req_valid[1])
  else $error("port %0d: grant without request", PORT);

  rd_req_t                              request_0;
  rd_req_t                              request_1;
  rd_req_t                              request_0_last;
  rd_req_t                              request_1_last;
  logic    [BEAT_W+KEEP_W+OUT_USER_W:0] out_beat;
  logic    [BEAT_W+KEEP_W+OUT_USER_W:0] out_beat_last;

  assign request_0 = request_q[0];
  assign request_1 = request_q[1];
  assign out_beat  = {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser};

  always_ff @(posedge clk) begin
    request_0_last <= request_0;
    request_1_last <= request_1;
    out_beat_last  <= out_beat;
  end

  a_request_held_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[0] && !rd_gnt[0] |=> rd_req_valid[0] && request_0 == request_0_last)
  else $error("port %0d: request withdrawn or changed before its grant", PORT);
  a_request_held_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[1] && !rd_gnt[1] |=> rd_req_valid[1] && request_1 == request_1_last)
  else $error("port %0d: request withdrawn or changed before its grant", PORT);
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && out_beat == out_beat_last)
  else $error("port %0d: egress beat changed while stalled", PORT);
  a_no_gap_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && !m_axis_tlast |=> m_axis_tvalid)
  else $error("port %0d: idle cycle inside a frame", PORT);
  a_frame_starts_at_sop :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_frame && !discarding && reserved_count != '0 |-> head_meta.sop)
  else $error("port %0d: frame does not start at a first cell", PORT);
  a_frame_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_frame && !discarding && beat_idx == '0 && reserved_count != '0 |-> !head_meta.sop)
  else $error("port %0d: first cell of a packet inside a frame", PORT);
  a_chosen_bound :
  assert property (@(posedge clk) disable iff (!rst_n) chosen_count <= ChosenW'(MaxChosen))
  else $error("port %0d: more than %0d chosen packets not started", PORT, MaxChosen);
  a_chosen_start :
  assert property (@(posedge clk) disable iff (!rst_n) frame_started |-> chosen_count != '0)
  else $error("port %0d: frame start without a chosen packet", PORT);
  a_chosen_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_empty && !engine_active[0] && !engine_active[1] && reserved_count == '0 &&
      !stage_valid && !m_axis_tvalid |-> chosen_count == '0)
  else $error("port %0d: chosen packet count left over with the port empty", PORT);
  a_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_ready)
  else $error("port %0d: pop of an empty slot", PORT);
`endif

endmodule
