// =============================================================================
// dtm_egress_read.sv : egress descriptor queue and cell chain reads
// =============================================================================

module dtm_egress_read #(
    parameter  dtm_pkg::cfg_t CFG         = dtm_pkg::FULL_CFG,
    parameter  int unsigned   PORT        = 0,
    parameter  type           desc_t      = logic,
    parameter  type           rd_req_t    = logic,
    parameter  type           ptr_ret_t   = logic,
    parameter  type           progress_t  = logic,
    parameter  type           walk_job_t  = logic,
    parameter  type           rt_cfg_t    = logic,
    parameter  type           slot_meta_t = logic,
    localparam int unsigned   Ports       = CFG.ports,
    localparam int unsigned   SlotW       = $clog2(dtm_pkg::EGR_FIFO_CELLS),
    localparam int unsigned   CountW      = SlotW + 1,
    localparam int unsigned   DescDepth   = 4,
    localparam int unsigned   DescCountW  = $clog2(DescDepth + 1)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     deq_desc_valid,
    input  desc_t                                    deq_desc,
    output logic       [             DescCountW-1:0] desc_count_next,
    input  logic                                     slot_free,
    input  logic       [                  SlotW-1:0] alloc_slot,
    input  logic       [                 CountW-1:0] filled_count,
    input  logic       [                 CountW-1:0] flight_count,
    input  logic                                     sending,
    output logic       [dtm_pkg::EGR_FIFO_CELLS-1:0] pending_slots,
    input  logic       [                 CountW-1:0] frame_held,
    output logic                                     create,
    output slot_meta_t                               create_meta,
    output logic                                     rd_req_valid   [    2],
    output rd_req_t                                  rd_req         [    2],
    input  logic                                     rd_gnt         [    2],
    input  ptr_ret_t                                 ptr_ret,
    input  progress_t                                progress       [Ports],
    input  logic                                     port_urgent,
    output logic                                     mc_done_valid,
    output walk_job_t                                mc_done,
    input  logic                                     mc_done_ready,
    output logic                                     hold_valid     [    2],
    output logic       [                  SlotW-1:0] hold_slot      [    2],
    output logic                                     age_wait       [    2],
    output logic                                     read_idle,
    input  rt_cfg_t                                  cfg
);

  import dtm_pkg::*;

  localparam int unsigned BeatIdxW = $clog2(CELL_BEATS);
  localparam int unsigned ByteIdxW = $clog2(BEAT_BYTES);
  localparam int unsigned TailW = BeatIdxW + ByteIdxW;
  localparam int unsigned NeedW = SlotW + 1;
  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned AddrW = dtm_pkg::bank_w(CFG) + dtm_pkg::row_w(CFG);
  localparam int unsigned Slots = EGR_FIFO_CELLS;
  localparam int unsigned HeldMax = 2 ** HELD_W - 1;
  localparam int unsigned Banks = CFG.banks;
  localparam int unsigned BankW = dtm_pkg::bank_w(CFG);
  localparam int unsigned HeldLevels = HeldMax + 1;

  typedef logic [AddrW-1:0] addr_t;

  // Packet fields kept by a read engine
  typedef struct packed {
    addr_t              head;
    logic [TailW-1:0]   tail;
    logic [NeedW-1:0]   need;
    logic               ecn;
    logic               ct;
    logic               mcast;
    logic [PortW-1:0]   src;
    logic [PG_W-1:0]    pg;
    logic [CLASS_W-1:0] tc;
  } packet_t;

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

  // ---------------------------------------------------------------------------
  // Start thresholds of the queue head
  // ---------------------------------------------------------------------------
  // Thresholds below 2 count as 2, because with one cell held the next
  // cell's data can arrive only as the last beat of the first leaves, and one
  // cycle of read wait then cuts the frame. Values above the FIFO size count
  // as the FIFO size. A multicast copy starts with at least MC_START_CELLS.
  // A stored frame of up to WholeCells cells starts only when whole, so it has
  // no read after its first beat. At a start of 2 the last cells of such
  // frames can all lie in one bank and ask it for more than one read a cycle.

  localparam int unsigned MinStart   = 2;
  localparam int unsigned WholeCells = 3;

  logic    [CELLS_W-1:0] mode_cells;
  logic    [  NeedW-1:0] mode_start;
  logic    [  NeedW-1:0] start_cells;
  logic                  start_whole;
  packet_t               desc_packet;

  always_comb begin
    mode_cells = desc_head.ct ? cfg.ct_start[PORT] : CELLS_W'(cfg.egr_start);
    if (mode_cells < CELLS_W'(MinStart)) begin
      mode_start = NeedW'(MinStart);
    end else if (mode_cells > CELLS_W'(Slots)) begin
      mode_start = NeedW'(Slots);
    end else begin
      mode_start = NeedW'(mode_cells);
    end

    if (desc_head.mcast && mode_start < NeedW'(MC_START_CELLS)) begin
      start_cells = NeedW'(MC_START_CELLS);
    end else begin
      start_cells = mode_start;
    end
  end

  always_comb begin
    desc_packet.head = addr_t'(desc_head.head);
    desc_packet.tail = TailW'(desc_head.len) - 1'b1;
    start_whole = !desc_head.ct && (desc_head.cells <= CELLS_W'(WholeCells));
    desc_packet.need = (start_whole || desc_head.cells < CELLS_W'(start_cells))
                     ? NeedW'(desc_head.cells) : start_cells;
    desc_packet.ecn = desc_head.ecn;
    desc_packet.ct = desc_head.ct;
    desc_packet.mcast = desc_head.mcast;
    desc_packet.src = desc_head.src;
    desc_packet.pg = desc_head.pg;
    desc_packet.tc = desc_head.tc;
  end

  // ---------------------------------------------------------------------------
  // Start age of a cut-through frame still being written
  // ---------------------------------------------------------------------------
  // Such a frame starts no earlier than one whose beats arrive at the line rate
  // of this port. That frame has cell need complete floor((4 need + 3) beat
  // times) after its first beat at the latest, and starts StartLag cycles
  // later. The ingress age counts from the first grant, which follows the
  // first beat by at least AGE_LEAD cycles, and the engine sees it SeenLag
  // cycles late, so the gate in age is that much less.

  localparam int unsigned ClockPs = 1876;
  localparam int unsigned Speeds = 2 ** SPEED_W;
  // Last beat of a cell to the start of a frame waiting for it: write 3, seen 2, read 7
  localparam int unsigned StartLag = 12;
  // Progress register of the ingress and watch register of the engine
  localparam int unsigned SeenLag = 2;

  typedef logic [PROGRESS_AGE_W-1:0] age_t;
  typedef age_t [Speeds-1:0][Slots:0] age_table_t;

  function automatic int unsigned line_gbps(logic [SPEED_W-1:0] speed);
    case (speed)
      SPEED_100G: return 100;
      SPEED_50G:  return 50;
      SPEED_25G:  return 25;
      default:    return 10;
    endcase
  endfunction

  function automatic age_table_t age_gates();
    age_table_t  gates;
    int unsigned bits;
    int unsigned cycles;
    for (int unsigned speed = 0; speed < Speeds; speed++) begin
      for (int unsigned need = 0; need <= Slots; need++) begin
        bits   = (CELL_BEATS * need + CELL_BEATS - 1) * BEAT_W;
        cycles = (bits * 1000) / (line_gbps(SPEED_W'(speed)) * ClockPs) + StartLag;
        if (cycles <= AGE_LEAD + SeenLag) begin
          gates[speed][need] = '0;
        end else if (cycles - AGE_LEAD - SeenLag >= 2 ** PROGRESS_AGE_W) begin
          gates[speed][need] = '1;
        end else begin
          gates[speed][need] = age_t'(cycles - AGE_LEAD - SeenLag);
        end
      end
    end
    return gates;
  endfunction

  localparam age_table_t AgeGate = age_gates();

  // ---------------------------------------------------------------------------
  // Read engines
  // ---------------------------------------------------------------------------
  // Each engine follows one packet chain and owns request slot rd_req[e]. Only
  // the older packet reserves slots while it has cells left to request, so the
  // younger one starts once the older one has asked for its last cell.

  engine_state_e               engine_state   [2];
  logic          [CELLS_W-1:0] engine_left    [2];
  logic          [CELLS_W-1:0] engine_count   [2];
  logic          [CELLS_W-1:0] engine_commit  [2];
  logic                        engine_first   [2];
  addr_t                       engine_addr    [2];
  logic          [  SlotW-1:0] engine_wait_tag[2];
  logic          [  SlotW-1:0] engine_sop_slot[2];
  packet_t                     engine_packet  [2];
  age_t                        engine_gate    [2];
  logic                        older;
  logic                        engine_active  [2];
  logic                        engine_more    [2];
  logic                        engine_can_load[2];
  logic                        engine_load    [2];
  logic                        engine_ptr_hit [2];
  logic                        engine_ptr_next[2];
  logic                        engine_ptr_end [2];
  logic                        engine_granted [2];
  logic                        engine_finish  [2];
  logic                        engine_allowed [2];
  logic                        engine_open    [2];
  logic                        engine_want    [2];
  logic                        engine_create  [2];
  addr_t                       create_addr    [2];
  packet_t                     create_packet  [2];
  logic                        create_first   [2];
  logic          [CELLS_W-1:0] create_left    [2];
  logic          [CELLS_W-1:0] create_count   [2];
  logic          [CELLS_W-1:0] create_commit  [2];
  logic          [  NeedW-1:0] create_need    [2];
  logic                        create_whole   [2];
  rd_req_t                     request_q      [2];
  logic                        request_valid_q[2];
  logic          [  Banks-1:0] request_bank_q [2];

  // Cut-through progress seen by each engine, one cycle old
  progress_t                   watch_next     [2];
  progress_t                   watch_q        [2];
  logic                        watch_valid    [2];
  logic                        watch_complete [2];
  logic                        complete_q     [2];
  logic                        look_q         [2];
  logic                        look_moved     [2];
  logic                        look_moved_q   [2];

  // Multicast copies waiting to report completion
  logic                        done_pending   [2];
  walk_job_t                   done_job       [2];

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      engine_active[e] = (engine_state[e] != ENGINE_IDLE);
      engine_more[e] = (engine_left[e] != '0);
      engine_can_load[e] = !engine_active[e] && !done_pending[e];
      engine_ptr_hit[e]  = (engine_state[e] == ENGINE_PTR) && ptr_ret.valid &&
                           (SlotW'(ptr_ret.tag) == engine_wait_tag[e]);
      engine_ptr_next[e] = engine_ptr_hit[e] && !ptr_ret.last;
      engine_ptr_end[e] = engine_ptr_hit[e] && ptr_ret.last;
      engine_granted[e] = (engine_state[e] == ENGINE_REQ) && rd_gnt[e];
      engine_finish[e] = (engine_granted[e] && !engine_more[e]) || engine_ptr_end[e];
    end

    engine_load[0] = !desc_empty && engine_can_load[0];
    engine_load[1] = !desc_empty && engine_can_load[1] && !engine_can_load[0];
    desc_pop       = engine_load[0] || engine_load[1];

    // A cut-through packet still being written gives cell k only once cell
    // k+1 is committed, because cell k's next pointer is written with it, or
    // once the packet is complete.
    for (int e = 0; e < 2; e++) begin
      watch_complete[e] = !watch_q[e].valid || (addr_t'(watch_q[e].head) != engine_packet[e].head) ||
                          watch_q[e].last_committed;
      if (!engine_active[e]) begin
        engine_open[e] = !desc_head.ct;
      end else begin
        engine_open[e] = complete_q[e] || (watch_valid[e] &&
                         (watch_complete[e] || (watch_q[e].committed >= engine_commit[e])));
      end
    end

    for (int e = 0; e < 2; e++) begin
      engine_allowed[e] = !(engine_active[1-e] && engine_more[1-e] &&
                            (!engine_active[e] || older == 1'(1 - e)));
      engine_want[e] = engine_allowed[e] && engine_open[e] && (engine_load[e] ||
                       (engine_state[e] == ENGINE_SLOT) || engine_ptr_next[e]);
      engine_create[e] = engine_want[e] && slot_free;

      // Source of the next request
      if (!engine_active[e]) begin
        create_addr[e]   = addr_t'(desc_head.head);
        create_packet[e] = desc_packet;
        create_first[e]  = 1'b1;
        create_left[e]   = desc_head.cells;
        create_count[e]  = '0;
        create_commit[e] = CELLS_W'(2);
      end else begin
        create_addr[e]   = (engine_state[e] == ENGINE_PTR) ? addr_t'(ptr_ret.next) : engine_addr[e];
        create_packet[e] = engine_packet[e];
        create_first[e]  = engine_first[e];
        create_left[e]   = engine_left[e];
        create_count[e]  = engine_count[e];
        create_commit[e] = engine_commit[e];
      end

      watch_next[e] = progress[engine_active[e]?engine_packet[e].src : desc_head.src];
    end

    // A short cut-through packet starts whole, like a stored one, when its
    // ingress has begun another packet by the time the engine takes it. One
    // that was only just completed keeps its cut-through start, so that
    // frames of 3 cells do not add a chain loop to the cut-through latency.
    // The progress is first seen in the cycle after the take, which is also
    // the earliest cycle of the first read.
    for (int e = 0; e < 2; e++) begin
      look_moved[e]   = look_q[e] ? (watch_q[e].valid &&
                        (addr_t'(watch_q[e].head) != engine_packet[e].head)) : look_moved_q[e];
      create_whole[e] = engine_active[e] && create_first[e] && create_packet[e].ct &&
                        (create_left[e] <= CELLS_W'(WholeCells)) && look_moved[e];
      create_need[e]  = create_whole[e] ? NeedW'(create_left[e]) : create_packet[e].need;
    end
  end

  assign create = engine_create[0] || engine_create[1];

  // Cells held for the frame being sent
  logic [CountW-1:0] pending_count;
  logic [HELD_W-1:0] held_cells;
  logic [       3:0] held_scaled;
  logic [HELD_W-1:0] held_frame;

  always_comb begin
    pending_slots = '0;
    for (int e = 0; e < 2; e++) begin
      if (request_valid_q[e]) begin
        pending_slots[SlotW'(request_q[e].tag)] = 1'b1;
      end
    end
  end

  assign pending_count = CountW'(request_valid_q[0]) + CountW'(request_valid_q[1]);

  // Held cells in cell times of a 100 Gb/s port
  // The cells are capped before the shift to avoid a wrap of the 4-bit count.
  // A 10 Gb/s cell lasts ten of them, so any cell it holds saturates.
  assign held_cells = (frame_held > CountW'(HeldMax)) ? HELD_W'(HeldMax) : HELD_W'(frame_held);

  always_comb begin
    unique case (cfg.port_speed[PORT])
      SPEED_100G: held_scaled = 4'(held_cells);
      SPEED_50G:  held_scaled = 4'(held_cells) << 1;
      SPEED_25G:  held_scaled = 4'(held_cells) << 2;
      default:    held_scaled = (held_cells == '0) ? 4'd0 : 4'd15;
    endcase
  end

  assign held_frame = (held_scaled > 4'(HeldMax)) ? HELD_W'(HeldMax) : HELD_W'(held_scaled);

  // Rank of each engine's request
  // The head slot is alloc_slot less the cells reserved, filled or in flight.
  // A packet whose first slot is at the head has started once the output
  // sends, and is due to start once all its start cells are granted. Reads
  // of both are urgent at the frame's held level. Reads of any other packet
  // cannot underrun. They go to the start level, below every frame read, when
  // the FIFO is low, the port is below its minimum rate or the port has run
  // dry, and are plain otherwise.
  logic [ SlotW-1:0] head_slot;
  logic              fifo_low;
  logic              port_dry;
  logic              start_rank;
  logic              engine_head    [2];
  logic              engine_started [2];
  logic              engine_due     [2];
  logic              engine_frame   [2];
  logic              started_q      [2];
  logic [       1:0]             urgent_next;
  logic [       1:0]             start_next;
  logic [       1:0][HELD_W-1:0] held_next;

  assign head_slot  = alloc_slot - SlotW'(filled_count + flight_count);
  assign fifo_low   = filled_count < CountW'(cfg.egr_low_mark);
  assign port_dry   = !sending && (filled_count == '0);
  assign start_rank = fifo_low || port_urgent || port_dry;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      engine_head[e]    = engine_active[e] && !engine_first[e] && (head_slot == engine_sop_slot[e]);
      engine_started[e] = engine_active[e] && (started_q[e] || (sending && engine_head[e]));
      engine_due[e]     = !sending && !started_q[e] && engine_head[e] && !age_wait[e] &&
                          (frame_held >= CountW'(engine_packet[e].need));
      engine_frame[e]   = (sending && engine_started[e]) || engine_due[e];
      urgent_next[e]    = engine_frame[e] || start_rank;
      start_next[e]     = !engine_frame[e] && start_rank;
      held_next[e]      = engine_frame[e] ? held_frame : HELD_W'(HeldMax);
    end
  end

  // Bank and held level decoded for the read scheduler
  // The scheduler's grant is combinational from these flops, so its bank
  // match and level split take one-hot copies instead of comparing. The bank
  // copy is cleared with the request valid, which spares the scheduler the
  // fanout of the valid flop to every bank.
  logic [     Banks-1:0] create_bank_onehot[2];
  logic [HeldLevels-1:0] held_onehot_next  [2];

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      create_bank_onehot[e] = Banks'(1) << create_addr[e][AddrW-1-:BankW];
      held_onehot_next[e]   = HeldLevels'(1) << held_next[e];
    end
  end

  logic create_engine;

  assign create_engine = engine_create[1];

  always_comb begin
    create_meta      = '0;
    create_meta.sop  = create_first[create_engine];
    create_meta.eop  = (create_left[create_engine] == CELLS_W'(1));
    create_meta.tail = create_meta.eop ? create_packet[create_engine].tail : '1;
    create_meta.need = create_need[create_engine];
    create_meta.ecn  = create_packet[create_engine].ecn;
    create_meta.ct   = create_packet[create_engine].ct;
    create_meta.src  = create_packet[create_engine].src;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older <= 1'b0;
      for (int e = 0; e < 2; e++) begin
        engine_state[e]    <= ENGINE_IDLE;
        engine_left[e]     <= '0;
        engine_count[e]    <= '0;
        engine_commit[e]   <= '0;
        request_valid_q[e] <= 1'b0;
        request_bank_q[e]  <= '0;
        watch_valid[e]     <= 1'b0;
        complete_q[e]      <= 1'b0;
        started_q[e]       <= 1'b0;
        look_q[e]          <= 1'b0;
        look_moved_q[e]    <= 1'b0;
      end
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (engine_load[e]) begin
          older <= engine_active[1-e] ? 1'(1 - e) : 1'(e);
        end

        if (engine_create[e]) begin
          engine_state[e]    <= ENGINE_REQ;
          engine_left[e]     <= create_left[e] - 1'b1;
          engine_count[e]    <= create_count[e] + 1'b1;
          engine_commit[e]   <= create_commit[e] + 1'b1;
          request_valid_q[e] <= 1'b1;
          request_bank_q[e]  <= create_bank_onehot[e];
        end else if (engine_load[e] || engine_ptr_next[e]) begin
          engine_state[e]  <= ENGINE_SLOT;
          engine_left[e]   <= create_left[e];
          engine_count[e]  <= create_count[e];
          engine_commit[e] <= create_commit[e];
        end else if (engine_ptr_end[e]) begin
          engine_state[e] <= ENGINE_IDLE;
        end else if (engine_granted[e]) begin
          engine_state[e]    <= engine_more[e] ? ENGINE_PTR : ENGINE_IDLE;
          request_valid_q[e] <= 1'b0;
          request_bank_q[e]  <= '0;
        end

        started_q[e] <= engine_started[e];

        // Completion is latched, because a unicast head freed by this read
        // can return as the head of a later packet of the same ingress.
        watch_valid[e] <= engine_load[e] || (watch_valid[e] && engine_active[e]);
        if (engine_load[e]) begin
          complete_q[e] <= !desc_head.ct;
        end else if (engine_active[e] && watch_valid[e] && watch_complete[e]) begin
          complete_q[e] <= 1'b1;
        end

        look_q[e]       <= engine_load[e];
        look_moved_q[e] <= look_moved[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < 2; e++) begin
      watch_q[e] <= watch_next[e];
      if (engine_load[e]) begin
        engine_packet[e] <= desc_packet;
        engine_gate[e]   <= AgeGate[cfg.port_speed[PORT]][desc_packet.need];
      end else if (engine_create[e]) begin
        engine_packet[e].need <= create_need[e];
      end
      if (engine_load[e] || engine_ptr_next[e]) begin
        engine_addr[e]  <= create_addr[e];
        engine_first[e] <= create_first[e];
      end
      if (engine_create[e]) begin
        engine_first[e]   <= 1'b0;
        request_q[e]      <= '0;
        request_q[e].addr <= create_addr[e];
        request_q[e].tag  <= TAG_W'(alloc_slot);
        request_q[e].free <= !create_packet[e].mcast;
        request_q[e].src  <= create_packet[e].src;
        request_q[e].pg   <= create_packet[e].pg;
        request_q[e].tc   <= create_packet[e].tc;
      end
      request_q[e].urgent      <= urgent_next[e];
      request_q[e].start       <= start_next[e];
      request_q[e].held        <= held_next[e];
      request_q[e].held_onehot <= held_onehot_next[e];
      if (engine_create[e] && create_first[e]) begin
        engine_sop_slot[e] <= alloc_slot;
      end
      if (engine_granted[e]) begin
        engine_wait_tag[e] <= SlotW'(request_q[e].tag);
      end
    end
  end

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      rd_req_valid[e]       = request_valid_q[e];
      rd_req[e]             = request_q[e];
      rd_req[e].bank_onehot = request_bank_q[e];
    end
  end

  // A block of its own, so that simulators see no loop from the requests
  // through the read grants to engine_active
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      hold_valid[e] = engine_active[e] && !engine_first[e] && !complete_q[e];
      hold_slot[e]  = engine_sop_slot[e];
      age_wait[e]   = hold_valid[e] && !watch_complete[e] && (watch_q[e].age < engine_gate[e]);
    end
  end

  assign read_idle = desc_empty && !engine_active[0] && !engine_active[1];

  // Only the start thresholds and the low mark of the configuration are read
  logic unused_cfg;

  assign unused_cfg = ^cfg;

  // ---------------------------------------------------------------------------
  // Multicast completion
  // ---------------------------------------------------------------------------
  // A copy reports after its last read is granted, and its engine takes no new
  // packet until the report has moved to the output register.

  logic done_turn;
  logic done_take;
  logic done_engine;

  always_comb begin
    done_take = (!mc_done_valid || mc_done_ready) && (done_pending[0] || done_pending[1]);
    if (done_pending[0] && done_pending[1]) begin
      done_engine = done_turn;
    end else begin
      done_engine = done_pending[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_pending[0] <= 1'b0;
      done_pending[1] <= 1'b0;
      done_turn       <= 1'b0;
      mc_done_valid   <= 1'b0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (engine_finish[e] && engine_packet[e].mcast) begin
          done_pending[e] <= 1'b1;
        end else if (done_take && done_engine == 1'(e)) begin
          done_pending[e] <= 1'b0;
        end
      end
      if (done_take) begin
        done_turn     <= !done_engine;
        mc_done_valid <= 1'b1;
      end else if (mc_done_ready) begin
        mc_done_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < 2; e++) begin
      if (engine_finish[e]) begin
        done_job[e]       <= '0;
        done_job[e].head  <= engine_packet[e].head;
        done_job[e].cells <= engine_count[e];
        done_job[e].src   <= engine_packet[e].src;
        done_job[e].pg    <= engine_packet[e].pg;
      end
    end
    if (done_take) begin
      mc_done <= done_job[done_engine];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  rd_req_t request_last [2];
  rd_req_t request_fixed[2];

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      request_fixed[e]             = request_q[e];
      request_fixed[e].urgent      = 1'b0;
      request_fixed[e].start       = 1'b0;
      request_fixed[e].held        = '0;
      request_fixed[e].held_onehot = '0;
    end
  end

  always_ff @(posedge clk) begin
    request_last[0] <= request_fixed[0];
    request_last[1] <= request_fixed[1];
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
  a_grant_valid_0 :
  assert property (@(posedge clk) disable iff (!rst_n) rd_gnt[0] |-> rd_req_valid[0])
  else $error("port %0d: grant without request", PORT);
  a_grant_valid_1 :
  assert property (@(posedge clk) disable iff (!rst_n) rd_gnt[1] |-> rd_req_valid[1])
  else $error("port %0d: grant without request", PORT);
  a_request_held_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[0] && !rd_gnt[0] |=> rd_req_valid[0] && request_fixed[0] == request_last[0])
  else $error("port %0d: request withdrawn or changed before its grant", PORT);
  a_request_held_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[1] && !rd_gnt[1] |=> rd_req_valid[1] && request_fixed[1] == request_last[1])
  else $error("port %0d: request withdrawn or changed before its grant", PORT);
  a_held_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[0] && rd_req_valid[1] |-> !(rd_req[0].urgent && !rd_req[0].start) ||
      !(rd_req[1].urgent && !rd_req[1].start))
  else $error("port %0d: both requests ranked as the frame being sent", PORT);
  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight_count >= pending_count && frame_held <= filled_count + flight_count - pending_count)
  else $error("port %0d: held cell count out of range", PORT);
  a_held_scaled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (held_frame == '0) == (frame_held == '0) && held_frame >= held_cells)
  else $error("port %0d: scaled held count below the cells held", PORT);
  a_urgent_low_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[0] |-> rd_req[0].urgent == $past(urgent_next[0]) &&
      rd_req[0].start == $past(start_next[0]))
  else $error("port %0d: request urgency does not follow its packet", PORT);
  a_urgent_low_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[1] |-> rd_req[1].urgent == $past(urgent_next[1]) &&
      rd_req[1].start == $past(start_next[1]))
  else $error("port %0d: request urgency does not follow its packet", PORT);
  a_start_level_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[0] && rd_req[0].start |-> rd_req[0].urgent && rd_req[0].held == HELD_W'(HeldMax))
  else $error("port %0d: start-level request not urgent at the top held level", PORT);
  a_start_level_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[1] && rd_req[1].start |-> rd_req[1].urgent && rd_req[1].held == HELD_W'(HeldMax))
  else $error("port %0d: start-level request not urgent at the top held level", PORT);

  // Reads of the frame being sent or due to start, found from the first-cell
  // marks and start counts of the slots rather than from the engines. Only
  // the start age of a frame still being written is taken from its engine.
  // No slot after the head and up to the read's own starts a packet.
  logic [Slots-1:0] slot_sop;
  logic [NeedW-1:0] slot_need [Slots];
  logic             frame_slot[2];
  logic             head_young;
  logic             head_due;

  always_ff @(posedge clk) begin
    if (create) begin
      slot_sop[alloc_slot]  <= create_meta.sop;
      slot_need[alloc_slot] <= create_meta.need;
    end
  end

  assign head_young = (age_wait[0] && hold_slot[0] == head_slot) ||
                      (age_wait[1] && hold_slot[1] == head_slot);
  assign head_due = slot_sop[head_slot] && !head_young &&
                    (frame_held >= CountW'(slot_need[head_slot]));

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      logic [SlotW-1:0] distance;
      distance      = SlotW'(request_q[e].tag) - head_slot;
      frame_slot[e] = 1'b1;
      for (int i = 1; i < Slots; i++) begin
        if (SlotW'(i) <= distance && slot_sop[SlotW'(head_slot+SlotW'(i))]) begin
          frame_slot[e] = 1'b0;
        end
      end
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_rank
    logic              waited;
    logic              frame_last;
    logic              lifted_last;
    logic [HELD_W-1:0] held_last;

    always_ff @(posedge clk) begin
      waited      <= rst_n && rd_req_valid[e] && !rd_gnt[e];
      frame_last  <= frame_slot[e] && (sending || head_due);
      lifted_last <= (filled_count < CountW'(cfg.egr_low_mark)) || port_urgent ||
                     (!sending && filled_count == '0);
      held_last   <= held_frame;
    end

    a_frame_rank :
    assert property (@(posedge clk) disable iff (!rst_n)
        waited && frame_last |-> rd_req[e].urgent && !rd_req[e].start &&
        rd_req[e].held == held_last)
    else $error("port %0d: read %0d of the frame being sent not urgent at its held level", PORT, e);
    a_later_rank :
    assert property (@(posedge clk) disable iff (!rst_n)
        waited && !frame_last |-> rd_req[e].held == HELD_W'(HeldMax) &&
        rd_req[e].urgent == lifted_last)
    else $error("port %0d: read %0d of a later packet ranked as the frame being sent", PORT, e);
    a_later_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        waited && !frame_last |-> !(rd_req[e].urgent && !rd_req[e].start))
    else $error("port %0d: read %0d of a packet not started ranked with started frames", PORT, e);
    a_held_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req_valid[e] |-> rd_req[e].held == $past(held_next[e]))
    else $error("port %0d: held cells of read %0d do not follow the FIFO", PORT, e);
  end

  a_mcast_kept_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[0] |-> rd_req[0].free == !engine_packet[0].mcast)
  else $error("port %0d: multicast cell freed by a read", PORT);
  a_mcast_kept_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[1] |-> rd_req[1].free == !engine_packet[1].mcast)
  else $error("port %0d: multicast cell freed by a read", PORT);
  a_mc_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_done_valid && !mc_done_ready |=> mc_done_valid && $stable(
      mc_done
  ))
  else $error("port %0d: multicast completion withdrawn before it was taken", PORT);
  a_ptr_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptr_ret.valid |-> ptr_ret.tag < TAG_W'(Slots))
  else $error("port %0d: pointer return for a tag outside the slots", PORT);
  a_chain_in_count_0 :
  assert property (@(posedge clk) disable iff (!rst_n) engine_ptr_hit[0] |-> engine_more[0])
  else $error("port %0d: pointer awaited past the cell count", PORT);
  a_chain_in_count_1 :
  assert property (@(posedge clk) disable iff (!rst_n) engine_ptr_hit[1] |-> engine_more[1])
  else $error("port %0d: pointer awaited past the cell count", PORT);
  a_ct_gate_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_create[0] && engine_active[0] && !complete_q[0] && !watch_complete[0]
      |-> watch_q[0].committed >= create_count[0] + CELLS_W'(2))
  else $error("port %0d: cut-through cell read before its successor was committed", PORT);
  a_ct_gate_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_create[1] && engine_active[1] && !complete_q[1] && !watch_complete[1]
      |-> watch_q[1].committed >= create_count[1] + CELLS_W'(2))
  else $error("port %0d: cut-through cell read before its successor was committed", PORT);

  // Whole start of short cut-through packets
  // The ingress state at the take is sampled here from the progress inputs,
  // not from the engine's registered copy.
  for (genvar e = 0; e < 2; e++) begin : g_ct_whole
    logic               first_read;
    logic               first_ct;
    logic [CELLS_W-1:0] first_cells;
    logic [  SlotW-1:0] first_slot;
    logic               moved_at_take;

    always_ff @(posedge clk) begin
      first_read  <= rst_n && engine_create[e] && create_first[e];
      first_ct    <= create_packet[e].ct;
      first_cells <= create_left[e];
      first_slot  <= alloc_slot;
      if (engine_load[e]) begin
        moved_at_take <= progress[desc_head.src].valid &&
                         (addr_t'(progress[desc_head.src].head) != addr_t'(desc_head.head));
      end
    end

    a_ct_whole :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_read && first_ct && first_cells <= CELLS_W'(WholeCells) && moved_at_take
        |-> slot_need[first_slot] == NeedW'(first_cells))
    else $error("port %0d: short cut-through packet of a moved-on ingress does not start whole",
                PORT);
  end

  a_ct_first_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_load[0] && desc_head.ct |-> !engine_create[0])
  else $error("port %0d: cut-through packet read before its progress was seen", PORT);

  // Start age of cut-through frames still being written
  // The gate is looked up again from the slot's start count and the port
  // speed at the take, and checked against the age seen when the frame began.
  // The engine's gate is keyed by the start count at the take. A short frame
  // made whole later starts at a larger count, which is safe because all its
  // cells are read before the start and the last only once the packet is
  // complete. A frame still being written must therefore start at the count
  // of its take.
  for (genvar e = 0; e < 2; e++) begin : g_start_age
    logic [SPEED_W-1:0] take_speed;
    logic [  NeedW-1:0] take_need;
    logic               young_head;
    age_t               head_age;
    age_t               head_gate;
    logic [  NeedW-1:0] head_need;

    always_ff @(posedge clk) begin
      if (engine_load[e]) begin
        take_speed <= cfg.port_speed[PORT];
        take_need  <= desc_packet.need;
      end
      young_head <= rst_n && !sending && engine_head[e] && !complete_q[e] && !watch_complete[e];
      head_age   <= watch_q[e].age;
      head_gate  <= AgeGate[take_speed][slot_need[engine_sop_slot[e]]];
      head_need  <= slot_need[engine_sop_slot[e]];
    end

    a_ct_start_age :
    assert property (@(posedge clk) disable iff (!rst_n)
        young_head && sending |-> head_age >= head_gate)
    else $error("port %0d: cut-through frame still being written started at age %0d, gate %0d",
                PORT, head_age, head_gate);
    a_ct_start_need :
    assert property (@(posedge clk) disable iff (!rst_n)
        young_head && sending |-> head_need == take_need)
    else $error("port %0d: cut-through frame still being written started at need %0d, taken at %0d",
                PORT, head_need, take_need);
  end

  // ---------------------------------------------------------------------------
  // Read waits of a frame holding nothing
  // ---------------------------------------------------------------------------
  // The count runs over the waiting cycles in which the request reads the
  // frame being sent and that frame holds no cell, and restarts otherwise. A
  // read holding more can wait behind needier ports of other egresses, which
  // this unit cannot see, so the bound is checked only where no request can
  // rank above it. The rank follows the FIFO a cycle late, so the first such
  // cycle can still be lost, and the limit is one above the urgent bound.

  localparam int unsigned UrgentWaitBound = 2 * Ports - 1 + (2 * Ports + 32) / 33;
  localparam int unsigned LowWaitLimit = UrgentWaitBound + 1;

  for (genvar e = 0; e < 2; e++) begin : g_low_wait
    logic        low_seen;
    logic        plain_waited;
    int unsigned low_wait;
    int unsigned fifo_low_wait;
    logic        low_started;

    assign low_started = rd_req_valid[e] && engine_frame[e] && (held_frame == '0);

    // The covers count every wait with the FIFO low, as the urgent bit does
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low_seen      <= 1'b0;
        plain_waited  <= 1'b0;
        low_wait      <= 0;
        fifo_low_wait <= 0;
      end else if (!rd_req_valid[e] || rd_gnt[e]) begin
        low_seen      <= 1'b0;
        plain_waited  <= 1'b0;
        low_wait      <= 0;
        fifo_low_wait <= 0;
      end else begin
        low_seen      <= low_seen || fifo_low;
        plain_waited  <= plain_waited || !rd_req[e].urgent;
        low_wait      <= low_started ? low_wait + 1 : 0;
        fifo_low_wait <= fifo_low ? fifo_low_wait + 1 : 0;
      end
    end

    a_low_wait :
    assert property (@(posedge clk) disable iff (!rst_n) low_wait <= LowWaitLimit)
    else $error("port %0d: request %0d waited %0d cycles from a low FIFO", PORT, e, low_wait);

    c_low_turned_urgent :
    cover property (@(posedge clk) disable iff (!rst_n)
        rd_gnt[e] && rd_req[e].urgent && plain_waited && low_seen);
    c_low_wait_half :
    cover property (@(posedge clk) disable iff (!rst_n)
        fifo_low_wait >= (UrgentWaitBound + 1) / 2);
  end
`endif

endmodule
