// =============================================================================
// dtm_tb_tests_rank.svh : start reads ranked beside started frames
// =============================================================================

// =============================================================================
// Bank levels of ingress 0
// =============================================================================

// Cells that ingress 0 writes, counted per bank by the kind of their frame.
// The buffer is empty at the start of a test and every other writer is idle
// while these counts are used, so they give the occupancy that the
// distributor ranks.
typedef enum int unsigned {
  RANK_HOLD,
  RANK_SPARE,
  RANK_LONG,
  RANK_SHORT,
  RANK_KINDS
} rank_kind_e;

localparam int unsigned RANK_LONG_MAX = 8;
localparam int unsigned RANK_HEAD_CELLS = 4;

bit              rank_track = 1'b0;
rank_kind_e      rank_kinds          [$];
rank_kind_e      rank_kind;
int unsigned     rank_position;
longint unsigned rank_cells          [RANK_KINDS][MAX_PORTS];
longint unsigned rank_stray;
int unsigned     rank_long_count;
int unsigned     rank_long_banks     [RANK_LONG_MAX][RANK_HEAD_CELLS];

`ifndef DTM_TB_GATE
always @(posedge clk) begin
  if (rst_n && rank_track && place_grant[0]) begin
    if (place_first[0]) begin
      rank_kind     = (rank_kinds.size() != 0) ? rank_kinds.pop_front() : RANK_KINDS;
      rank_position = 0;
      if (rank_kind == RANK_LONG) rank_long_count++;
    end else begin
      rank_position++;
    end
    if (rank_kind == RANK_KINDS) begin
      rank_stray++;
    end else begin
      rank_cells[rank_kind][place_bank[0]]++;
    end
    if (rank_kind == RANK_LONG && rank_position < RANK_HEAD_CELLS &&
        rank_long_count >= 1 && rank_long_count <= RANK_LONG_MAX) begin
      rank_long_banks[rank_long_count-1][rank_position] = place_bank[0];
    end
  end
end
`endif

function automatic longint unsigned rank_level(int unsigned bank);
  longint unsigned level;
  level = 0;
  for (int k = 0; k < RANK_KINDS; k++) level += rank_cells[k][bank];
  return level;
endfunction

function automatic void rank_forget(rank_kind_e kind);
  for (int b = 0; b < MAX_PORTS; b++) rank_cells[kind][b] = 0;
endfunction

function automatic string rank_levels_text();
  string text;
  text = "";
  for (int b = 0; b < CFG.banks; b++) text = {text, $sformatf(" %0d", rank_level(b))};
  return text;
endfunction

task automatic rank_send(rank_kind_e kind, frame_t frame);
  rank_kinds.push_back(kind);
  send(frame);
endtask

task automatic rank_written();
  wait_sources();
  cycles(30);
endtask

// Spare frames are good one-cell frames in the errored class, which is
// drained on its own while every other class stays paused
function automatic frame_t rank_one_cell(bit spare);
  frame_t frame;
  if (spare) begin
    frame = make_frame(0, $urandom % P, 1 + $urandom % BEAT_BYTES, ERRORED_CLASS, PGS - 1);
  end else begin
    frame = make_frame(0, $urandom % P, 1 + $urandom % BEAT_BYTES, $urandom % LEAD_CLASS,
                       $urandom % LEAD_GROUP);
  end
  frame.gap = 4;
  return frame;
endfunction

task automatic rank_drain_spare();
  for (int p = 0; p < P; p++) request_pause(p, ~(CLASSES'(1) << ERRORED_CLASS));
  cycles(8);
  for (int p = 0; p < P; p++) wait_port_idle(p, 100000, CLASSES'(1) << ERRORED_CLASS);
  set_pause_all('1);
  cycles(20);
  rank_forget(RANK_SPARE);
endtask

// One-cell hold frames raise every bank to the fullest
task automatic rank_level_up(string what);
  for (int pass = 0; pass < 4; pass++) begin
    longint unsigned top;
    longint unsigned need;
    top = 0;
    for (int b = 0; b < CFG.banks; b++) if (rank_level(b) > top) top = rank_level(b);
    need = 0;
    for (int b = 0; b < CFG.banks; b++) need += top - rank_level(b);
    if (need == 0) return;
    for (longint unsigned n = 0; n < need; n++) rank_send(RANK_HOLD, rank_one_cell(1'b0));
    rank_written();
  end
  fail($sformatf("%s: banks not levelled after four passes, levels%s", what, rank_levels_text()));
endtask

// From level banks, one round of one-cell frames puts a spare cell in every
// bank of below and a hold cell in every other bank. Once the spares have
// left, the banks of below are one cell under bank 0 and the others level
// with it.
task automatic rank_shape(logic [15:0] below, string what);
  for (int attempt = 0; attempt < 3; attempt++) begin
    bit placed;
    rank_level_up(what);
    for (int b = 0; b < CFG.banks; b++) rank_send(below[b] ? RANK_SPARE : RANK_HOLD,
                                                  rank_one_cell(below[b]));
    rank_written();
    rank_drain_spare();
    placed = 1'b1;
    for (int b = 1; b < CFG.banks; b++) begin
      if (below[b] != (rank_level(b) < rank_level(0))) placed = 1'b0;
    end
    if (placed) return;
  end
  fail($sformatf("%s: banks %b not brought below bank 0, levels%s", what, below,
                 rank_levels_text()));
endtask

// Bank 0 is brought depth cells under every other bank: from level banks,
// each step writes a spare cell into bank 0 and a hold frame of Banks - 1
// cells into the others, and the spares then leave.
task automatic rank_lower_bank_zero(int unsigned depth, string what);
  for (int attempt = 0; attempt < 3; attempt++) begin
    bit lowered;
    rank_level_up(what);
    for (int n = 0; n < depth; n++) begin
      frame_t hold;
      rank_send(RANK_SPARE, rank_one_cell(1'b1));
      hold     = make_frame(0, (n + 1) % P, CELL_BYTES * (CFG.banks - 2) + 1 +
                            $urandom % CELL_BYTES, $urandom % LEAD_CLASS, $urandom % LEAD_GROUP);
      hold.gap = 4;
      rank_send(RANK_HOLD, hold);
    end
    rank_written();
    rank_drain_spare();
    lowered = 1'b1;
    for (int b = 1; b < CFG.banks; b++) begin
      if (rank_level(0) + depth > rank_level(b)) lowered = 1'b0;
    end
    if (lowered) return;
  end
  fail($sformatf("%s: bank 0 not brought %0d cells under the others, levels%s", what, depth,
                 rank_levels_text()));
endtask

function automatic longint unsigned rank_drops();
  return sb.verdicts.exists(VERDICT_DROP) ? longint'(sb.verdicts[VERDICT_DROP]) +
                                            sb.either_dropped : sb.either_dropped;
endfunction

// =============================================================================
// Bank 0 requests beside the reads of one port
// =============================================================================

// Requests of the other ports waiting for bank 0, taken in every cycle and in
// the first cycle of each bank 0 read of the watched port, urgent or not.
// The rank of the reads does not change these counts, so they show that the
// crowd was reached whatever the design grants.
bit              rank_watch = 1'b0;
int unsigned     rank_port;
bit              rank_pending        [2];
int unsigned     rank_crowd_at       [$];
int unsigned     rank_urgent_peak;

`ifndef DTM_TB_GATE
always @(posedge clk) begin
  if (rst_n && rank_watch) begin
    int unsigned others;
    int unsigned urgent;
    others = 0;
    urgent = 0;
    for (int p = 0; p < P; p++) begin
      for (int e = 0; e < 2; e++) begin
        if (p != rank_port && head_req_valid[p][e] &&
            (head_req_addr[p][e] >> row_w(CFG)) == 0) begin
          others++;
          if (head_req_urgent[p][e]) urgent++;
        end
      end
    end
    if (urgent > rank_urgent_peak) rank_urgent_peak = urgent;

    for (int e = 0; e < 2; e++) begin
      if (head_req_valid[rank_port][e] && (head_req_addr[rank_port][e] >> row_w(CFG)) == 0) begin
        if (!rank_pending[e]) rank_crowd_at.push_back(others);
        rank_pending[e] = !head_req_gnt[rank_port][e];
      end else begin
        rank_pending[e] = 1'b0;
      end
    end
  end
end
`endif

task automatic rank_watch_begin(int unsigned port);
  rank_port        = port;
  rank_pending[0]  = 1'b0;
  rank_pending[1]  = 1'b0;
  rank_urgent_peak = 0;
  rank_crowd_at.delete();
  rank_watch       = 1'b1;
endtask

function automatic int unsigned rank_crowd_peak();
  int unsigned peak;
  peak = 0;
  foreach (rank_crowd_at[k]) if (rank_crowd_at[k] > peak) peak = rank_crowd_at[k];
  return peak;
endfunction

// Start-read probe of dtm_tb_tests_start.svh, cleared for a new round
task automatic rank_head_clear(int unsigned port, int unsigned bound);
  head_port          = port;
  head_bound         = bound;
  head_order.delete();
  head_cells.delete();
  head_dst           = MAX_PORTS;
  head_position      = 0;
  head_long_cells    = 0;
  head_long_in_bank  = 0;
  head_first_in_bank = 0;
  head_packets       = 0;
  head_wait.delete();
  head_plain.delete();
  head_bank_grants_at.delete();
  head_requested.delete();
  head_reads         = 0;
  head_worst         = 0;
  head_worst_plain   = 0;
  head_worst_cycle   = 0;
  head_worst_crowd   = 0;
  head_over          = 0;
  head_gap_worst     = 0;
  head_last_end      = 0;
  head_bank_grants   = 0;
  head_in_frame      = 1'b0;
endtask

// Urgent bound of a read of a frame holding nothing (Debrecen-TM
// Architecture, Section 4.9): 2P picks of the bank's round, the due walker
// read and the cycle by which the urgent bit lags the FIFO
function automatic int unsigned rank_start_bound();
  return 2 * P + (2 * P + 32) / 33;
endfunction

// =============================================================================
// Long stored starts beside one-cell frames of the other ports
// =============================================================================

// Banks that the first three cells of long frame j are to take. They are
// spread so that no bank holds one cell index of two frames, where the build
// has the banks for it. The reduced build has only banks 1 to 3 for them.
function automatic logic [15:0] rank_triple(int unsigned j, int unsigned long_ports);
  int unsigned step;
  step = (CFG.banks - 1 - long_ports) / 2;
  if (step == 0) return 16'(4'b1110);
  return (16'(1) << (1 + j)) | (16'(1) << (1 + j + step)) | (16'(1) << (1 + j + 2 * step));
endfunction

// Paused class 6 holds one 24-cell stored frame for each long port and ten
// one-cell frames for each other port. Cells 0 to 2 of every long frame lie
// outside bank 0, no bank holding one cell index of two of them, and cell 3
// of each lies in bank 0 beside every one-cell frame. Each long frame is
// written onto banks shaped so that its first three cells find the banks of
// its triple below bank 0 and cell 3 finds bank 0 the least occupied it may
// use. Bank 0 is then brought under the others for the one-cell frames.
// Errored two-cell frames keep a walker read of bank 0 waiting, and the
// class is released on every port in one cycle. The long frames start
// together and read cell 3 from bank 0 while the short ports read their
// packets there. EGR_LOW is 3, or the value of +egr_low, and at 0 the short
// ports run below a minimum rate of 80 Gb/s. No stored frame may underrun.
task automatic test_start_beside_short();
  localparam int unsigned LONG_CELLS = 24;
  localparam int unsigned SHORT_FRAMES = 10;
  int unsigned     rounds;
  int unsigned     long_ports;
  int unsigned     short_ports;
  int unsigned     low_mark;
  int unsigned     depth;
  logic     [15:0] short_mask;
  if (!$value$plusargs("egr_low=%d", low_mark)) low_mark = 3;
  watchdog_limit = 3000000;
  drain_limit    = 150000;
  rounds         = (P > 4) ? 3 : 2;
  long_ports     = (P > 4) ? 6 : 2;
  short_mask     = '0;
  for (int p = 0; p < P; p++) if (p == 0 || p > long_ports) short_mask[p] = 1'b1;
  short_ports = $countones(short_mask);
  depth       = short_ports * SHORT_FRAMES + ((P > 4) ? 24 : 8);
`ifdef DTM_TB_GATE
  fail("start_beside_short places its cells through the ingress probes, absent at gate level");
`endif
  clear_stats();
  walker_watch_start();
  set_egr_cfg(2, low_mark);
  if (low_mark == 0) begin
    for (int p = 0; p < P; p++) begin
      if (short_mask[p]) begin
        cfg_write(map_port_shaper(p, MAP_MIN_RATE), rate_code(0.8 * RATE_100G_MILLI / 1000.0));
      end
    end
  end
  commit();
  $display("INFO start_beside_short: EGR_LOW %0d, %0d long ports, %0d short ports", low_mark,
           long_ports, short_ports);
  for (int k = 0; k < RANK_KINDS; k++) rank_forget(rank_kind_e'(k));
  rank_stray = 0;

  for (int round = 0; round < rounds; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    longint unsigned drops_before;
    what = $sformatf("start_beside_short round %0d", round);
    mark_round(frames_before, queued);
    drops_before = rank_drops();
    set_pause_all('1);
    src_rate_milli[0] = RATE_100G_MILLI / 2;
    rank_long_count   = 0;
    rank_track        = 1'b1;

    // Long frames, each on its own shaped banks
    for (int j = 0; j < long_ports; j++) begin
      rank_shape(rank_triple(j, long_ports), what);
      rank_send(RANK_LONG, make_frame(0, 1 + j, CELL_BYTES * LONG_CELLS - $urandom % BEAT_BYTES,
                                      LEAD_CLASS, $urandom % LEAD_GROUP));
      queued[1+j]++;
      rank_written();
    end

    // One-cell frames in bank 0
    rank_lower_bank_zero(depth, what);
    for (int n = 0; n < SHORT_FRAMES; n++) begin
      for (int p = 0; p < P; p++) begin
        if (!short_mask[p]) continue;
        rank_send(RANK_SHORT, make_frame(0, p, CELL_BYTES - $urandom % BEAT_BYTES, LEAD_CLASS,
                                         $urandom % LEAD_GROUP));
        queued[p]++;
      end
    end
    rank_written();
    rank_track        = 1'b0;
    src_rate_milli[0] = SPEED_MILLI[sb.act.speed[0]] * src_load_pct[0] / 100;

    // The spare frames have left, so the round's frames are counted from here
    for (int p = 0; p < MAX_PORTS; p++) frames_before[p] = mac_frames[p];

    // Probe of the placement
    for (int j = 0; j < long_ports; j++) begin
      $display("RESULT %s: long frame of egress %0d, cells 0 to 3 in banks %0d %0d %0d %0d", what,
               1 + j, rank_long_banks[j][0], rank_long_banks[j][1], rank_long_banks[j][2],
               rank_long_banks[j][3]);
    end
    $display("RESULT %s: %0d of %0d one-cell frames in bank 0", what, rank_cells[RANK_SHORT][0],
             short_ports * SHORT_FRAMES);
    if (rank_long_count != long_ports || rank_stray != 0 || rank_kinds.size() != 0) begin
      fail($sformatf("%s: %0d long frames and %0d stray cells seen, %0d frames not seen", what,
                     rank_long_count, rank_stray, rank_kinds.size()));
    end
    if (rank_drops() != drops_before) begin
      fail($sformatf("%s: %0d frames dropped while the banks were shaped", what,
                     rank_drops() - drops_before));
    end
    for (int j = 0; j < long_ports; j++) begin
      if (rank_long_banks[j][3] != 0) begin
        fail($sformatf("%s: cell 3 of the long frame of egress %0d lies in bank %0d, not bank 0",
                       what, 1 + j, rank_long_banks[j][3]));
      end
      for (int k = 0; k < 3; k++) begin
        if (rank_long_banks[j][k] == 0) begin
          fail($sformatf("%s: cell %0d of the long frame of egress %0d lies in bank 0", what, k,
                         1 + j));
        end
        if (rank_triple(j, long_ports) == rank_triple(0, long_ports)) continue;
        for (int i = 0; i < j; i++) begin
          if (rank_long_banks[i][k] == rank_long_banks[j][k]) begin
            fail($sformatf("%s: cell %0d of the long frames of egress %0d and %0d share bank %0d",
                           what, k, 1 + i, 1 + j, rank_long_banks[j][k]));
          end
        end
      end
    end
    if (rank_cells[RANK_SHORT][0] != short_ports * SHORT_FRAMES) begin
      fail($sformatf("%s: only %0d of %0d one-cell frames in bank 0", what,
                     rank_cells[RANK_SHORT][0], short_ports * SHORT_FRAMES));
    end

    // Release beside waiting chains
    crowd_count_begin();
    send_chain_load(6, 8);
    cycles(20);
    pause_hold_only();
    wait_sources();
    wait_leads_out();
    crowd_count_end({what, " release"});
    check_round_frames(what, frames_before, queued);
    check_walker_run(what, 1'b0);
    $display("RESULT %s: no underrun, %0d frames checked", what, long_ports +
             short_ports * SHORT_FRAMES);
    cycles(WALKER_WINDOW);
    rank_forget(RANK_LONG);
    rank_forget(RANK_SHORT);
  end

  set_pause_all('0);
  drain();
  walker_watch = 1'b0;
  for (int p = 0; p < P; p++) cfg_write(map_port_shaper(p, MAP_MIN_RATE), 0);
  set_egr_cfg(2, 3);
  restore_defaults();
  finish_pass();
endtask

// =============================================================================
// A plain start read beside ports below their minimum rate
// =============================================================================

// EGR_CFG is 0x20, and the last ports run below a minimum rate of 80 Gb/s.
// Bank 0 is emptied below a paused backlog, and paused class 6 holds one-cell
// frames for those ports and one one-cell frame for port 1, all in bank 0.
// Class 6 is used for port 1 as well, because classes 0 to 5 hold the
// backlog. The class is released on every port in one cycle. The bank-0
// reads of the minimum-rate ports are urgent through port_urgent for as
// long as their queues last, and port 1 sends no frame, so its read belongs
// to a packet that has not started.
//
// The read must be granted within the start bound above (33 cycles at 16
// ports), which is the round robin of the level that ranks the reads of
// packets not started, with the due walker read and the one-cycle lag of the
// urgent bit. The frame must then leave within 4 cycles of pause sampling
// and 2 cycles to its choice (Interface Specification, Sections 5.3 and 5.1),
// the 10 cycles from a choice to the first beat (Section 5.3), that read
// bound and the beats of one cell, counted from the fall of pause_rx. Port 1
// has no frame ahead of it.
task automatic test_low_mark_min_rate();
  localparam int unsigned ROUNDS = 2;
  localparam int unsigned SINGLE_PORT = 1;
  int unsigned     frames;
  int unsigned     min_ports;
  int unsigned     read_bound;
  int unsigned     leave_bound;
  logic     [15:0] min_mask;
  watchdog_limit = 3000000;
  drain_limit    = 150000;
  frames         = (P > 4) ? 32 : 24;
  min_mask       = '0;
  for (int p = 0; p < P; p++) begin
    if ((P > 4) ? (p >= 7) : (p != SINGLE_PORT)) min_mask[p] = 1'b1;
  end
  min_ports   = $countones(min_mask);
  read_bound  = rank_start_bound();
  leave_bound = 4 + 2 + 10 + read_bound + CELL_BYTES / BEAT_BYTES;
`ifdef DTM_TB_GATE
  fail("low_mark_min_rate measures its read through the egress probes, absent at gate level");
`endif
  clear_stats();
  walker_watch_start();
  set_egr_cfg(2, 0);
  for (int p = 0; p < P; p++) begin
    if (min_mask[p]) begin
      cfg_write(map_port_shaper(p, MAP_MIN_RATE), rate_code(0.8 * RATE_100G_MILLI / 1000.0));
    end
  end
  commit();
  empty_bank_zero(min_ports * frames + 24, "low_mark_min_rate fill");
  $display("INFO low_mark_min_rate: %0d ports below their minimum, read bound %0d, leave bound %0d cycles",
           min_ports, read_bound, leave_bound);

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    longint unsigned single_before;
    longint unsigned release_cycle;
    longint unsigned leave;
    what = $sformatf("low_mark_min_rate round %0d", round);
    mark_round(frames_before, queued);

    // One-cell frames in bank 0, paused
    set_pause_all('1);
    rank_head_clear(SINGLE_PORT, read_bound);
    head_write = 1'b1;
    crowd_write_begin();
    send(make_frame(0, SINGLE_PORT, 64 + $urandom % 65, LEAD_CLASS, $urandom % LEAD_GROUP));
    head_order.push_back(SINGLE_PORT);
    queued[SINGLE_PORT]++;
    for (int n = 0; n < frames; n++) begin
      for (int p = 0; p < P; p++) begin
        if (!min_mask[p]) continue;
        send(make_frame(0, p, 64 + $urandom % 65, LEAD_CLASS, $urandom % LEAD_GROUP));
        head_order.push_back(p);
        queued[p]++;
      end
    end
    crowd_write_end(what);
    head_write = 1'b0;

    // Probe of the placement
`ifndef DTM_TB_GATE
    $display("RESULT %s: %0d of %0d minimum-rate frames and %0d of %0d frames of egress %0d in bank 0",
             what, head_long_in_bank, head_long_cells, head_first_in_bank, head_packets,
             SINGLE_PORT);
    if (head_packets != 1 || head_first_in_bank != 1 || head_long_cells != min_ports * frames ||
        4 * head_long_in_bank < 3 * head_long_cells) begin
      fail($sformatf("%s: bank 0 holds %0d of %0d minimum-rate frames and %0d of %0d frames of egress %0d, so it is not crowded",
                     what, head_long_in_bank, head_long_cells, head_first_in_bank, head_packets,
                     SINGLE_PORT));
    end
`endif

    // Every port released in one cycle
    single_before = mac_frames[SINGLE_PORT];
    rank_watch_begin(SINGLE_PORT);
    head_watch = 1'b1;
    fork
      pause_hold_only();
    join_none
    do @(posedge clk); while (pause_rx[SINGLE_PORT][LEAD_CLASS]);
    release_cycle = tb_cycle;
    while (mac_frames[SINGLE_PORT] == single_before) begin
      @(posedge clk);
      if (tb_cycle > release_cycle + 100000) fail($sformatf("%s: egress %0d sent nothing", what,
                                                            SINGLE_PORT));
    end
    leave = tb_cycle - release_cycle;
    wait_leads_out();
    cycles(20);
    head_watch = 1'b0;
    rank_watch = 1'b0;

`ifndef DTM_TB_GATE
    $display("RESULT %s: read of egress %0d waited %0d cycles (%0d plain, %0d bank 0 grants to other ports), bound %0d",
             what, SINGLE_PORT, head_worst, head_worst_plain, head_worst_crowd, read_bound);
    $display("RESULT %s: frame of egress %0d left %0d cycles after the release, bound %0d", what,
             SINGLE_PORT, leave, leave_bound);
    $display("RESULT %s: up to %0d urgent bank 0 requests of other ports in one cycle, %0d at the read",
             what, rank_urgent_peak, rank_crowd_peak());
    if (rank_urgent_peak < min_ports) begin
      fail($sformatf("%s: at most %0d urgent bank 0 requests of the %0d minimum-rate ports, so port_urgent did not hold",
                     what, rank_urgent_peak, min_ports));
    end
    if (head_reads != 1) begin
      fail($sformatf("%s: %0d reads of egress %0d seen, 1 expected", what, head_reads,
                     SINGLE_PORT));
    end
    if (head_worst > read_bound) begin
      fail($sformatf("%s: read of egress %0d waited %0d cycles, above %0d", what, SINGLE_PORT,
                     head_worst, read_bound));
    end
`endif
    if (leave > leave_bound) begin
      fail($sformatf("%s: frame of egress %0d left %0d cycles after the release, above %0d", what,
                     SINGLE_PORT, leave, leave_bound));
    end
    check_round_frames(what, frames_before, queued);
    check_walker_run(what, 1'b0);
  end

  set_pause_all('0);
  drain();
  walker_watch = 1'b0;
  for (int p = 0; p < P; p++) cfg_write(map_port_shaper(p, MAP_MIN_RATE), 0);
  set_egr_cfg(2, 3);
  restore_defaults();
  finish_pass();
endtask

// =============================================================================
// Cut-through latency beside a crowd of long stored frames
// =============================================================================

// Bank 0 is emptied below a paused backlog. Ingress 0 writes 24-cell stored
// frames for ports 1 to P - 1 into paused class 6, equal in length at each
// position, so that cells 0, 8 and 16 of every frame lie in bank 0. The MACs
// of those ports take 90% of the line rate, and the class is released on
// every port in one cycle, so the ports read bank 0 in step. Ingress 0 then
// sends cut-through frames to idle port 0 one at a time, each at a random
// offset, whose first cell takes bank 0. The first-beat latency and its
// spread are taken as ct_latency takes them, against 48 and 4 cycles
// (Interface Specification, Section 4.4).
task automatic test_start_latency_crowd();
  localparam int unsigned ROUNDS = 3;
  localparam int unsigned LONG_CELLS = 24;
  localparam int unsigned PROBE_PORT = 0;
  int unsigned     frames;
  int unsigned     counted;
  int unsigned     probes_sent;
  int unsigned     crowd_peak;
  longint unsigned worst;
  longint unsigned best;
  watchdog_limit = 3000000;
  drain_limit    = 150000;
  frames         = (P > 4) ? 8 : 12;
  worst          = 0;
  best           = '1;
  counted        = 0;
  probes_sent    = 0;
  crowd_peak     = 0;
`ifdef DTM_TB_GATE
  fail("start_latency_crowd places its cells through the ingress probes, absent at gate level");
`endif
  sb.record_latency = 1'b1;
  sb.latencies.delete();
  clear_stats();
  walker_watch_start();
  empty_bank_zero((P - 1) * frames * 3 + 96, "start_latency_crowd fill");
  set_cut_through(0, 16'(1) << PROBE_PORT);
  commit();

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    longint unsigned most_in_bank;
    int unsigned     round_probes;
    bit              crowd_left;
    what = $sformatf("start_latency_crowd round %0d", round);
    mark_round(frames_before, queued);

    // Long frames, cells 0, 8 and 16 in bank 0, paused
    set_pause_all('1);
    rank_head_clear(PROBE_PORT, rank_start_bound());
    head_write = 1'b1;
    crowd_write_begin();
    for (int n = 0; n < frames; n++) begin
      int unsigned len;
      len = CELL_BYTES * LONG_CELLS - $urandom % BEAT_BYTES;
      for (int p = 0; p < P; p++) begin
        if (p == PROBE_PORT) continue;
        send(make_frame(0, p, len, LEAD_CLASS, $urandom % LEAD_GROUP));
        head_order.push_back(p);
        queued[p]++;
      end
    end
    crowd_write_end(what);

`ifndef DTM_TB_GATE
    most_in_bank = (P - 1) * frames * ((LONG_CELLS + stored_apart()) / (stored_apart() + 1));
    $display("RESULT %s: %0d of %0d long-frame cells in bank 0, at most %0d allowed", what,
             head_long_in_bank, head_long_cells, most_in_bank);
    if (head_long_cells != (P - 1) * frames * LONG_CELLS ||
        4 * head_long_in_bank < 3 * most_in_bank) begin
      fail($sformatf("%s: bank 0 holds %0d long-frame cells of %0d allowed, so it is not crowded",
                     what, head_long_in_bank, most_in_bank));
    end
`endif

    // Release at 90% of the line rate, probes into the idle port
    for (int p = 0; p < P; p++) begin
      if (p != PROBE_PORT) mac_rate_milli[p] = SPEED_MILLI[sb.act.speed[p]] * 90 / 100;
    end
    rank_watch_begin(PROBE_PORT);
    head_watch   = 1'b1;
    round_probes = 0;
    pause_hold_only();
    do begin
      wait_port_idle(PROBE_PORT, 100000, CLASSES'(1) << LEAD_CLASS);
      cycles($urandom % 48);
      crowd_left = 1'b0;
      for (int p = 0; p < P; p++) begin
        if (p != PROBE_PORT && mac_frames[p] - frames_before[p] + 1 < queued[p]) crowd_left = 1'b1;
      end
      if (!crowd_left) break;
      send(make_frame(0, PROBE_PORT, 256 + $urandom % 257, LEAD_CLASS, $urandom % LEAD_GROUP));
      head_order.push_back(PROBE_PORT);
      queued[PROBE_PORT]++;
      round_probes++;
      wait_sources_port(0);
    end while (1);
    wait_leads_out();
    cycles(20);
    head_write = 1'b0;
    head_watch = 1'b0;
    rank_watch = 1'b0;
    for (int p = 0; p < P; p++) mac_rate_milli[p] = SPEED_MILLI[sb.act.speed[p]];
    probes_sent += round_probes;

`ifndef DTM_TB_GATE
    if (rank_crowd_peak() > crowd_peak) crowd_peak = rank_crowd_peak();
    $display("RESULT %s: %0d probes, %0d first cells in bank 0, up to %0d bank 0 requests of other ports at a probe read, longest start read wait %0d cycles",
             what, round_probes, head_first_in_bank, rank_crowd_peak(), head_worst);
    if (head_packets != round_probes || head_first_in_bank != round_probes) begin
      fail($sformatf("%s: %0d of %0d probe first cells in bank 0", what, head_first_in_bank,
                     round_probes));
    end
`endif
    check_round_frames(what, frames_before, queued);
    check_walker_run(what, 1'b0);
  end

  // Latency as ct_latency takes it
  set_pause_all('0);
  drain();
  foreach (sb.latencies[k]) begin
    longint unsigned latency;
    if (sb.latencies[k].src != 0 || sb.latencies[k].port != PROBE_PORT) continue;
    latency = sb.latencies[k].present_cycle - sb.latencies[k].first_cycle;
    if (latency > worst) worst = latency;
    if (latency < best) best = latency;
    counted++;
  end
  sb.latencies.delete();
  sb.record_latency = 1'b0;
  $display("RESULT start_latency_crowd %0d target 48", worst);
  $display("RESULT start_latency_crowd_spread %0d target 4", worst - best);
  $display("RESULT start_latency_crowd: %0d probes, latency %0d to %0d cycles, up to %0d bank 0 requests of other ports at a probe read",
           counted, best, worst, crowd_peak);
  if (counted != probes_sent || counted == 0) begin
    fail($sformatf("%0d probe latencies recorded for %0d probes", counted, probes_sent));
  end
`ifndef DTM_TB_GATE
  if (2 * crowd_peak < P - 1) begin
    fail($sformatf("at most %0d bank 0 requests of other ports met a probe read, so the crowd was not reached",
                   crowd_peak));
  end
`endif
  if (worst > 48) fail($sformatf("cut-through first-beat latency %0d cycles, above 48", worst));
  if (worst - best > 4) begin
    fail($sformatf("cut-through latency spread %0d cycles, above 4", worst - best));
  end
  walker_watch = 1'b0;
  restore_defaults();
  finish_pass($sformatf("%0d probes, latency %0d to %0d cycles", counted, best, worst));
endtask

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_test_rank(string name, output bit found);
  found = 1'b1;
  case (name)
    "start_beside_short":  test_start_beside_short();
    "low_mark_min_rate":   test_low_mark_min_rate();
    "start_latency_crowd": test_start_latency_crowd();
    default:               run_test_early(name, found);
  endcase
endtask
