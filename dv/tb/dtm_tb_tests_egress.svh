// =============================================================================
// dtm_tb_tests_egress.svh : egress delivery-order tests
// =============================================================================

// Every counter read once more and matched against the pairings of the
// undecided deliveries as a whole
task automatic check_pairings();
  counter_read_t counts;
  logic   [31:0] word;
  for (int p = 0; p < P; p++) begin
    read_counter64(reg_stat(p, OFS_RX_PKTS), counts.rx_pkts[p]);
    read_counter64(reg_stat(p, OFS_RX_BYTES), counts.rx_bytes[p]);
    read_counter64(reg_stat(p, OFS_RX_DROP), counts.rx_drop[p]);
    read_counter64(reg_stat(p, OFS_RX_ERR), counts.rx_err[p]);
    read_counter64(reg_stat(p, OFS_TX_PKTS), counts.tx_pkts[p]);
    read_counter64(reg_stat(p, OFS_TX_BYTES), counts.tx_bytes[p]);
    read_reg(reg_stat(p, OFS_TX_ERR), word);
    counts.tx_err[p] = word;
    read_reg(reg_stat(p, OFS_TX_UNDERRUN), word);
    counts.tx_underrun[p] = word;
    read_reg(reg_stat(p, OFS_TX_DISCARD), word);
    counts.tx_discard[p] = word;
    for (int g = 0; g < PGS; g++) begin
      read_reg(reg_pg_port(REG_PG_LOSSLESS_DROP, p, g), word);
      counts.pg_lossless_drop[p][g] = word;
    end
  end
  for (int q = 0; q < Q; q++) begin
    read_counter64(reg_queue(q, OFS_Q_ENQ_PKTS), counts.q_enq_pkts[q]);
    read_counter64(reg_queue(q, OFS_Q_ENQ_BYTES), counts.q_enq_bytes[q]);
    read_counter64(reg_queue(q, OFS_Q_DEQ_PKTS), counts.q_deq_pkts[q]);
    read_counter64(reg_queue(q, OFS_Q_DEQ_BYTES), counts.q_deq_bytes[q]);
    for (int r = 0; r < REASONS; r++) begin
      read_reg(reg_queue(q, OFS_Q_DROP_SHARED + 4 * r), word);
      counts.q_drop[q][r] = word;
    end
    read_reg(reg_queue(q, OFS_Q_ECN_MARKED), word);
    counts.q_ecn[q] = word;
  end
  sb.check_pairing(counts);
endtask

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

  check_pairings();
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

  check_pairings();

  restore_defaults();
  finish_pass($sformatf("%0d copies left undecided, %0d pairings kept", sb.loose_fate.num(),
                        sb.pairings.size()));
endtask
