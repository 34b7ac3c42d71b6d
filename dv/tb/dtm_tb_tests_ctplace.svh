// =============================================================================
// dtm_tb_tests_ctplace.svh : cut-through write gaps and placement checks
// =============================================================================

// =============================================================================
// Cut-through writes of one bank
// =============================================================================

bit              ct_write_watch = 1'b0;
longint unsigned ct_write_cycle;
longint unsigned ct_write_cells   [MAX_PORTS];
longint unsigned ct_write_last    [MAX_PORTS];
longint unsigned ct_write_before  [MAX_PORTS];
int unsigned     ct_write_run     [MAX_PORTS];
int unsigned     ct_write_longest;
longint unsigned ct_write_adjacent;
longint unsigned ct_write_excused;
longint unsigned ct_write_close;
string           ct_write_first_fault;

`ifndef DTM_TB_GATE
logic [P-1:0] ct_write_grant;

for (genvar p = 0; p < P; p++) begin : g_ct_write_probe
  assign ct_write_grant[p] = place_grant[p] && u_dut.g_ingress[p].u_ingress.wr_req.ct;
end

// The last and before-last cycles are kept one above the cycle count, so 0
// means no write yet
always @(posedge clk) begin
  if (rst_n && ct_write_watch) begin
    logic [MAX_PORTS-1:0] written;
    int unsigned          ct_count[MAX_PORTS];
    int unsigned          ct_port [MAX_PORTS];
    int unsigned          busy;
    ct_write_cycle++;
    written = '0;
    for (int b = 0; b < MAX_PORTS; b++) ct_count[b] = 0;
    for (int p = 0; p < P; p++) begin
      if (!place_grant[p]) continue;
      written[place_bank[p]] = 1'b1;
      if (ct_write_grant[p]) begin
        ct_count[place_bank[p]]++;
        ct_port[place_bank[p]] = p;
      end
    end
    busy = $countones(written);

    for (int b = 0; b < CFG.banks; b++) begin
      if (ct_count[b] == 0) continue;
      ct_write_cells[b] += ct_count[b];

      // A bank given a cut-through cell in the previous cycle takes one now
      // only when every other bank is written in this cycle
      if (ct_write_last[b] == ct_write_cycle - 1 || ct_count[b] > 1) begin
        if (busy < CFG.banks || ct_count[b] > 1) begin
          if (ct_write_adjacent == 0) begin
            ct_write_first_fault = $sformatf(
                "cycle %0d, bank %0d took a cut-through cell of ingress %0d the cycle after another, %0d of %0d banks written",
                tb_cycle, b, ct_port[b], busy, CFG.banks);
            $display("INFO ct write gap: %s", ct_write_first_fault);
          end
          ct_write_adjacent++;
        end else begin
          ct_write_excused++;
        end
      end

      // Runs of consecutive cycles, and three writes of bank 0 within 5 cycles
      if (ct_write_last[b] == ct_write_cycle - 1) ct_write_run[b]++;
      else ct_write_run[b] = 1;
      if (ct_write_run[b] > ct_write_longest) ct_write_longest = ct_write_run[b];
      if (b == 0 && ct_write_before[b] != 0 && ct_write_before[b] + 4 >= ct_write_cycle) begin
        ct_write_close++;
      end
      ct_write_before[b] = ct_write_last[b];
      ct_write_last[b]   = ct_write_cycle;
    end
  end
end
`endif

task automatic ct_write_begin();
  for (int b = 0; b < MAX_PORTS; b++) begin
    ct_write_cells[b]  = 0;
    ct_write_last[b]   = 0;
    ct_write_before[b] = 0;
    ct_write_run[b]    = 0;
  end
  ct_write_cycle       = 1;
  ct_write_longest     = 0;
  ct_write_adjacent    = 0;
  ct_write_excused     = 0;
  ct_write_close       = 0;
  ct_write_first_fault = "";
  ct_write_watch       = 1'b1;
endtask

task automatic ct_write_end(string what);
  longint unsigned total;
  ct_write_watch = 1'b0;
`ifndef DTM_TB_GATE
  total = 0;
  for (int b = 0; b < CFG.banks; b++) total += ct_write_cells[b];
  $display("RESULT %s: %0d cut-through cells, %0d in bank 0, %0d bank-0 writes with two more within 5 cycles, %0d writes the cycle after another of the bank (%0d with every bank written), longest run %0d cycles",
           what, total, ct_write_cells[0], ct_write_close, ct_write_adjacent, ct_write_excused,
           ct_write_longest);
  if (ct_write_close == 0) begin
    fail($sformatf("%s: bank 0 never took three cut-through cells within 5 cycles (%0d of %0d cells), so it is not crowded",
                   what, ct_write_cells[0], total));
  end
  if (ct_write_adjacent != 0) begin
    fail($sformatf("%s: %0d cut-through cells written to a bank the cycle after another while other banks were open, first at %s",
                   what, ct_write_adjacent, ct_write_first_fault));
  end
`endif
endtask

// =============================================================================
// Cut-through writers at line rate beside an emptied bank
// =============================================================================

// Bank 0 is emptied below a paused backlog, and every ingress sends
// cut-through frames of 513 to 768 bytes at line rate to the next port, so
// cell 4 is a full cell in some frames and a short last cell in others.
// Withheld cells and the fill keep asking for bank 0 beside the ranked
// writes. The cut-through cells of one bank must never be written in
// consecutive cycles while another bank is open (architecture, Section
// 4.9.1), no ingress may be held off, and no frame may end in an underrun.
task automatic test_ct_reserve_crowd();
  localparam int unsigned ROUNDS = 2;
  int unsigned ct_frames;
  int unsigned periods;
  watchdog_limit = 1000000;
  drain_limit    = 150000;
  ct_frames      = (P > 4) ? 32 : 48;
  periods        = (P > 4) ? 96 : 48;
  clear_stats();
  walker_watch_start();

  for (int round = 0; round < ROUNDS; round++) begin
    string what;
    what = $sformatf("ct_reserve_crowd round %0d", round);
    for (int p = 0; p < P; p++) set_cut_through(p, '0);
    commit();
    empty_bank_zero(periods, {what, " fill"});

    // Line-rate cut-through writers, starts staggered once
    for (int p = 0; p < P; p++) set_cut_through(p, 16'(1) << ((p + 1) % P));
    commit();
    for (int p = 0; p < MAX_PORTS; p++) src_stall_cycles[p] = 0;
    for (int p = 0; p < MAX_PORTS; p++) first_hold_cycle[p] = 0;
    walker_watch_start();
    crowd_count_begin();
    ct_write_begin();
    for (int n = 0; n < ct_frames; n++) begin
      for (int p = 0; p < P; p++) begin
        frame_t frame;
        frame     = make_frame(p, (p + 1) % P, 513 + $urandom % 256, LEAD_CLASS, LEAD_GROUP);
        frame.gap = (n == 0) ? 3 * p : 0;
        send(frame);
      end
    end
    wait_sources();
    wait_leads_out();
    crowd_count_end(what);
    ct_write_end(what);
    check_ready_ports(what, all_ports());

    set_pause_all('0);
    drain();
    check_walker_run(what, 1'b0);
    cycles(WALKER_WINDOW);
  end

  walker_watch = 1'b0;
  restore_defaults();
  finish_pass();
endtask

// =============================================================================
// Placement of two stored writers against the least-occupied bank
// =============================================================================

// Hold of every bank counted from the grants, with the lead cells of the
// fill taken off once they have left
bit              level_watch = 1'b0;
bit              level_check = 1'b0;
longint unsigned level_held  [MAX_PORTS];
longint unsigned level_past  [2][MAX_PORTS];
int unsigned     level_writer[2];
int unsigned     level_history[2][$];
bit              level_asked  [2];
bit              level_pending[2][2];
bit              level_offered[2][2];
longint unsigned level_checked;
longint unsigned level_least;
longint unsigned level_ranked;
longint unsigned level_departed;
longint unsigned level_misses;
longint unsigned level_elsewhere;
longint unsigned level_both_waiting;
string           level_first_miss;

`ifndef DTM_TB_GATE
logic [P-1:0] level_request;

for (genvar p = 0; p < P; p++) begin : g_level_probe
  assign level_request[p] = u_dut.g_ingress[p].u_ingress.wr_req_valid;
end

// Lowest hold over the allowed banks, one bank left out when skip is below
// Banks
function automatic longint unsigned level_lowest(longint unsigned held[MAX_PORTS],
                                                 logic [MAX_PORTS-1:0] allowed,
                                                 int unsigned skip);
  longint unsigned lowest;
  lowest = '1;
  for (int b = 0; b < CFG.banks; b++) begin
    if (allowed[b] && b != skip && held[b] < lowest) lowest = held[b];
  end
  return lowest;
endfunction

function automatic int unsigned level_least_bank(longint unsigned held[MAX_PORTS]);
  int unsigned best;
  best = 0;
  for (int b = 1; b < CFG.banks; b++) if (held[b] < held[best]) best = b;
  return best;
endfunction

// Grants show at the ingress one cycle after the distributor's decision, so a
// cell granted at g was decided at g - 1 and waited when it was still
// pending at g - 2. The distributor ranks from counts up to two cycles old,
// so a cell passes if its bank is lowest by any of the last three counts. A
// ranked cell may also sit one rank down when the other writer asked in its
// decision cycle, because a request ahead in port order keeps the bank at
// its rank, or when the other writer's reservation took that bank out of the
// match. A cell that waited may take its own offer when the other writer,
// with a cell after the first, was at the offers in its reservation cycle.
always @(posedge clk) begin
  if (rst_n && level_watch) begin
    bit          granted[2];
    int unsigned bank   [2];
    for (int w = 0; w < 2; w++) begin
      granted[w] = place_grant[level_writer[w]];
      bank[w]    = place_bank[level_writer[w]];
    end

    if (level_check) begin
      if (level_pending[0][0] && level_pending[0][1] && level_pending[1][0] && level_pending[1][1]) begin
        level_both_waiting++;
      end
      for (int w = 0; w < 2; w++) begin
        int unsigned          p;
        int unsigned          other;
        logic [MAX_PORTS-1:0] allowed;
        bit                   least;
        bit                   ranked;
        bit                   waited;
        if (!granted[w]) continue;
        p       = level_writer[w];
        other   = 1 - w;
        allowed = '0;
        for (int b = 0; b < CFG.banks; b++) allowed[b] = 1'b1;
        if (!place_first[p]) foreach (level_history[w][k]) allowed[level_history[w][k]] = 1'b0;
        waited = level_pending[w][1];

        least  = 1'b0;
        ranked = 1'b0;
        for (int s = 0; s < 3; s++) begin
          longint unsigned held[MAX_PORTS];
          for (int b = 0; b < MAX_PORTS; b++) held[b] = (s == 0) ? level_held[b] : level_past[s - 1][b];
          if (held[bank[w]] <= level_lowest(held, allowed, CFG.banks)) least = 1'b1;
          if ((!waited || place_first[p]) && level_asked[other] &&
              held[bank[w]] <= level_lowest(held, allowed, level_least_bank(held))) begin
            ranked = 1'b1;
          end
          if ((!waited || place_first[p]) && granted[other] &&
              held[bank[w]] <= level_lowest(held, allowed, bank[other])) begin
            ranked = 1'b1;
          end
        end

        level_checked++;
        if (level_held[bank[w]] > level_lowest(level_held, allowed, CFG.banks)) level_elsewhere++;
        if (least) begin
          level_least++;
        end else if (ranked) begin
          level_ranked++;
        end else if (waited && level_offered[other][1]) begin
          level_departed++;
        end else begin
          string miss;
          miss = $sformatf("cycle %0d, ingress %0d, %s cell in bank %0d holding %0d, lowest allowed hold %0d, %s",
                           tb_cycle, p, place_first[p] ? "first" : "later", bank[w],
                           level_held[bank[w]], level_lowest(level_held, allowed, CFG.banks),
                           waited ? "waited with no other request at an offer" :
                                    "granted at its first decision");
          if (level_misses == 0) level_first_miss = miss;
          if (level_misses < 8) $display("INFO least_occupied_two: unexplained %s", miss);
          level_misses++;
        end
      end
    end

    // Counts and packet history after the checks of the cycle
    for (int b = 0; b < MAX_PORTS; b++) begin
      level_past[1][b] = level_past[0][b];
      level_past[0][b] = level_held[b];
    end
    for (int p = 0; p < P; p++) if (place_grant[p]) level_held[place_bank[p]]++;
    for (int w = 0; w < 2; w++) begin
      if (granted[w]) begin
        if (place_first[level_writer[w]]) level_history[w].delete();
        level_history[w].push_back(bank[w]);
        if (level_history[w].size() > stored_apart()) void'(level_history[w].pop_front());
      end
      level_pending[w][1] = level_pending[w][0];
      level_pending[w][0] = level_request[level_writer[w]] && !granted[w];
      level_offered[w][1] = level_offered[w][0];
      level_offered[w][0] = level_request[level_writer[w]] && !place_first[level_writer[w]];
      level_asked[w]      = level_request[level_writer[w]];
    end
  end
end
`endif

// Each period writes one cell into every bank in bank order, with the banks
// from low_bank to low_bank + low_count - 1 taken by a lead frame and the
// others by hold frames. Counted over tied banks, ingress 0 then keeps
// placing its n-th cell in bank n mod Banks.
task automatic fill_levels(int unsigned periods, int unsigned low_bank, int unsigned low_count,
                           inout int unsigned frames);
  for (int n = 0; n < periods; n++) begin
    int unsigned spans[3];
    spans = '{low_bank, low_count, CFG.banks - low_bank - low_count};
    if (low_count == 0) spans = '{CFG.banks, 0, 0};
    for (int part = 0; part < 3; part++) begin
      frame_t frame;
      if (spans[part] == 0) continue;
      if (part == 1) begin
        frame = make_frame(0, frames % P, CELL_BYTES * (spans[part] - 1) + 1 + $urandom % CELL_BYTES,
                           LEAD_CLASS, LEAD_GROUP);
      end else begin
        frame = make_frame(0, (frames + 1 + frames / P) % P,
                           CELL_BYTES * (spans[part] - 1) + 1 + $urandom % CELL_BYTES,
                           $urandom % LEAD_CLASS, $urandom % LEAD_GROUP);
      end
      frame.gap = 4;
      send(frame);
      frames++;
    end
  end
endtask

// Banks 9 and 10 (1 and 2 in the reduced build) are left low below a paused
// backlog of the others, bank 9 lowest. Ingresses 0 and 1 then each write
// stored 40-cell frames at one beat per cycle into a paused queue, first
// beats in one cycle, so their cells after the first are withheld in the
// same cycles with those two banks excluded by turns. Every cell must lie in
// the least-occupied bank it may use (architecture, Section 4.4), a ranked
// cell in the one left by a request ahead of it, or, when it waited beside
// the other writer, in its own offer, the departure stated there.
task automatic test_least_occupied_two();
  localparam int unsigned FRAME_CELLS = 40;
  int unsigned     low_bank;
  int unsigned     base_periods;
  int unsigned     low_periods;
  int unsigned     pair_periods;
  int unsigned     frames;
  int unsigned     fill_frames;
  longint unsigned expected[MAX_PORTS];
  watchdog_limit = 1500000;
  drain_limit    = 150000;
  low_bank       = 9 % CFG.banks;
  base_periods   = (P > 4) ? 10 : 2;
  low_periods    = (P > 4) ? 40 : 10;
  pair_periods   = (P > 4) ? 140 : 36;
  frames         = 3;
  clear_stats();
  level_writer[0] = 0;
  level_writer[1] = 1;
  for (int b = 0; b < MAX_PORTS; b++) level_held[b] = 0;
  for (int b = 0; b < MAX_PORTS; b++) begin
    level_past[0][b] = 0;
    level_past[1][b] = 0;
  end
  level_pending = '{default: 1'b0};
  level_offered = '{default: 1'b0};
  level_asked   = '{default: 1'b0};
  level_history[0].delete();
  level_history[1].delete();
  level_check   = 1'b0;
  level_watch   = 1'b1;

  // Levels, every lead held until the end so that the banks stay tied
  set_pause_all('1);
  crowd_fill_begin();
  fill_frames = 0;
  fill_levels(base_periods, low_bank, 0, fill_frames);
  fill_levels(low_periods, low_bank, 1, fill_frames);
  fill_levels(pair_periods, low_bank, 2, fill_frames);
  crowd_fill_end("least_occupied_two fill");
  pause_hold_only();
  wait_leads_out();
  cycles(100);

  // The levels must be those of the case
`ifndef DTM_TB_GATE
  if (crowd_fill_misses != 0) begin
    fail($sformatf("least_occupied_two: %0d of %0d fill cells outside bank n mod %0d, so the levels are unknown",
                   crowd_fill_misses, crowd_fill_cells, CFG.banks));
  end
  for (int b = 0; b < CFG.banks; b++) expected[b] = base_periods + low_periods + pair_periods;
  expected[low_bank]     = base_periods;
  expected[low_bank + 1] = base_periods + low_periods;
  level_held[low_bank]     -= low_periods + pair_periods;
  level_held[low_bank + 1] -= pair_periods;
  for (int b = 0; b < CFG.banks; b++) begin
    $display("INFO least_occupied_two: bank %0d holds %0d cells", b, level_held[b]);
    if (level_held[b] != expected[b]) begin
      fail($sformatf("least_occupied_two: bank %0d holds %0d cells, %0d expected, so the case is not reached",
                     b, level_held[b], expected[b]));
    end
  end
  for (int b = 0; b < MAX_PORTS; b++) begin
    level_past[0][b] = level_held[b];
    level_past[1][b] = level_held[b];
  end
`endif

  // Two writers at one beat per cycle, paused
  set_pause_all('1);
  level_checked      = 0;
  level_least        = 0;
  level_ranked       = 0;
  level_departed     = 0;
  level_misses       = 0;
  level_elsewhere    = 0;
  level_both_waiting = 0;
  level_first_miss   = "";
  level_check        = 1'b1;
  for (int w = 0; w < 2; w++) offer_every_cycle(w);
  for (int n = 0; n < frames; n++) begin
    for (int w = 0; w < 2; w++) begin
      frame_t frame;
      frame     = make_frame(w, 2 + w, FRAME_CELLS * CELL_BYTES - $urandom % BEAT_BYTES,
                             LEAD_CLASS, LEAD_GROUP);
      frame.gap = 1;
      send(frame);
    end
  end
  wait_sources();
  cycles(50);
  level_check = 1'b0;
  level_watch = 1'b0;
  for (int w = 0; w < 2; w++) begin
    src_rate_milli[w] = SPEED_MILLI[sb.act.speed[w]] * src_load_pct[w] / 100;
  end

`ifndef DTM_TB_GATE
  $display("RESULT least_occupied_two: %0d cells checked, %0d outside the least-occupied allowed bank, %0d in it by a count up to two cycles old, %0d one rank down beside the other writer, %0d waited beside the other writer at the offers and placed elsewhere, %0d unexplained, %0d cycles with both writers waiting",
           level_checked, level_elsewhere, level_least, level_ranked, level_departed,
           level_misses, level_both_waiting);
  if (level_checked != 2 * FRAME_CELLS * frames || level_both_waiting == 0) begin
    fail($sformatf("least_occupied_two: %0d cells checked, %0d cycles with both writers waiting, so the case is not reached",
                   level_checked, level_both_waiting));
  end
  if (level_misses != 0) begin
    fail($sformatf("least_occupied_two: %0d of %0d cells outside the least-occupied allowed bank with no stated departure, first at %s",
                   level_misses, level_checked, level_first_miss));
  end
`endif

  pause_hold_only();
  wait_leads_out();
  set_pause_all('0);
  drain();
  restore_defaults();
  finish_pass();
endtask

// =============================================================================
// Complete cut-through frames with cell k of every frame in bank k
// =============================================================================

// The stimulus of ct_paused_crowd, with the low banks emptied equally rather
// than bank 0 alone. The cells of a packet are kept apart, so bank 0 can hold
// only one cell of each 8-cell frame. Over tied banks ingress 0 writing alone
// places cell k of every frame in bank k instead, and every port released in
// one cycle reads cell k of its frame from one bank at about the same time.
// The reduced build has four banks and starts tied, so cell k lies in bank k
// mod 4 without a fill. No ingress stalled, so no frame may end in an
// underrun.
task automatic test_ct_paused_crowd_fill();
  localparam int unsigned ROUNDS = 3;
  int unsigned frames;
  int unsigned frame_cells;
  int unsigned periods;
  watchdog_limit = 1000000;
  drain_limit    = 150000;
  frames         = (P > 4) ? 1 : 2;
  frame_cells    = 8;
  periods        = P * frames + 24;
  clear_stats();
  walker_watch_start();
  if (frame_cells < CFG.banks) empty_low_banks(frame_cells, periods, "ct_paused_crowd_fill fill");
  set_cut_through(0, all_ports());
  commit();

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    int unsigned     bank;
    what = $sformatf("ct_paused_crowd_fill round %0d", round);
    mark_round(frames_before, queued);
    for (int p = 0; p < MAX_PORTS; p++) src_stall_cycles[p] = 0;
    for (int p = 0; p < MAX_PORTS; p++) first_hold_cycle[p] = 0;

    // Cut-through frames at line rate into paused queues
    set_pause_all('1);
    crowd_count_begin();
    place_watch_begin();
    for (int n = 0; n < frames; n++) begin
      for (int k = 0; k < P; k++) begin
        send(make_frame(0, crowd_port(k), CELL_BYTES * frame_cells - $urandom % BEAT_BYTES,
                        LEAD_CLASS, $urandom % LEAD_GROUP));
        queued[crowd_port(k)]++;
      end
    end
    wait_sources();
    cycles(50);
    crowd_count_end(what);
    for (int k = 0; k < frame_cells; k++) begin
      place_watch_end($sformatf("%s cell %0d", what, k), k, bank);
      if (bank != k % CFG.banks) begin
        fail($sformatf("%s: cell %0d of the frames lies mostly in bank %0d", what, k, bank));
      end
    end
    check_ready_ports(what, 16'h0001);

    // Every port released in one cycle
    pause_hold_only();
    wait_leads_out();
    check_round_frames(what, frames_before, queued);
    check_walker_run(what, 1'b0);
  end

  set_pause_all('0);
  drain();
  walker_watch = 1'b0;
  restore_defaults();
  finish_pass();
endtask

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_test_ctplace(string name, output bit found);
  found = 1'b1;
  case (name)
    "ct_reserve_crowd":     test_ct_reserve_crowd();
    "least_occupied_two":   test_least_occupied_two();
    "ct_paused_crowd_fill": test_ct_paused_crowd_fill();
    default:                found = 1'b0;
  endcase
endtask
