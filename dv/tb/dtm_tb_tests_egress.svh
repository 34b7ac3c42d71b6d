// =============================================================================
// dtm_tb_tests_egress.svh : egress delivery-order tests
// =============================================================================

// Two one-byte frames with the same payload byte reach one port from
// different ingresses and classes. The older one waits on a paused class, so
// the younger is sent first, and a longer frame of the younger's flow
// follows it. Every frame must be credited to its own flow.
task automatic test_one_byte_same_sig();
  localparam int unsigned HELD_CLASS = 2;
  localparam int unsigned OPEN_CLASS = 1;
  int unsigned              dst;
  int unsigned              held_src;
  int unsigned              open_src;
  frame_t                   held;
  frame_t                   twin;
  frame_t                   follower;
  logic        [       7:0] held_byte;
  logic        [BEAT_W-1:0] beat;
  watchdog_limit = 200000;
  dst            = 0;
  held_src       = P - 1;
  open_src       = 1;

  request_pause(dst, 8'(1 << HELD_CLASS));
  cycles(10);

  held      = make_frame(held_src, dst, 1, HELD_CLASS, 0);
  beat      = payload_beat(held.id, 0);
  held_byte = beat[7:0];
  send(held);
  wait_sources();
  cycles(200);

  // Frame IDs are drawn until one carries the same first byte
  do begin
    twin = make_frame(open_src, dst, 1, OPEN_CLASS, 0);
    beat = payload_beat(twin.id, 0);
  end while (beat[7:0] != held_byte);
  follower = make_frame(open_src, dst, BEAT_BYTES, OPEN_CLASS, 0);
  send(twin);
  send(follower);
  wait_sources();
  cycles(300);

  request_pause(dst, 8'h00);
  drain();
  finish_pass($sformatf("frames %0d and %0d share payload byte %02h", held.id, twin.id, held_byte));
endtask

// Every other ingress sends lossy 64-byte frames to port 0 back to back, so
// its queue holds PORT_DESC_LIMIT descriptors while the port sends at line
// rate. Group 0 has no minimum, so every frame is admitted by the shared rule
// and each one delivered must have found fewer than the limit queued.
task automatic test_desc_limit_busy();
`ifdef DTM_TB_REDUCED
  localparam int unsigned FRAMES = 200;
`else
  localparam int unsigned FRAMES = 400;
`endif
  logic [31:0] refused;
  watchdog_limit = 2000000;
  set_pg(0, 0, 1);
  commit();

  for (int n = 0; n < FRAMES; n++) begin
    for (int p = 1; p < P; p++) begin
      frame_t frame;
      frame     = make_frame(p, 0, 64, 0, 0);
      frame.gap = 0;
      send(frame);
    end
  end
  wait_sources(1000000);
  drain(400000);

  read_reg(reg_queue(0, MAP_Q_DROP_DESC), refused);
  if (refused == 0) fail("port 0 never reached its descriptor limit");
  finish_pass($sformatf("%0d frames refused by a descriptor limit", refused));
endtask

// One-cell frames into a paused queue, spaced so that every verdict is
// certain. The queue threshold and then the group threshold saturate, and
// the first frame over each must be refused.
task automatic test_adm_edge();
  localparam int unsigned SHARED_CELLS = 160;
  localparam int unsigned FRAMES = 40;
  int unsigned either_before;
  int unsigned drops_before;
  watchdog_limit = 200000;
  set_shared_size(SHARED_CELLS);

  // Queue threshold, 32 cells
  request_pause(1, 8'h04);
  cycles(10);
  set_pg(1, 0, 1);
  set_class(2, 1'b0, 1'b0, 2);
  commit();
  either_before = sb.verdicts[VERDICT_EITHER];
  drops_before  = sb.verdicts[VERDICT_DROP];
  send_spaced(0, 1, FRAMES, 64, 2, 1);
  settle_and_check("queue threshold");
  if (sb.verdicts[VERDICT_EITHER] != either_before) fail("queue threshold verdicts not certain");
  if (sb.verdicts[VERDICT_DROP] == drops_before) fail("queue threshold never reached");
  request_pause(1, 8'h00);
  drain();

  // Group threshold, 32 cells
  request_pause(2, 8'h08);
  cycles(10);
  set_pg(2, 0, 2);
  set_class(3, 1'b0, 1'b0, 0);
  commit();
  either_before = sb.verdicts[VERDICT_EITHER];
  drops_before  = sb.verdicts[VERDICT_DROP];
  send_spaced(3, 2, FRAMES, 64, 3, 2);
  settle_and_check("group threshold");
  if (sb.verdicts[VERDICT_EITHER] != either_before) fail("group threshold verdicts not certain");
  if (sb.verdicts[VERDICT_DROP] == drops_before) fail("group threshold never reached");
  request_pause(2, 8'h00);
  drain();

  restore_defaults();
  finish_pass($sformatf("%0d frames refused at a threshold", sb.verdicts[VERDICT_DROP]));
endtask

// Two one-byte frames with the same payload byte, from two ingress ports to
// one paused queue with room for one more cell. A frame to another port just
// before them puts both in the band, and the second follows the first by
// three cycles, so the design refuses it. The one delivery fits both. A
// second pair goes to two classes of one port with one cell left in the
// shared pool, so its pairings differ per queue. Every counter must match
// one pairing of each pair.
task automatic test_short_twins();
  localparam int unsigned DST = 1;
  localparam int unsigned TC = 2;
  localparam int unsigned OTHER_TC = 5;
  localparam int unsigned PG = 1;
  frame_t              first;
  frame_t              second;
  frame_t              nudge;
  logic   [       7:0] first_byte;
  logic   [BEAT_W-1:0] beat;
  watchdog_limit = 200000;

  // Queue threshold of 32 cells, filled to 31
  request_pause(DST, 8'(1 << TC));
  request_pause(2, 8'hff);
  cycles(10);
  set_shared_size(160);
  set_pg(PG, 0, 1);
  set_class(TC, 1'b0, 1'b0, 2);
  commit();
  send_spaced(0, DST, 31, 64, TC, PG);
  wait_sources();
  cycles(100);

  // Twins in the band of a frame to port 2
  first      = make_frame(2, DST, 1, TC, PG);
  beat       = payload_beat(first.id, 0);
  first_byte = beat[7:0];
  do begin
    second = make_frame(3, DST, 1, TC, PG);
    beat   = payload_beat(second.id, 0);
  end while (beat[7:0] != first_byte);
  nudge      = make_frame(1, 2, 64, 0, 0);
  first.gap  = 2;
  second.gap = 5;
  send(nudge);
  send(first);
  send(second);
  wait_sources();
  cycles(100);

  request_pause(DST, 8'h00);
  request_pause(2, 8'h00);
  drain();
  if (sb.pairings.size() < 2) fail("the twins in one queue were settled, no pairing left open");

  // Twins into two classes, one cell left in the shared pool
  request_pause(DST, 8'(1 << TC | 1 << OTHER_TC));
  request_pause(2, 8'hff);
  cycles(10);
  set_shared_size(1);
  set_pg(PG, 0, 0);
  set_class(TC, 1'b0, 1'b0, 0);
  set_class(OTHER_TC, 1'b0, 1'b0, 0);
  commit();
  first      = make_frame(2, DST, 1, TC, PG);
  beat       = payload_beat(first.id, 0);
  first_byte = beat[7:0];
  do begin
    second = make_frame(3, DST, 1, OTHER_TC, PG);
    beat   = payload_beat(second.id, 0);
  end while (beat[7:0] != first_byte);
  nudge      = make_frame(1, 2, 64, 0, 0);
  first.gap  = 2;
  second.gap = 5;
  send(nudge);
  send(first);
  send(second);
  wait_sources();
  cycles(100);

  request_pause(DST, 8'h00);
  request_pause(2, 8'h00);
  drain();
  if (sb.pairings.size() < 4) fail("the twins in two classes were settled, no pairing left open");

  restore_defaults();
  finish_pass($sformatf("%0d copies left undecided, %0d pairings kept", sb.loose_fate.num(),
                        sb.pairings.size()));
endtask

// First cycle in which each ingress held a beat off
longint unsigned first_hold_cycle[MAX_PORTS];

always @(posedge clk) begin
  for (int p = 0; p < P; p++) begin
    if (rst_n && s_axis_tvalid[p] && !s_axis_tready[p] && first_hold_cycle[p] == 0) begin
      first_hold_cycle[p] = tb_cycle;
    end
  end
end

function automatic bit errored_sent();
  for (int p = 0; p < P; p += 2) begin
    if (src_queue[p].size() != 0 || src_active[p]) return 1'b0;
  end
  return 1'b1;
endfunction

// Even ports send errored one-beat frames one every second cycle, so each
// becomes a one-cell discard job. Odd ports send 129-byte frames at line rate
// to two ports each, whose releases reach the walker as two-cell chains. The
// two copy streams fill every egress port at its line rate. Every frame has
// its first beats at least 2 cycles apart and the registers keep their reset
// values, so no port may see s_axis_tready low.
task automatic test_walker_mix();
  localparam int unsigned ERRORED_FRAMES = 10000;
  longint unsigned        errored_stalls;
  longint unsigned        mcast_stalls;
  longint unsigned        mcast_frames;
  int unsigned            worst_port;
  logic            [31:0] free_cells;
  watchdog_limit = 400000;
  drain_limit    = 150000;
  clear_stats();

  // Errored one-beat frames
  for (int n = 0; n < ERRORED_FRAMES; n++) begin
    for (int p = 0; p < P; p += 2) begin
      frame_t frame;
      frame = make_frame(p, $urandom % P, 1 + $urandom % BEAT_BYTES, $urandom % CLASSES,
                         $urandom % PGS);
      frame.err = 1'b1;
      frame.gap = 1;
      send(frame);
    end
  end

  // Multicast copies at line rate until the errored frames are in
  while (!errored_sent()) begin
    for (int p = 1; p < P; p += 2) begin
      while (src_queue[p].size() < 2) begin
        logic [15:0] targets;
        targets = (16'(1) << ((p + 1) % P)) | (16'(1) << ((p + 2) % P));
        send(bitmap_frame(p, targets, 129, $urandom % CLASSES, $urandom % PGS));
      end
    end
    @(posedge clk);
  end
  wait_sources();

  // Ready of every port
  errored_stalls = 0;
  mcast_stalls   = 0;
  worst_port     = 0;
  for (int p = 0; p < P; p++) begin
    if (p % 2 == 0) errored_stalls += src_stall_cycles[p];
    else mcast_stalls += src_stall_cycles[p];
    if (src_stall_cycles[p] > src_stall_cycles[worst_port]) worst_port = p;
  end
  $display(
      "INFO walker_mix: s_axis_tready low for %0d cycles on errored ports, %0d on multicast ports",
      errored_stalls, mcast_stalls);
  $display("INFO walker_mix: %0d copies dropped, %0d either-way copies dropped",
           sb.verdicts[VERDICT_DROP], sb.either_dropped);
  if (errored_stalls + mcast_stalls != 0) begin
    fail($sformatf(
         "s_axis_tready held low for %0d cycles, %0d of them on ingress %0d from cycle %0d",
         errored_stalls + mcast_stalls,
         src_stall_cycles[worst_port],
         worst_port,
         first_hold_cycle[worst_port]
         ));
  end

  // Free cells once the copies have left
  drain();
  read_reg(REG_FREE_CELLS, free_cells);
  if (free_cells != TOTAL_CELLS) begin
    fail($sformatf("FREE_CELLS read %0d after the drain, expected %0d", free_cells, TOTAL_CELLS));
  end
  mcast_frames = 0;
  for (int p = 1; p < P; p += 2) mcast_frames += src_frames_sent[p];
  finish_pass($sformatf(
              "%0d errored and %0d multicast frames", ERRORED_FRAMES * (P / 2), mcast_frames));
endtask

// -----------------------------------------------------------------------------
// Cut-through start under bank contention
// -----------------------------------------------------------------------------

bit                     start_watch_armed = 1'b0;
bit                     start_watch              [MAX_PORTS];
int unsigned            start_watch_cells        [MAX_PORTS];
logic            [31:0] start_in_head            [MAX_PORTS];
int unsigned            start_in_beats           [MAX_PORTS];
int unsigned            start_in_needed          [MAX_PORTS];
bit                     start_out_busy           [MAX_PORTS];
longint unsigned        start_ready_cycle        [logic       [31:0]];
bit                     start_in_flight          [logic       [31:0]];
int unsigned            start_seen;
int unsigned            start_cut;
longint unsigned        start_slack;
string                  start_problem;

// A watched egress port is fed by the ingress of the same number only, and
// the head word names the frame on both sides
always @(posedge clk) begin
  if (!rst_n) begin
    for (int p = 0; p < MAX_PORTS; p++) begin
      start_in_beats[p] = 0;
      start_out_busy[p] = 1'b0;
    end
  end else if (start_watch_armed) begin
    for (int p = 0; p < P; p++) begin
      if (!start_watch[p]) continue;

      // Ingress side
      if (s_axis_tvalid[p] && s_axis_tready[p]) begin
        if (start_in_beats[p] == 0) begin
          int unsigned len;
          int unsigned cells;
          len   = s_axis_tuser[p].sb.len;
          cells = cells_of(len);
          if (cells > start_watch_cells[p] + 1) cells = start_watch_cells[p] + 1;
          start_in_needed[p] = cells * (CELL_BYTES / BEAT_BYTES);
          if (start_in_needed[p] > (len + BEAT_BYTES - 1) / BEAT_BYTES) begin
            start_in_needed[p] = (len + BEAT_BYTES - 1) / BEAT_BYTES;
          end
          start_in_head[p] = s_axis_tdata[p][31:0];
          start_in_flight[start_in_head[p]] = 1'b1;
        end
        start_in_beats[p]++;
        if (start_in_beats[p] == start_in_needed[p]) begin
          start_ready_cycle[start_in_head[p]] = tb_cycle;
        end
        if (s_axis_tlast[p]) begin
          start_in_flight.delete(start_in_head[p]);
          start_in_beats[p] = 0;
        end
      end

      // Egress side
      if (m_axis_tvalid[p] && !start_out_busy[p]) begin
        logic [31:0] head;
        head              = m_axis_tdata[p][31:0];
        start_out_busy[p] = 1'b1;
        start_seen++;
        if (start_in_flight.exists(head)) start_cut++;
        if (start_ready_cycle.exists(head) && start_ready_cycle[head] < tb_cycle) begin
          if (tb_cycle - start_ready_cycle[head] < start_slack) begin
            start_slack = tb_cycle - start_ready_cycle[head];
          end
        end else begin
          if (start_problem == "") begin
            start_problem = $sformatf(
                "egress %0d started the frame of head word %08h in cycle %0d before its start cells had arrived",
                p,
                head,
                tb_cycle
            );
          end
        end
        start_ready_cycle.delete(head);
      end
      if (m_axis_tvalid[p] && m_axis_tready[p] && m_axis_tlast[p]) start_out_busy[p] = 1'b0;
    end
  end
end

// The low ports carry frames at line rate from ingress p to egress p with no
// source stall, the first half cut through and the second half stored, so
// neither an underrun nor a cut frame is allowed. The high ports send one-beat
// frames one every second cycle to one or two other high ports, which keeps
// every bank read by the egress ports and freed by the walker. The starts are
// at their lowest effective value of 2, but for the second cut-through port
// of the full build at 3.
task automatic test_urgent_read();
  localparam int unsigned RUN_CYCLES = 25000;
  localparam int unsigned WHOLE_FRAME = 127;
  int unsigned            pairs;
  int unsigned            written     [2] = '{0, 3};
  int unsigned            load_ports  [$];
  longint unsigned        stop;
  longint unsigned        load_stalls;
  logic            [31:0] word;
  watchdog_limit = 400000;
  drain_limit    = 150000;
  pairs          = (P > 4) ? 4 : 2;
  for (int p = pairs; p < P; p++) load_ports.push_back(p);

  // Watched pairs and their starts
  set_egr_start(1);
  for (int p = 0; p < pairs; p++) begin
    start_watch[p] = 1'b1;
    if (p < pairs / 2) begin
      set_cut_through(p, 16'(1) << p);
      set_ct_start(p, written[p]);
      start_watch_cells[p] = effective_start(written[p]);
    end else begin
      start_watch_cells[p] = WHOLE_FRAME;
    end
  end
  commit();
  clear_stats();
  start_seen        = 0;
  start_cut         = 0;
  start_slack       = '1;
  start_problem     = "";
  start_watch_armed = 1'b1;

  // Traffic
  stop              = tb_cycle + RUN_CYCLES;
  while (tb_cycle < stop) begin
    for (int p = 0; p < pairs; p++) begin
      if (src_queue[p].size() < 2) begin
        int unsigned len;
        if ($urandom % 2 == 0 || P <= 4) len = 257 + $urandom % 1262;
        else len = 1519 + $urandom % (MAX_FRAME - 1518);
        send(make_frame(p, p, len, $urandom % CLASSES, $urandom % PGS));
      end
    end
    foreach (load_ports[k]) begin
      int unsigned p;
      p = load_ports[k];
      if (src_queue[p].size() < 2) begin
        logic   [15:0] targets;
        frame_t        frame;
        targets = 16'(1) << load_ports[$urandom%load_ports.size()];
        if ($urandom % 2 == 0) targets |= 16'(1) << load_ports[$urandom%load_ports.size()];
        frame     = bitmap_frame(p, targets, 8 + $urandom % 19, $urandom % CLASSES, $urandom % PGS);
        frame.gap = 1;
        send(frame);
      end
    end
    @(posedge clk);
  end
  wait_sources();
  drain();
  start_watch_armed = 1'b0;

  // An ingress held off may underrun by rule, and the check would be void
  load_stalls = 0;
  for (int p = 0; p < P; p++) begin
    if (p < pairs && src_stall_cycles[p] != 0) begin
      fail($sformatf(
           "watched ingress %0d held off for %0d cycles from cycle %0d",
           p,
           src_stall_cycles[p],
           first_hold_cycle[p]
           ));
    end
    if (p >= pairs) load_stalls += src_stall_cycles[p];
  end

  // Underruns and flags
  for (int p = 0; p < P; p++) begin
    read_reg(reg_stat(p, OFS_TX_UNDERRUN), word);
    if (word != 0) fail($sformatf("TX_UNDERRUN[%0d] read %0d", p, word));
    read_reg(reg_stat(p, OFS_TX_ERR), word);
    if (word != 0) fail($sformatf("TX_ERR[%0d] read %0d", p, word));
    if (mac_flagged[p] != 0) fail($sformatf("egress %0d flagged %0d frames", p, mac_flagged[p]));
  end

  // Starts
  if (start_problem != "") fail(start_problem);
  if (start_cut == 0) fail("no watched frame started before its last beat arrived");
  $display("INFO urgent_read: %0d watched starts, %0d before the last beat", start_seen, start_cut);
  $display("INFO urgent_read: first beats at least %0d cycles after the start cells", start_slack);
  $display("INFO urgent_read: s_axis_tready low for %0d cycles on the load ports", load_stalls);
  set_egr_start(2);
  restore_defaults();
  finish_pass();
endtask
