// =============================================================================
// dtm_tb_tests_crowd.svh : stored placement and read crowds at one bank
// =============================================================================

// =============================================================================
// Placement probe
// =============================================================================

// Last cells of good frames that ingress 0 writes into one bank
bit              last_watch = 1'b0;
int unsigned     last_watch_bank;
longint unsigned last_in_bank;
longint unsigned last_elsewhere;

`ifndef DTM_TB_GATE
always @(posedge clk) begin
  if (rst_n && last_watch && u_dut.g_ingress[0].u_ingress.wr_gnt_valid &&
      u_dut.g_ingress[0].u_ingress.cell_data.tag.last &&
      !u_dut.g_ingress[0].u_ingress.cell_data.tag.err) begin
    if ((int'(u_dut.g_ingress[0].u_ingress.wr_gnt_cell) >> row_w(CFG)) == last_watch_bank) begin
      last_in_bank++;
    end else begin
      last_elsewhere++;
    end
  end
end
`endif

task automatic last_watch_begin(int unsigned bank);
  last_watch_bank = bank;
  last_in_bank    = 0;
  last_elsewhere  = 0;
  last_watch      = 1'b1;
endtask

// The crowd must have been placed as intended, or the round proves nothing
task automatic last_watch_end(string what);
  last_watch = 1'b0;
`ifndef DTM_TB_GATE
  $display("INFO %s: %0d of %0d last cells in bank %0d", what, last_in_bank,
           last_in_bank + last_elsewhere, last_watch_bank);
  for (int b = 0; b < CFG.banks; b++) begin
    $display("INFO %s: %0d cells in bank %0d", what, crowd_bank_cells[b], b);
  end
  if (4 * last_in_bank < 3 * (last_in_bank + last_elsewhere)) begin
    fail($sformatf("%s: only %0d of %0d last cells in bank %0d, so the bank is not crowded", what,
                   last_in_bank, last_in_bank + last_elsewhere, last_watch_bank));
  end
`endif
endtask

// =============================================================================
// Fill helpers
// =============================================================================

// Each period puts one lead frame of cells full cells in banks 0 to cells - 1 and
// one hold frame in the other banks, so the n-th cell of ingress 0 lies in
// bank n mod Banks. Once the lead class has drained, banks 0 to cells - 1 lie
// periods cells below the others and tie with each other.
task automatic empty_low_banks(int unsigned cells, int unsigned periods, string what);
  set_pause_all('1);
  crowd_fill_begin();
  for (int n = 0; n < periods; n++) begin
    frame_t lead;
    frame_t hold;
    lead     = make_frame(0, n % P, CELL_BYTES * cells - $urandom % BEAT_BYTES, LEAD_CLASS,
                          LEAD_GROUP);
    lead.gap = 4;
    send(lead);
    hold     = make_frame(0, (n + 1 + n / P) % P,
                          CELL_BYTES * (CFG.banks - cells - 1) + 1 + $urandom % CELL_BYTES,
                          $urandom % LEAD_CLASS, $urandom % LEAD_GROUP);
    hold.gap = 4;
    send(hold);
  end
  crowd_fill_end(what);
  pause_hold_only();
  wait_leads_out();
  cycles(100);
endtask

// =============================================================================
// Short stored frames crowding their last cells into one bank
// =============================================================================

// Banks 0 to cells - 1 are emptied below a paused backlog. Ingress 0 then
// writes stored frames of exactly cells cells for every port, paused, at a
// quarter of its line rate, so that the counts have caught up before even a
// short last cell asks for its bank, and a single writer into tied banks puts
// cell k of every frame in bank k. The
// packet history restarts at each first cell, so every frame is allowed the
// same banks, and the last cell of every frame lies in bank cells - 1. The
// lead class is released on every port in one cycle with the MACs at 100
// Gb/s, so every port reads that bank once per frame while its frames start
// one after the other. No stored frame may underrun.
task automatic short_stored_crowd(int unsigned cells, string name);
  localparam int unsigned ROUNDS = 4;
  int unsigned frames;
  int unsigned periods;
  watchdog_limit = 1000000;
  drain_limit    = 150000;
  frames         = 8;
  periods        = P * frames + 12;
  if (cells >= CFG.banks) fail($sformatf("%s needs more than %0d banks", name, cells));
  clear_stats();
  walker_watch_start();
  empty_low_banks(cells, periods, {name, " fill"});

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    what = $sformatf("%s round %0d", name, round);
    mark_round(frames_before, queued);

    // Frames of exactly cells cells, the last cell short, paused
    set_pause_all('1);
    crowd_write_begin();
    src_rate_milli[0] = RATE_100G_MILLI / 4;
    last_watch_begin(cells - 1);
    for (int n = 0; n < frames; n++) begin
      for (int k = 0; k < P; k++) begin
        int unsigned len;
        len = CELL_BYTES * (cells - 1) + 1 + $urandom % (2 * BEAT_BYTES);
        send(make_frame(0, crowd_port(k), len, LEAD_CLASS, $urandom % LEAD_GROUP));
        queued[crowd_port(k)]++;
      end
    end
    crowd_write_end(what);
    last_watch_end(what);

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
// Copies of one stored multicast packet read in step
// =============================================================================

// Ingress 0 sends stored frames to every port of an idle block, so every
// copy enters an empty queue in the same cycle and the copies read each cell
// from its one bank at about the same time. The first phase sends jumbo
// frames, the second frames of 5 to 8 cells, one cell above the multicast
// start and more. Both follow each other at line rate, so the copies of the
// next frame start in step again. No copy may underrun.
task automatic test_mc_broadcast();
  int unsigned jumbo_frames;
  int unsigned short_frames;
  watchdog_limit = 1000000;
  drain_limit    = 150000;
  jumbo_frames   = (P > 4) ? 4 : 2;
  short_frames   = (P > 4) ? 24 : 12;
  clear_stats();
  walker_watch_start();

  for (int phase = 0; phase < 2; phase++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    int unsigned     count;
    what  = (phase == 0) ? "mc_broadcast jumbo" : "mc_broadcast short";
    count = (phase == 0) ? jumbo_frames : short_frames;
    mark_round(frames_before, queued);
    for (int n = 0; n < count; n++) begin
      int unsigned len;
      len = (phase == 0) ? MAX_FRAME : CELL_BYTES * (4 + $urandom % 4) + 1 + $urandom % CELL_BYTES;
      send(bitmap_frame(0, all_ports(), len, LEAD_CLASS, n % LEAD_GROUP));
      for (int p = 0; p < P; p++) queued[p]++;
    end
    wait_sources();
    wait_leads_out();
    check_round_frames(what, frames_before, queued);
    check_walker_run(what, 1'b0);
    cycles(WALKER_WINDOW);
  end

  drain();
  walker_watch = 1'b0;
  finish_pass();
endtask

// =============================================================================
// Stored writers at one beat per cycle into an emptied bank
// =============================================================================

// Bank 0 is emptied far below a paused backlog, so it stays the least
// occupied bank while every ingress writes long stored frames at one beat
// per cycle. Every ranked request then meets bank 0 at some rank, and each
// cell after the first whose packet already holds a cell there must go
// elsewhere. A second phase mixes stored writers, multicast writers to two
// ports and cut-through writers, all at one beat per cycle, so spread and
// ranked requests share link banks. Frames start at least 2 cycles apart, so
// s_axis_tready must stay high in every cycle (interface specification,
// Section 3.4). The frames are then released and must all arrive intact.
task automatic test_stored_beat_ready();
  int unsigned     periods;
  int unsigned     frames;
  int unsigned     len;
  logic     [15:0] senders;
  watchdog_limit = 1500000;
  drain_limit    = 200000;
  periods        = (P > 4) ? 160 : 40;
  frames         = (P > 4) ? 2 : 3;
  len            = (P > 4) ? MAX_FRAME : 16 * CELL_BYTES;
  senders        = all_ports();
  clear_stats();
  empty_bank_zero(periods, "stored_beat_ready fill");
  set_pause_all('1);

  for (int phase = 0; phase < 2; phase++) begin
    string what;
    what = (phase == 0) ? "stored_beat_ready stored" : "stored_beat_ready mixed";
    if (phase == 1) begin
      for (int p = 0; p < P; p++) begin
        if (p % 3 == 2) set_cut_through(p, 16'(1) << ((p + 1) % P));
      end
      commit();
      set_pause_all('1);
    end

    walker_watch_start();
    for (int p = 0; p < MAX_PORTS; p++) src_stall_cycles[p] = 0;
    for (int p = 0; p < MAX_PORTS; p++) first_hold_cycle[p] = 0;
    crowd_count_begin();
    for (int p = 0; p < P; p++) begin
      offer_every_cycle(p);
      for (int n = 0; n < frames; n++) begin
        frame_t frame;
        if (phase == 1 && p % 3 == 1) begin
          frame = bitmap_frame(p, (16'(1) << ((p + 1) % P)) | (16'(1) << ((p + 2) % P)),
                               (P > 4) ? 2048 : 1024, LEAD_CLASS, p % LEAD_GROUP);
        end else begin
          frame = make_frame(p, (p + 1) % P, len - $urandom % CELL_BYTES, LEAD_CLASS,
                             p % LEAD_GROUP);
        end
        frame.gap = 1;
        send(frame);
      end
    end
    wait_sources();
    walker_watch = 1'b0;
    crowd_count_end(what);
    for (int p = 0; p < P; p++) begin
      src_rate_milli[p] = SPEED_MILLI[sb.act.speed[p]] * src_load_pct[p] / 100;
    end
    check_ready_ports(what, senders);

    // Release and deliver
    walker_watch_start();
    pause_hold_only();
    wait_leads_out();
    check_walker_run(what, 1'b0);
    if (sb.verdicts[VERDICT_DROP] != 0 || sb.either_dropped != 0) begin
      fail($sformatf("%s: %0d frames dropped, so the writers did not all run", what,
                     sb.verdicts[VERDICT_DROP] + sb.either_dropped));
    end
  end

  set_pause_all('0);
  drain();
  walker_watch = 1'b0;
  restore_defaults();
  finish_pass();
endtask

// =============================================================================
// Long stored frames beside one-cell frames of the other ports
// =============================================================================

// Bank 0 is emptied below a paused backlog, and ingress 0 writes, paused, one
// long stored frame for each of the first ports and then one-cell frames for
// every other port. A one-cell frame takes bank 0, the least occupied, and so
// does every cell of a long frame that its packet history allows. The lead
// class is then released on every port in one cycle, while every ingress
// sends errored two-cell frames whose chain reads of bank 0 fall due. The
// other ports read one-cell frames back to back from bank 0, two requests
// each, and none of those reads can end a frame in an underrun, while the
// long frames keep reading bank 0 after their starts. No frame may underrun.
task automatic test_short_beside_long();
  localparam int unsigned ROUNDS = 3;
  int unsigned long_ports;
  int unsigned long_cells;
  int unsigned short_frames;
  int unsigned periods;
  watchdog_limit = 2000000;
  drain_limit    = 150000;
  long_ports     = (P > 4) ? 5 : 2;
  long_cells     = (P > 4) ? 24 : 16;
  short_frames   = (P > 4) ? 10 : 16;
  periods        = (P - long_ports) * short_frames + long_ports * long_cells + 96;
  clear_stats();
  walker_watch_start();
  empty_bank_zero(periods, "short_beside_long fill");

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    what = $sformatf("short_beside_long round %0d", round);
    mark_round(frames_before, queued);

    // Long frames first, equal in length, then the one-cell frames, paused
    set_pause_all('1);
    crowd_write_begin();
    for (int k = 0; k < long_ports; k++) begin
      send(make_frame(0, crowd_port(k), CELL_BYTES * long_cells - $urandom % BEAT_BYTES,
                      LEAD_CLASS, $urandom % LEAD_GROUP));
      queued[crowd_port(k)]++;
    end
    for (int n = 0; n < short_frames; n++) begin
      for (int k = long_ports; k < P; k++) begin
        send(make_frame(0, crowd_port(k), CELL_BYTES - $urandom % BEAT_BYTES, LEAD_CLASS,
                        $urandom % LEAD_GROUP));
        queued[crowd_port(k)]++;
      end
    end
    crowd_write_end(what);

    // Chains ahead of the release, so the walker already waits on bank 0
    crowd_count_begin();
    send_chain_load(6, 8);
    cycles(20);
    pause_hold_only();
    wait_sources();
    wait_leads_out();
    crowd_count_end({what, " release"});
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
// Cut-through crowd at the lowest low marks
// =============================================================================

// Bank 0 is emptied below a paused backlog, and every port sends cut-through
// frames at line rate to the next port at a start of 2, so that their cells
// go mostly to bank 0, with EGR_LOW written as 0, 1 and 2, the lowest values
// the register takes. At 2 a frame that holds its two start cells is above the
// mark. No ingress stalls, so no frame may end in an underrun (interface
// specification, Section 4.4).
task automatic test_ct_low_mark();
  localparam int unsigned ROUNDS = 3;
  int unsigned ct_frames;
  watchdog_limit = 800000;
  drain_limit    = 150000;
  ct_frames      = (P > 4) ? 24 : 40;
  clear_stats();
  walker_watch_start();

  for (int round = 0; round < ROUNDS; round++) begin
    string what;
    what = $sformatf("ct_low_mark EGR_LOW %0d", round);
    set_egr_cfg(2, round);
    for (int p = 0; p < P; p++) begin
      set_cut_through(p, '0);
      set_ct_start(p, 2);
    end
    commit();
    empty_bank_zero(64, {what, " fill"});

    for (int p = 0; p < P; p++) set_cut_through(p, 16'(1) << ((p + 1) % P));
    commit();
    for (int p = 0; p < MAX_PORTS; p++) src_stall_cycles[p] = 0;
    for (int p = 0; p < MAX_PORTS; p++) first_hold_cycle[p] = 0;
    walker_watch_start();
    crowd_count_begin();
    for (int n = 0; n < ct_frames; n++) begin
      for (int p = 0; p < P; p++) begin
        frame_t frame;
        frame     = make_frame(p, (p + 1) % P, 257 + $urandom % 1262, LEAD_CLASS, LEAD_GROUP);
        frame.gap = (n == 0) ? 3 * p : 0;
        send(frame);
      end
    end
    wait_sources();
    wait_leads_out();
    crowd_count_end(what);
    check_ready_ports(what, all_ports());
    set_pause_all('0);
    drain();
    check_walker_run(what, 1'b0);
  end

  set_egr_cfg(2, 3);
  walker_watch = 1'b0;
  restore_defaults();
  finish_pass();
endtask

// =============================================================================
// Complete cut-through frames read from one bank
// =============================================================================

// Bank 0 is emptied below a paused backlog. Ingress 0 then sends frames at
// line rate, cut through to every port, into paused queues. Its cells come one
// cell time apart, so the spreading rule never marks bank 0 when the next one
// asks, and nearly all of them land in bank 0. The frames are complete when
// the lead class is released on every port in one cycle, and every port reads
// its frames from bank 0 at a cut-through start. No ingress stalled, so no
// frame may end in an underrun (interface specification, Section 4.4).
task automatic test_ct_paused_crowd();
  localparam int unsigned ROUNDS = 3;
  int unsigned frames;
  int unsigned frame_cells;
  int unsigned periods;
  watchdog_limit = 1000000;
  drain_limit    = 150000;
  frames         = (P > 4) ? 1 : 2;
  frame_cells    = 8;
  periods        = P * frames * frame_cells + 24;
  clear_stats();
  walker_watch_start();
  empty_bank_zero(periods, "ct_paused_crowd fill");
  set_cut_through(0, all_ports());
  commit();

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    what = $sformatf("ct_paused_crowd round %0d", round);
    mark_round(frames_before, queued);
    for (int p = 0; p < MAX_PORTS; p++) src_stall_cycles[p] = 0;
    for (int p = 0; p < MAX_PORTS; p++) first_hold_cycle[p] = 0;

    // Cut-through frames at line rate into paused queues
    set_pause_all('1);
    crowd_count_begin();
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
    check_ready_ports(what, 16'h0001);
`ifndef DTM_TB_GATE
    if (2 * crowd_bank_cells[0] < P * frames * frame_cells) begin
      fail($sformatf("%s: only %0d cells in bank 0, so the bank is not crowded", what,
                     crowd_bank_cells[0]));
    end
`endif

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

task automatic run_test_crowd(string name, output bit found);
  found = 1'b1;
  case (name)
    "short_crowd":         short_stored_crowd(3, name);
    "mc_broadcast":        test_mc_broadcast();
    "stored_beat_ready":   test_stored_beat_ready();
    "short_beside_long":   test_short_beside_long();
    "ct_low_mark":         test_ct_low_mark();
    "ct_paused_crowd":     test_ct_paused_crowd();
    default:               run_test_place(name, found);
  endcase
endtask
