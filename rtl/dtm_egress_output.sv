// =============================================================================
// dtm_egress_output.sv : egress cell FIFO, frame start and beat output
// =============================================================================

module dtm_egress_output #(
    parameter  int unsigned PORT         = 0,
    parameter  type         ptr_ret_t    = logic,
    parameter  type         rd_data_t    = logic,
    parameter  type         port_event_t = logic,
    parameter  type         rt_cfg_t     = logic,
    parameter  type         slot_meta_t  = logic,
    localparam int unsigned Slots        = dtm_pkg::EGR_FIFO_CELLS,
    localparam int unsigned SlotW        = $clog2(Slots),
    localparam int unsigned CountW       = SlotW + 1
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     create,
    input  slot_meta_t                               create_meta,
    output logic               [          SlotW-1:0] alloc_slot,
    output logic                                     slot_free,
    output logic               [         CountW-1:0] filled_count,
    output logic               [         CountW-1:0] flight_count,
    output logic                                     sending,
    input  logic               [          Slots-1:0] pending_slots,
    output logic               [         CountW-1:0] frame_held,
    input  ptr_ret_t                                 ptr_ret,
    input  rd_data_t                                 rd_data,
    input  logic                                     hold_valid   [2],
    input  logic               [          SlotW-1:0] hold_slot    [2],
    input  logic                                     age_wait     [2],
    output logic                                     m_axis_tvalid,
    input  logic                                     m_axis_tready,
    output logic               [dtm_pkg::BEAT_W-1:0] m_axis_tdata,
    output logic               [dtm_pkg::KEEP_W-1:0] m_axis_tkeep,
    output logic                                     m_axis_tlast,
    output dtm_pkg::out_user_t                       m_axis_tuser,
    output port_event_t                              tx_event,
    output logic                                     packet_gone,
    output logic                                     output_idle,
    input  rt_cfg_t                                  cfg
);

  import dtm_pkg::*;

  localparam int unsigned BeatIdxW = $clog2(CELL_BEATS);
  localparam int unsigned ByteIdxW = $clog2(BEAT_BYTES);
  localparam int unsigned TailW = BeatIdxW + ByteIdxW;
  localparam int unsigned NeedW = SlotW + 1;
  localparam int unsigned MaxInFlight = 4;

  // ---------------------------------------------------------------------------
  // Cell slots
  // ---------------------------------------------------------------------------
  // Slots are reserved in output order when a read is requested, and the slot
  // index is the read tag. A slot's last-cell flag is set at the reservation
  // from the cell count, or later from the chain's last-cell flag.

  logic       [ SlotW-1:0] head_slot;
  logic       [CountW-1:0] reserved_count;
  logic       [CountW-1:0] outstanding;
  logic       [ Slots-1:0] filled;
  logic       [ Slots-1:0] slot_eop;
  logic       [ Slots-1:0] slot_dbe;
  logic       [ Slots-1:0] slot_tag_err;
  slot_meta_t              slot_meta      [Slots];
  logic                    pop;
  logic       [ SlotW-1:0] data_slot;
  logic       [ SlotW-1:0] ptr_slot;

  assign data_slot = SlotW'(rd_data.tag);
  assign ptr_slot  = SlotW'(ptr_ret.tag);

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
      slot_eop       <= '0;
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
        if (rd_data.valid && data_slot == SlotW'(s)) begin
          filled[s] <= 1'b1;
        end else if (pop && head_slot == SlotW'(s)) begin
          filled[s] <= 1'b0;
        end
        if (create && alloc_slot == SlotW'(s)) begin
          slot_eop[s] <= create_meta.eop;
        end else if (ptr_ret.valid && ptr_ret.last && ptr_slot == SlotW'(s)) begin
          slot_eop[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (create) begin
      slot_meta[alloc_slot] <= create_meta;
    end
    if (rd_data.valid) begin
      slot_dbe[data_slot]     <= rd_data.dbe;
      slot_tag_err[data_slot] <= rd_data.cell_tag.err;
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
      .wr_addr(data_slot),
      .wr_data(rd_data.data),
      .rd_en  (ram_rd_en),
      .rd_addr(head_slot),
      .rd_data(ram_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Frame start
  // ---------------------------------------------------------------------------

  slot_meta_t             head_meta;
  logic                   head_eop;
  logic                   head_ready;
  logic       [Slots-1:0] filled_from_head;
  logic       [Slots-1:0] eop_from_head;
  logic       [Slots-1:0] err_from_head;
  logic       [Slots-1:0] prefix_filled;
  logic       [Slots-1:0] packet_ends;
  logic       [Slots-1:0] need_mask;
  logic                   whole_packet;
  logic                   errored_packet;
  logic                   count_reached;
  logic                   head_incomplete;
  logic                   head_young;
  logic                   ingress_slower;
  logic                   start_ok;
  logic                   drop_ok;

  assign head_meta  = slot_meta[head_slot];
  assign head_eop   = slot_eop[head_slot];
  assign head_ready = (reserved_count != '0) && filled[head_slot];

  // The packet is whole when the filled run from the head reaches its last
  // cell. Slots past that cell belong to later packets.
  always_comb begin
    logic run;
    logic eop_seen;
    run      = 1'b1;
    eop_seen = 1'b0;
    for (int i = 0; i < Slots; i++) begin
      filled_from_head[i] = filled[SlotW'(head_slot+SlotW'(i))];
      eop_from_head[i]    = slot_eop[SlotW'(head_slot+SlotW'(i))];
      err_from_head[i]    = slot_tag_err[SlotW'(head_slot+SlotW'(i))];
      need_mask[i]        = (NeedW'(i) < head_meta.need);
      run                 = run && filled_from_head[i];
      prefix_filled[i]    = run;
      packet_ends[i]      = run && eop_from_head[i] && !eop_seen;
      eop_seen            = eop_seen || eop_from_head[i];
    end
  end

  assign whole_packet   = (packet_ends != '0);
  assign errored_packet = ((packet_ends & err_from_head) != '0);
  assign count_reached  = ((prefix_filled & need_mask) == need_mask);

  // Speed rule again at the start of a cut-through frame. An ingress that is
  // now slower than this port makes the frame wait until its packet is
  // completely written. A frame still being written also waits for its start
  // age, so that an early head does not start it ahead of its later beats.
  always_comb begin
    head_incomplete = 1'b0;
    head_young      = 1'b0;
    for (int e = 0; e < 2; e++) begin
      head_incomplete |= hold_valid[e] && (hold_slot[e] == head_slot);
      head_young      |= age_wait[e] && (hold_slot[e] == head_slot);
    end
  end

  assign ingress_slower = head_meta.ct && (cfg.port_speed[head_meta.src] > cfg.port_speed[PORT]);

  // An errored cut-through packet found whole before its start is dropped
  // without a beat.
  assign start_ok = head_ready && (count_reached || whole_packet) && !errored_packet &&
                    !(ingress_slower && head_incomplete) && !head_young;
  assign drop_ok = head_ready && errored_packet;

  // ---------------------------------------------------------------------------
  // Beat issue
  // ---------------------------------------------------------------------------

  logic                in_frame;
  logic                discarding;
  logic [BeatIdxW-1:0] beat_idx;
  logic                frame_err;
  logic                frame_ecn;
  logic [BeatIdxW-1:0] cell_last_beat;
  logic                beat_is_last;
  logic                cell_bad;
  logic                issue_beat;
  logic                issue_abort;
  logic                issue_drop;
  logic                cell_done;
  logic                discard_pop;
  logic                out_free;

  // Beat stage between the RAM read and the output register
  logic                stage_valid;
  logic [BeatIdxW-1:0] stage_beat;
  logic                stage_last;
  logic                stage_abort;
  logic [  KEEP_W-1:0] stage_keep;
  logic                stage_err;
  logic                stage_ecn;
  logic [  ByteIdxW:0] stage_bytes;
  logic                stage_free;

  assign cell_last_beat = head_eop ? head_meta.tail[TailW-1:ByteIdxW] : BeatIdxW'(CELL_BEATS - 1);
  assign beat_is_last   = head_eop && (beat_idx == cell_last_beat);
  assign cell_bad       = slot_dbe[head_slot] || slot_tag_err[head_slot];

  assign out_free       = !m_axis_tvalid || m_axis_tready;
  assign stage_free     = !stage_valid || out_free;

  // A frame starts only at its start threshold. Inside a frame a missing cell
  // is an underrun: the frame is cut with an error beat and the rest of its
  // cells are dropped as they arrive. A packet dropped before its start waits
  // for the output to empty, so its event never meets a frame's.
  always_comb begin
    issue_beat  = 1'b0;
    issue_abort = 1'b0;
    issue_drop  = 1'b0;
    if (!discarding && stage_free) begin
      if (!in_frame) begin
        issue_beat = start_ok;
        issue_drop = drop_ok && !stage_valid && !m_axis_tvalid;
      end else if (beat_idx != '0 || head_ready) begin
        issue_beat = 1'b1;
      end else begin
        issue_abort = 1'b1;
      end
    end
  end

  assign sending      = in_frame;
  assign flight_count = outstanding;

  // Cells held for the frame being sent
  // The run from the head stops at the frame's last cell or at a read not yet
  // granted, so cells of the next packet and reads still waiting never count.
  always_comb begin
    logic             in_run;
    logic [SlotW-1:0] slot;

    in_run     = 1'b1;
    frame_held = '0;
    for (int i = 0; i < Slots; i++) begin
      slot   = head_slot + SlotW'(i);
      in_run = in_run && (CountW'(i) < reserved_count) && !pending_slots[slot];
      if (in_run) begin
        frame_held = frame_held + 1'b1;
      end
      in_run = in_run && !slot_eop[slot];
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
      if (issue_drop) begin
        discarding <= 1'b1;
      end
      if (discard_pop && head_eop) begin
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
    end
    if (issue_beat) begin
      if (cell_done) begin
        frame_err <= (in_frame && frame_err) || cell_bad;
      end else if (!in_frame) begin
        frame_err <= 1'b0;
      end
    end
    if (issue_beat || issue_abort) begin
      stage_beat  <= beat_idx;
      stage_abort <= issue_abort;
      stage_last  <= issue_abort || beat_is_last;
      stage_err   <= issue_abort || (beat_is_last && ((in_frame && frame_err) || cell_bad));
      stage_ecn   <= in_frame ? frame_ecn : head_meta.ecn;
      if (issue_abort || !beat_is_last) begin
        stage_bytes <= (ByteIdxW + 1)'(BEAT_BYTES);
      end else begin
        stage_bytes <= (ByteIdxW + 1)'(head_meta.tail[ByteIdxW-1:0]) + 1'b1;
      end
      for (int k = 0; k < KEEP_W; k++) begin
        stage_keep[k] <= issue_abort || !beat_is_last ||
                         (ByteIdxW'(k) <= head_meta.tail[ByteIdxW-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register and frame event
  // ---------------------------------------------------------------------------
  // The byte count of a frame is that of its transferred beats, so a frame
  // cut short or ended by an underrun counts what the MAC received.

  logic              frame_sent;
  logic              frame_started;
  logic              output_in_frame;
  logic [ByteIdxW:0] out_bytes;
  logic [ LEN_W-1:0] sent_bytes;
  logic              out_abort;

  assign frame_sent    = m_axis_tvalid && m_axis_tready && m_axis_tlast;
  assign frame_started = m_axis_tvalid && m_axis_tready && !output_in_frame;
  assign packet_gone   = frame_started || issue_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid   <= 1'b0;
      output_in_frame <= 1'b0;
      sent_bytes      <= '0;
      tx_event        <= '0;
    end else begin
      if (out_free) begin
        m_axis_tvalid <= stage_valid;
      end
      if (m_axis_tvalid && m_axis_tready) begin
        output_in_frame <= !m_axis_tlast;
        sent_bytes      <= m_axis_tlast ? '0 : sent_bytes + LEN_W'(out_bytes);
      end
      tx_event          <= '0;
      tx_event.pkt      <= frame_sent;
      tx_event.err      <= frame_sent && m_axis_tuser.err;
      tx_event.underrun <= frame_sent && out_abort;
      tx_event.drop     <= issue_drop;
      tx_event.bytes    <= frame_sent ? sent_bytes + LEN_W'(out_bytes) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && stage_valid) begin
      m_axis_tdata     <= stage_abort ? '0 : ram_rd_data[stage_beat*BEAT_W+:BEAT_W];
      m_axis_tkeep     <= stage_keep;
      m_axis_tlast     <= stage_last;
      m_axis_tuser.err <= stage_err;
      m_axis_tuser.ecn <= stage_ecn;
      out_bytes        <= stage_bytes;
      out_abort        <= stage_abort;
    end
  end

  assign output_idle = (reserved_count == '0) && !stage_valid && !m_axis_tvalid;

  // Only the speed codes of the configuration are read here
  logic unused_inputs;

  assign unused_inputs = ^{cfg, ptr_ret, head_meta.eop};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [ Slots-1:0] in_flight;
  logic [CountW-1:0] in_flight_count;
  logic [ Slots-1:0] requested;

  // A slot is in flight from its reservation until its data returns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (rd_data.valid && data_slot == SlotW'(s)) begin
          in_flight[s] <= 1'b0;
        end
        if (create && alloc_slot == SlotW'(s)) begin
          in_flight[s] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    in_flight_count = '0;
    for (int s = 0; s < Slots; s++) begin
      in_flight_count += CountW'(in_flight[s]);
      requested[s] = in_flight[s];
    end
  end

  logic [BEAT_W+KEEP_W+OUT_USER_W:0] out_beat;
  logic [BEAT_W+KEEP_W+OUT_USER_W:0] out_beat_last;
  logic                              frame_ct;

  // Mode of the frame being sent, for the underrun check
  always_ff @(posedge clk) begin
    if (issue_beat && !in_frame) begin
      frame_ct <= head_meta.ct;
    end
  end

  assign out_beat = {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser};

  always_ff @(posedge clk) begin
    out_beat_last <= out_beat;
  end

  a_reserved_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved_count <= CountW'(Slots) && filled_count <= reserved_count)
  else $error("port %0d: slot counts out of range", PORT);
  a_arrival_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_data.valid |-> requested[data_slot] && !filled[data_slot])
  else $error("port %0d: cell data for a slot not in flight", PORT);
  a_data_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data.valid |-> rd_data.tag < $bits(
      rd_data.tag
  )'(Slots))
  else $error("port %0d: cell data for a tag outside the slots", PORT);
  a_ptr_before_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptr_ret.valid |-> requested[ptr_slot] && !filled[ptr_slot])
  else $error("port %0d: pointer return for a slot not in flight", PORT);
  a_in_flight_limit :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_count <= CountW'(MaxInFlight))
  else $error("port %0d: more than four reads in flight", PORT);
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && out_beat == out_beat_last)
  else $error("port %0d: egress beat changed while stalled", PORT);
  a_no_gap_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && !m_axis_tlast |=> m_axis_tvalid)
  else $error("port %0d: idle cycle inside a frame", PORT);
  a_err_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tuser.err |-> m_axis_tlast)
  else $error("port %0d: error flag before the last beat", PORT);
  a_frame_starts_at_sop :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_frame && !discarding && reserved_count != '0 |-> head_meta.sop)
  else $error("port %0d: frame does not start at a first cell", PORT);
  a_frame_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_frame && !discarding && beat_idx == '0 && reserved_count != '0 |-> !head_meta.sop)
  else $error("port %0d: first cell of a packet inside a frame", PORT);
  a_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_ready)
  else $error("port %0d: pop of an empty slot", PORT);
  a_stored_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) issue_abort |-> frame_ct)
  else $error("port %0d: store-and-forward frame ended by an underrun", PORT);
  a_drop_whole :
  assert property (@(posedge clk) disable iff (!rst_n) issue_drop |-> whole_packet && !in_frame)
  else $error("port %0d: packet dropped before it was whole", PORT);
`endif

endmodule
