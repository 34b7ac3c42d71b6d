// =============================================================================
// dtm_tb_tests_place.svh : crowds built from the placement rule
// =============================================================================

// =============================================================================
// Placement probe
// =============================================================================

// Bank of every granted cell by its position in its packet, and the hold of
// every bank as the testbench counts it from the grants
localparam int unsigned PLACE_POSITIONS = 9;

bit              place_watch = 1'b0;
bit              place_check = 1'b0;
bit              place_fill  = 1'b0;
longint unsigned place_packets;
int unsigned     place_writer;
longint unsigned place_cells  [PLACE_POSITIONS][MAX_PORTS];
longint unsigned place_held   [MAX_PORTS];
longint unsigned place_checked;
longint unsigned place_below;
longint unsigned place_misses;
string           place_first_miss;
int unsigned     place_position[P];
int unsigned     place_history [P][$];

`ifndef DTM_TB_GATE
logic [P-1:0] place_grant;
logic [P-1:0] place_first;
int unsigned  place_bank[P];

for (genvar p = 0; p < P; p++) begin : g_place_probe
  assign place_grant[p] = u_dut.g_ingress[p].u_ingress.wr_gnt_valid;
  assign place_first[p] = !u_dut.g_ingress[p].u_ingress.wr_req.prev_valid;
  assign place_bank[p]  = int'(u_dut.g_ingress[p].u_ingress.wr_gnt_cell) >> row_w(CFG);
end

always @(posedge clk) begin
  if (rst_n) begin
    for (int p = 0; p < P; p++) begin
      int unsigned bank;
      bit          first;
      if (!place_grant[p]) continue;
      bank  = place_bank[p];
      first = place_first[p];
      if (first) begin
        place_position[p] = 0;
        place_history[p].delete();
      end else if (place_position[p] < PLACE_POSITIONS - 1) begin
        place_position[p]++;
      end

      // Least-occupied bank the cell may use, ties to the lower number
      if (place_check && p == place_writer) begin
        int unsigned best;
        best = CFG.banks;
        for (int b = 0; b < CFG.banks; b++) begin
          bit excluded;
          excluded = 1'b0;
          if (!first) foreach (place_history[p][k]) if (place_history[p][k] == b) excluded = 1'b1;
          if (excluded) continue;
          if (best == CFG.banks || place_held[b] < place_held[best]) best = b;
        end
        place_checked++;
        if (place_held[0] + 2 <= place_held[1]) place_below++;
        if (place_held[bank] != place_held[best]) begin
          if (place_misses == 0) begin
            place_first_miss = $sformatf(
                "cycle %0d, ingress %0d, cell %0d of its packet in bank %0d holding %0d, least-occupied allowed bank %0d holding %0d",
                tb_cycle, p, place_position[p], bank, place_held[bank], best, place_held[best]);
          end
          place_misses++;
        end
      end

      // The one-cell lead frames of a fill alternate with hold frames and leave
      if (place_fill && p == 0 && first) place_packets++;
      if (place_watch) place_cells[place_position[p]][bank]++;
      if (!(place_fill && p == 0 && place_packets % 2 == 1)) place_held[bank]++;
      place_history[p].push_back(bank);
      if (place_history[p].size() > stored_apart()) void'(place_history[p].pop_front());
    end
  end
end
`endif

function automatic int unsigned stored_apart();
  return (P > 4) ? 7 : CFG.banks / 2;
endfunction

task automatic place_watch_begin();
  for (int k = 0; k < PLACE_POSITIONS; k++) begin
    for (int b = 0; b < MAX_PORTS; b++) place_cells[k][b] = 0;
  end
  place_watch = 1'b1;
endtask

// Most common bank of the cells at one position and their share, which must
// reach three quarters or the round proves nothing
task automatic place_watch_end(string what, int unsigned position, output int unsigned bank);
  longint unsigned total;
  place_watch = 1'b0;
  total       = 0;
  bank        = 0;
  for (int b = 0; b < CFG.banks; b++) begin
    total += place_cells[position][b];
    if (place_cells[position][b] > place_cells[position][bank]) bank = b;
  end
`ifndef DTM_TB_GATE
  $display("RESULT %s: %0d of %0d cells at position %0d in bank %0d", what,
           place_cells[position][bank], total, position, bank);
  if (total == 0 || 4 * place_cells[position][bank] < 3 * total) begin
    fail($sformatf("%s: only %0d of %0d cells at position %0d in one bank, so no bank is crowded",
                   what, place_cells[position][bank], total, position));
  end
`endif
endtask

// =============================================================================
// Cut-through frames of every ingress in paused queues, cells in few banks
// =============================================================================

// Banks 0 to cells - 1 are emptied below a paused backlog and tie. Every
// ingress in turn sends a cut-through frame of exactly cells cells at line
// rate to a paused port, one frame at a time, so the counts have caught up
// before the next frame. Each frame is a new packet, allowed every bank, and
// its cells take the tied banks in the same order, so cell k of every frame
// of every ingress lies in one bank. The lead class is then released on
// every port in one cycle, and every port starts a complete cut-through
// frame at a start of 2 and reads its third cell from that bank. No ingress
// stalled, so no frame may end in an underrun.
task automatic test_ct_paused_spread_crowd();
  localparam int unsigned ROUNDS = 3;
  int unsigned cells;
  int unsigned frames;
  int unsigned periods;
  watchdog_limit = 1000000;
  drain_limit    = 150000;
  cells          = (P > 4) ? 8 : 3;
  frames         = (P > 4) ? 2 : 4;
  periods        = ROUNDS * P * frames + 16;
  clear_stats();
  walker_watch_start();
  empty_low_banks(cells, periods, "ct_paused_spread_crowd fill");
  for (int p = 0; p < P; p++) set_cut_through(p, all_ports());
  commit();

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    int unsigned     bank;
    what = $sformatf("ct_paused_spread_crowd round %0d", round);
    mark_round(frames_before, queued);
    for (int p = 0; p < MAX_PORTS; p++) src_stall_cycles[p] = 0;
    for (int p = 0; p < MAX_PORTS; p++) first_hold_cycle[p] = 0;

    // One frame at a time, ingress and port moving on each frame
    set_pause_all('1);
    place_watch_begin();
    for (int n = 0; n < frames; n++) begin
      for (int k = 0; k < P; k++) begin
        int unsigned src;
        int unsigned dst;
        src = (k + round) % P;
        dst = (k + n + 1) % P;
        send(make_frame(src, dst, CELL_BYTES * cells - $urandom % BEAT_BYTES, LEAD_CLASS,
                        $urandom % LEAD_GROUP));
        queued[dst]++;
        wait_sources();
        cycles(12);
      end
    end
    cycles(50);
    place_watch_end(what, 2, bank);
    check_ready_ports(what, all_ports());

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
// Short frames of one writer with their last cells in one bank
// =============================================================================

// Banks 0 to cells - 1 are emptied below a paused backlog and tie to within a
// cell. Ingress 0 writes frames of exactly cells cells for every port. Stored
// frames are written at a quarter of its line rate, so the counts catch up
// between cells. Cut-through frames are written at line rate, one cell time
// apart, so the spreading rule never marks a bank when the next cell asks.
// Each frame is a new packet, so it takes the tied banks in the order their
// counts give, and that order repeats from frame to frame. Cell k of every
// frame therefore lies in one bank, whichever the fill left k-th in the
// order. The last cell holds 1 to last_bytes bytes. The lead class is
// released on every port in one cycle. No frame may end in an underrun, and
// ingress 0 must keep its line rate for the cut-through frames.
task automatic short_spread_crowd(int unsigned cells, int unsigned last_bytes, bit ct, string name);
  localparam int unsigned ROUNDS = 3;
  int unsigned frames;
  int unsigned periods;
  watchdog_limit = 1000000;
  drain_limit    = 150000;
  frames         = (ct || P <= 4) ? 8 : 6;
  periods        = P * frames + 12;
  if (cells >= CFG.banks) fail($sformatf("%s needs more than %0d banks", name, cells));
  clear_stats();
  walker_watch_start();
  empty_low_banks(cells, periods, {name, " fill"});
  if (ct) begin
    set_cut_through(0, all_ports());
    commit();
  end

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    int unsigned     bank;
    what = $sformatf("%s round %0d", name, round);
    mark_round(frames_before, queued);
    for (int p = 0; p < MAX_PORTS; p++) begin
      src_stall_cycles[p] = 0;
      first_hold_cycle[p] = 0;
      walker_ready_low[p] = 0;
    end

    // Frames of exactly cells cells, the last cell short, paused
    set_pause_all('1);
    crowd_write_begin();
    src_rate_milli[0] = ct ? RATE_100G_MILLI : RATE_100G_MILLI / 4;
    place_watch_begin();
    for (int n = 0; n < frames; n++) begin
      for (int k = 0; k < P; k++) begin
        send(make_frame(0, crowd_port(k), (cells - 1) * CELL_BYTES + 1 + $urandom % last_bytes,
                        LEAD_CLASS, $urandom % LEAD_GROUP));
        queued[crowd_port(k)]++;
      end
    end
    crowd_write_end(what);
    for (int position = 2; position < cells; position++) begin
      place_watch_end(what, position, bank);
    end
    if (ct) check_ready_ports(what, 16'(1));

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
// Cut-through reads beside one-cell reads of one bank at the lowest low marks
// =============================================================================

// Bank 0 is emptied far below a paused backlog. Ingress 0 writes one-cell
// stored frames for the last ports into paused queues, and every one of
// them lies in bank 0 because a first cell has no excluded bank. Cut-through
// writers then send at line rate to the first ports, whose queues are open,
// and their cells take bank 0 whenever it ranks first and is allowed. The
// one-cell frames are released while the writers run, so the cut-through
// reads of bank 0 meet the reads of every one-cell port there. With EGR_LOW
// at 0 no read is urgent, at 1 and 2 few are. No ingress stalls, so no frame
// may end in an underrun.
task automatic test_ct_low_mark_crowd();
  localparam int unsigned ROUNDS = 3;
  int unsigned     writers;
  int unsigned     readers;
  int unsigned     short_frames;
  int unsigned     ct_frames;
  logic     [15:0] writer_mask;
  watchdog_limit = 1500000;
  drain_limit    = 150000;
  writers        = (P > 4) ? 8 : 2;
  readers        = (P > 4) ? 4 : 2;
  short_frames   = (P > 4) ? 24 : 20;
  ct_frames      = (P > 4) ? 8 : 16;
  writer_mask    = '0;
  for (int w = 0; w < writers; w++) writer_mask[w + 1] = 1'b1;
  clear_stats();
  walker_watch_start();
  empty_bank_zero(readers * short_frames + 160, "ct_low_mark_crowd fill");
  for (int w = 0; w < writers; w++) set_cut_through(w + 1, 16'(1) << w);
  commit();

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    longint unsigned ct_in_bank;
    int unsigned     bank;
    what = $sformatf("ct_low_mark_crowd EGR_LOW %0d", round);
    set_egr_cfg(2, round);
    commit();
    mark_round(frames_before, queued);

    // One-cell frames of the readers in bank 0, paused
    set_pause_all('1);
    crowd_write_begin();
    place_watch_begin();
    for (int n = 0; n < short_frames; n++) begin
      for (int k = 0; k < readers; k++) begin
        send(make_frame(0, P - 1 - k, 97 + $urandom % 32, LEAD_CLASS, $urandom % LEAD_GROUP));
        queued[P - 1 - k]++;
      end
    end
    crowd_write_end(what);
    place_watch_end({what, " one-cell"}, 0, bank);
    if (bank != 0) fail($sformatf("%s: the one-cell frames lie in bank %0d", what, bank));

    // Writers at line rate, the one-cell frames released among them
    for (int w = 0; w < writers; w++) request_pause(w, HOLD_CLASSES);
    for (int p = 0; p < MAX_PORTS; p++) src_stall_cycles[p] = 0;
    for (int p = 0; p < MAX_PORTS; p++) first_hold_cycle[p] = 0;
    walker_watch_start();
    place_watch_begin();
    for (int n = 0; n < ct_frames; n++) begin
      for (int w = 0; w < writers; w++) begin
        frame_t frame;
        frame     = make_frame(w + 1, w, 257 + $urandom % 1262, LEAD_CLASS, LEAD_GROUP);
        frame.gap = (n == 0) ? 3 * w : 0;
        send(frame);
        queued[w]++;
      end
    end
    cycles(120);
    pause_hold_only();
    wait_sources();
    wait_leads_out();
    place_watch = 1'b0;
    ct_in_bank  = 0;
    for (int k = 0; k < PLACE_POSITIONS; k++) ct_in_bank += place_cells[k][0];
    $display("RESULT %s: %0d cut-through cells written to bank 0 while %0d one-cell frames were read",
             what, ct_in_bank, readers * short_frames);
    if (ct_in_bank < 2 * writers) begin
      fail($sformatf("%s: only %0d cut-through cells in bank 0, so its reads are not crowded",
                     what, ct_in_bank));
    end
    check_ready_ports(what, writer_mask);
    check_round_frames(what, frames_before, queued);
    check_walker_run(what, 1'b0);
  end

  set_egr_cfg(2, 3);
  set_pause_all('0);
  drain();
  walker_watch = 1'b0;
  restore_defaults();
  finish_pass();
endtask

// =============================================================================
// Stored cells of one writer against the least-occupied bank
// =============================================================================

// Bank 0 is emptied far below a paused backlog of the others, which tie to
// within a few cells. The testbench counts the hold of every bank from the
// grants of the fill, less the one-cell lead frames once they have left.
// Ingress 0 alone then writes stored frames of 40 cells into a paused queue
// of port 1 at line rate, one cell about every 5 cycles, so the counts of the
// distributor have caught up at every request. Every cell must lie in a
// bank holding no more than the least-occupied bank it may use, the banks
// of its packet's previous S cells left out (architecture, Section 4.4).
task automatic test_least_occupied_stored();
  int unsigned frames;
  int unsigned periods;
  watchdog_limit = 1000000;
  drain_limit    = 150000;
  periods        = (P > 4) ? 320 : 80;
  frames         = (P > 4) ? 6 : 3;
  clear_stats();
  for (int b = 0; b < MAX_PORTS; b++) place_held[b] = 0;

  // Fill, counted from the grants, the lead cells taken back off
  place_packets = 0;
  place_fill    = 1'b1;
  empty_bank_zero(periods, "least_occupied_stored fill");
  place_fill    = 1'b0;
  if (place_packets != 2 * periods) begin
    fail($sformatf("least_occupied_stored: %0d fill packets counted, %0d sent", place_packets,
                   2 * periods));
  end
  for (int b = 0; b < CFG.banks; b++) begin
    $display("INFO least_occupied_stored: bank %0d holds %0d cells", b, place_held[b]);
  end

  // One writer, stored, paused
  set_pause_all('1);
  place_writer     = 0;
  place_checked    = 0;
  place_below      = 0;
  place_misses     = 0;
  place_first_miss = "";
  place_check      = 1'b1;
  for (int n = 0; n < frames; n++) begin
    send(make_frame(0, 1, 40 * CELL_BYTES - $urandom % BEAT_BYTES, LEAD_CLASS, LEAD_GROUP));
  end
  wait_sources();
  cycles(50);
  place_check = 1'b0;

  $display("RESULT least_occupied_stored: %0d cells checked, %0d with bank 0 at least 2 below bank 1, %0d outside the least-occupied allowed bank",
           place_checked, place_below, place_misses);
  if (place_checked != 40 * frames || place_below < place_checked / 2) begin
    fail($sformatf("least_occupied_stored: %0d cells checked, %0d with bank 0 below the others, so the case is not reached",
                   place_checked, place_below));
  end
  if (place_misses != 0) begin
    fail($sformatf("least_occupied_stored: %0d of %0d cells outside the least-occupied allowed bank, first at %s",
                   place_misses, place_checked, place_first_miss));
  end

  pause_hold_only();
  wait_leads_out();
  set_pause_all('0);
  drain();
  finish_pass();
endtask

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_test_place(string name, output bit found);
  found = 1'b1;
  case (name)
    "ct_paused_spread_crowd": test_ct_paused_spread_crowd();
    "short_spread_crowd":     short_spread_crowd(3, 2 * BEAT_BYTES, 1'b0, "short_spread_crowd");
    "ct_low_mark_crowd":      test_ct_low_mark_crowd();
    "least_occupied_stored":  test_least_occupied_stored();
    default:                  run_test_start(name, found);
  endcase
endtask
