// =============================================================================
// dtm_tb_tests_starts.svh : crowded starts of short stored and cut-through frames
// =============================================================================

// =============================================================================
// Placement and start probes
// =============================================================================

localparam int unsigned STARTS_PACKETS = 16;
localparam int unsigned STARTS_CELLS   = 16;
localparam int unsigned STARTS_FRAMES  = 6;
localparam int unsigned STARTS_BANK    = 2;

// Banks of the cells that ingress 0 writes, packet by packet, and the first
// beat of every egress port after a release
bit              starts_write = 1'b0;
int              starts_packet;
int unsigned     starts_cells[STARTS_PACKETS];
int unsigned     starts_bank [STARTS_PACKETS][STARTS_CELLS];
bit              starts_beat_watch = 1'b0;
longint unsigned starts_first_beat[MAX_PORTS];

`ifndef DTM_TB_GATE
always @(posedge clk) begin
  if (rst_n && starts_write && u_dut.g_ingress[0].u_ingress.wr_gnt_valid) begin
    if (!u_dut.g_ingress[0].u_ingress.wr_req.prev_valid) starts_packet++;
    if (starts_packet >= 0 && starts_packet < STARTS_PACKETS &&
        starts_cells[starts_packet] < STARTS_CELLS) begin
      starts_bank[starts_packet][starts_cells[starts_packet]] =
          int'(u_dut.g_ingress[0].u_ingress.wr_gnt_cell) >> row_w(CFG);
      starts_cells[starts_packet]++;
    end
  end
end
`endif

always @(posedge clk) begin
  if (rst_n && starts_beat_watch) begin
    for (int p = 0; p < P; p++) begin
      if (m_axis_tvalid[p] && m_axis_tready[p] && starts_first_beat[p] == 0) begin
        starts_first_beat[p] = tb_cycle;
      end
    end
  end
end

task automatic starts_write_begin();
  for (int k = 0; k < STARTS_PACKETS; k++) starts_cells[k] = 0;
  starts_packet = -1;
  starts_write  = 1'b1;
endtask

// =============================================================================
// Stored frames of four cells starting together beside a due walker read
// =============================================================================

// Hold level of every bank after the fill, in cells above the lowest. Frame j
// writes its cells 0 and 1 into the pair of banks 4 + 2j and 5 + 2j, one
// level below bank 2, and its cell 2 into bank 2, which wins the tie with
// every bank above it in number. Cell 3 takes bank 3. Each later pair waits
// one level higher, and bank 2 rises by one per frame, so the next pair is
// below it when its frame comes. Banks 0 and 1 stay above every level used.
function automatic int unsigned start_crowd_level(int unsigned bank);
  case (bank)
    0, 1:    return 10;
    2, 3:    return 1;
    default: return (bank - 4) / 2;
  endcase
endfunction

// The fill writes every bank once per period in bank order. A bank takes a
// hold cell in the periods below its level and a lead cell in the others,
// and runs of one kind form one frame.
task automatic start_crowd_fill(string what);
  int unsigned periods;
  periods = 0;
  for (int b = 0; b < CFG.banks; b++) begin
    if (start_crowd_level(b) > periods) periods = start_crowd_level(b);
  end
  set_pause_all('1);
  crowd_fill_begin();
  for (int n = 0; n < periods; n++) begin
    int unsigned first;
    first = 0;
    for (int b = 1; b <= CFG.banks; b++) begin
      bit held_first;
      bit held_this;
      held_first = n < int'(start_crowd_level(first));
      held_this  = (b < CFG.banks) && (n < int'(start_crowd_level(b)));
      if (b == CFG.banks || held_this != held_first) begin
        frame_t frame;
        int unsigned cells;
        cells = b - first;
        if (held_first) begin
          frame = make_frame(0, (n + 1 + b) % P, CELL_BYTES * cells - $urandom % BEAT_BYTES,
                             $urandom % LEAD_CLASS, $urandom % LEAD_GROUP);
        end else begin
          frame = make_frame(0, (n + b) % P, CELL_BYTES * cells - $urandom % BEAT_BYTES,
                             LEAD_CLASS, LEAD_GROUP);
        end
        frame.gap = 4;
        send(frame);
        first = b;
      end
    end
  end
  crowd_fill_end(what);
  pause_hold_only();
  wait_leads_out();
  cycles(100);
endtask

// Six 100 Gb/s ports each hold one stored frame of four cells in paused
// class 6. Cells 0 and 1 of the six frames lie outside bank 2, each in a bank
// of its own, and cell 2 of every frame lies in bank 2. Ingress 0 writes
// them alone at a quarter of its line rate, with a padding frame to port 0
// after each, which lifts the banks of the frame before to the level of the
// rest. Errored two-cell frames keep the walker busy, and the class is
// released on every crowd port in one cycle. Port 0 holds the padding frames
// until the crowd has left. EGR_CFG keeps its reset value. No stored frame
// may underrun.
task automatic test_start_crowd_4();
  localparam int unsigned ROUNDS = 4;
  watchdog_limit = 1000000;
  drain_limit    = 150000;
  if (CFG.banks < 16 || P < STARTS_FRAMES + 1) begin
    fail($sformatf("start_crowd_4 needs 16 banks and %0d ports, the build has %0d and %0d",
                   STARTS_FRAMES + 1, CFG.banks, P));
  end
  clear_stats();
  walker_watch_start();
  start_crowd_fill("start_crowd_4 fill");

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    int unsigned     placed;
    longint unsigned first_start;
    longint unsigned last_start;
    what = $sformatf("start_crowd_4 round %0d", round);
    mark_round(frames_before, queued);

    // Crowd frames and padding, paused
    set_pause_all('1);
    crowd_write_begin();
    src_rate_milli[0] = RATE_100G_MILLI / 4;
    starts_write_begin();
    for (int j = 0; j < STARTS_FRAMES; j++) begin
      send(make_frame(0, crowd_port(j), 3 * CELL_BYTES + 1 + $urandom % CELL_BYTES, LEAD_CLASS,
                      $urandom % LEAD_GROUP));
      queued[crowd_port(j)]++;
      if (j + 1 < STARTS_FRAMES) begin
        send(make_frame(0, 0, CELL_BYTES * 2 * (j + 1) - $urandom % BEAT_BYTES, LEAD_CLASS,
                        LEAD_GROUP));
        queued[0]++;
      end
    end
    crowd_write_end(what);
    starts_write = 1'b0;

    // Probe of the placement
`ifndef DTM_TB_GATE
    placed = 0;
    for (int j = 0; j < STARTS_FRAMES; j++) begin
      bit apart;
      apart = 1'b1;
      for (int i = 0; i < j; i++) begin
        if (starts_bank[2 * i][0] == starts_bank[2 * j][0] ||
            starts_bank[2 * i][1] == starts_bank[2 * j][1]) begin
          apart = 1'b0;
        end
      end
      $display("INFO %s: frame for port %0d has cells in banks %0d %0d %0d %0d", what,
               crowd_port(j), starts_bank[2 * j][0], starts_bank[2 * j][1],
               starts_bank[2 * j][2], starts_bank[2 * j][3]);
      if (starts_cells[2 * j] == 4 && apart && starts_bank[2 * j][2] == STARTS_BANK &&
          starts_bank[2 * j][0] != STARTS_BANK && starts_bank[2 * j][1] != STARTS_BANK) begin
        placed++;
      end
    end
    $display("RESULT %s: %0d of %0d frames with cell 2 in bank %0d and cells 0 and 1 apart",
             what, placed, STARTS_FRAMES, STARTS_BANK);
    if (starts_packet != 2 * STARTS_FRAMES - 2 || placed != STARTS_FRAMES) begin
      fail($sformatf("%s: %0d of %0d frames placed as intended in %0d packets, so bank %0d is not crowded",
                     what, placed, STARTS_FRAMES, starts_packet + 1, STARTS_BANK));
    end
`endif

    // Chains ahead of the release, so a walker read already waits
    crowd_count_begin();
    send_chain_load(12, 8);
    cycles(20);
    for (int p = 0; p < MAX_PORTS; p++) starts_first_beat[p] = 0;
    starts_beat_watch = 1'b1;
    for (int p = 0; p < P; p++) begin
      request_pause(p, (p == 0) ? HOLD_CLASSES | (CLASSES'(1) << LEAD_CLASS) : HOLD_CLASSES);
    end
    cycles(8);
    for (int j = 0; j < STARTS_FRAMES; j++) begin
      wait_port_idle(crowd_port(j), 100000, CLASSES'(1) << LEAD_CLASS);
    end
    starts_beat_watch = 1'b0;
    request_pause(0, HOLD_CLASSES);
    wait_sources();
    wait_leads_out();
    crowd_count_end(what);

    first_start = 0;
    last_start  = 0;
    for (int j = 0; j < STARTS_FRAMES; j++) begin
      longint unsigned start;
      start = starts_first_beat[crowd_port(j)];
      if (first_start == 0 || start < first_start) first_start = start;
      if (start > last_start) last_start = start;
    end
    $display("RESULT %s: first beats of the six frames within %0d cycles", what,
             last_start - first_start);
    check_round_frames(what, frames_before, queued);
    check_walker_run(what, 1'b0);
    cycles(WALKER_WINDOW);
  end

  set_pause_all('0);
  drain();
  walker_watch = 1'b0;
  restore_defaults();
  finish_pass();
endtask

// =============================================================================
// Frames of three cells back to back beside long frames
// =============================================================================

localparam int unsigned THREE_PORT       = 0;
localparam int unsigned THREE_MIN_FRAMES = 6;
localparam int unsigned THREE_MAX_FRAMES = 20;
localparam int unsigned THREE_MAX_LEN    = 3 * CELL_BYTES;

typedef struct {
  int unsigned dst[MAX_PORTS];
  int unsigned count;
  int unsigned short_len[THREE_MAX_FRAMES];
  int unsigned long_len;
} three_round_t;

// The sender to port 0 sends count frames of 257 to 384 bytes, and every
// other sender one long frame of the same wire time, so the rounds stay in
// step and every egress port is offered exactly its line rate.
function automatic three_round_t make_three_round();
  three_round_t round;
  int unsigned  order[$];
  int unsigned  wire_bytes;
  for (int p = 0; p < P; p++) order.push_back(p);
  order.shuffle();
  for (int p = 0; p < P; p++) round.dst[p] = order[p];
  round.count = THREE_MIN_FRAMES + $urandom % (THREE_MAX_FRAMES - THREE_MIN_FRAMES + 1);
  wire_bytes  = 0;
  for (int k = 0; k < int'(round.count); k++) begin
    round.short_len[k] = 2 * CELL_BYTES + 1 + $urandom % CELL_BYTES;
    wire_bytes += round.short_len[k] + WIRE_OVERHEAD;
  end
  round.long_len = wire_bytes - WIRE_OVERHEAD;
  return round;
endfunction

// Waits of the reads of port 0 in cycles in which another port took the bank
bit              three_watch = 1'b0;
longint unsigned three_reads;
longint unsigned three_waits;
longint unsigned three_plain_waits;
longint unsigned three_lost;

`ifndef DTM_TB_GATE
always @(posedge clk) begin
  if (rst_n && three_watch) begin
    for (int e = 0; e < 2; e++) begin
      int unsigned bank;
      bit          lost;
      if (!head_req_valid[THREE_PORT][e]) continue;
      if (head_req_gnt[THREE_PORT][e]) begin
        three_reads++;
        continue;
      end
      bank = head_req_addr[THREE_PORT][e] >> row_w(CFG);
      lost = 1'b0;
      for (int p = 0; p < P; p++) begin
        for (int f = 0; f < 2; f++) begin
          if (p != THREE_PORT && head_req_valid[p][f] && head_req_gnt[p][f] &&
              (head_req_addr[p][f] >> row_w(CFG)) == bank) begin
            lost = 1'b1;
          end
        end
      end
      three_waits++;
      if (!head_req_urgent[THREE_PORT][e]) three_plain_waits++;
      if (lost) three_lost++;
    end
  end
end
`endif

// Permutation rounds measured as perf_perm_mixed, on egress port 0 alone, so
// the margin is that of its longest frame
task automatic test_perf_perm_three_cells();
  three_round_t rounds    [$];
  int unsigned  next_round[MAX_PORTS];
  int unsigned  next_frame[MAX_PORTS];
  bit           ingress   [MAX_PORTS];
  bit           egress    [MAX_PORTS];
  real          figure;
  string        problem;
  watchdog_limit = PERF_WARMUP + PERF_WINDOW + 200000;
  for (int p = 0; p < MAX_PORTS; p++) begin
    next_round[p] = 0;
    next_frame[p] = 0;
    ingress[p]    = 1'b0;
    egress[p]     = (p == THREE_PORT);
  end
  start_window();
  three_reads       = 0;
  three_waits       = 0;
  three_plain_waits = 0;
  three_lost        = 0;
  while (tb_cycle < window_end) begin
    three_watch = (tb_cycle >= window_start);
    for (int p = 0; p < P; p++) begin
      while (src_queue[p].size() < 2) begin
        int unsigned k;
        int unsigned dst;
        int unsigned len;
        k = next_round[p];
        if (k >= rounds.size()) rounds.push_back(make_three_round());
        dst = rounds[k].dst[p];
        if (dst == THREE_PORT) begin
          len = rounds[k].short_len[next_frame[p]];
          next_frame[p]++;
          if (next_frame[p] == rounds[k].count) begin
            next_frame[p] = 0;
            next_round[p]++;
          end
        end else begin
          len = rounds[k].long_len;
          next_round[p]++;
        end
        send(make_frame(p, dst, len, $urandom % CLASSES, $urandom % PGS));
      end
    end
    @(posedge clk);
  end
  three_watch = 1'b0;
  for (int p = 0; p < P; p++) src_queue[p].delete();
  figure = perf_figure(ingress, egress);

  // Rate checks of perf_perm_mixed, then the probe of the shared banks
  problem = "";
  for (int p = 0; p < P; p++) begin
    if (src_stall_cycles[p] != 0 && problem == "") begin
      problem = $sformatf("ingress %0d held off for %0d cycles", p, src_stall_cycles[p]);
    end
  end
`ifndef DTM_TB_GATE
  $display("RESULT %s: %0d reads of egress %0d, %0d cycles of wait, %0d of them plain, %0d with its bank granted to another port",
           test_name, three_reads, THREE_PORT, three_waits, three_plain_waits, three_lost);
  if (three_lost == 0 && problem == "") begin
    problem = $sformatf("no read of egress %0d waited for a read of another port, so its banks are not shared",
                        THREE_PORT);
  end
`endif
  drain(150000, 3000);
  if (sb.verdicts[VERDICT_DROP] != 0 || sb.either_dropped != 0) begin
    problem = $sformatf("%0d frames dropped", sb.verdicts[VERDICT_DROP] + sb.either_dropped);
  end
  report_drops();
  if (problem != "") $display("INFO %s", problem);
  perf_verdict(figure, problem, THREE_MAX_LEN);
endtask

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_test_starts(string name, output bit found);
  found = 1'b1;
  case (name)
    "start_crowd_4":         test_start_crowd_4();
    "short_spread_crowd_4":  short_spread_crowd(4, CELL_BYTES, 1'b0, "short_spread_crowd_4");
    "ct_short_spread_crowd": short_spread_crowd(3, CELL_BYTES, 1'b1, "ct_short_spread_crowd");
    "perf_perm_three_cells": test_perf_perm_three_cells();
    default:                 run_test_ctplace(name, found);
  endcase
endtask
