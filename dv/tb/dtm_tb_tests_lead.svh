// =============================================================================
// dtm_tb_tests_lead.svh : read lead and free paths at one bank
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================

// Egress ports of a crowd, skipping port 0 first
function automatic int unsigned crowd_port(int unsigned index);
  return (index + 1) % P;
endfunction

function automatic int unsigned min_ports(int unsigned wanted);
  return (wanted < P) ? wanted : P;
endfunction

task automatic mark_round(output longint unsigned frames_before[MAX_PORTS],
                          output int unsigned queued[MAX_PORTS]);
  for (int p = 0; p < MAX_PORTS; p++) begin
    frames_before[p] = mac_frames[p];
    queued[p]        = 0;
  end
endtask

// s_axis_tready of the ports in mask, which send no frame of two cells or
// more that could be discarded
task automatic check_ready_ports(string what, logic [15:0] mask);
  for (int p = 0; p < P; p++) begin
    if (!mask[p]) continue;
    if (walker_ready_low[p] != 0) begin
      fail($sformatf("%s: s_axis_tready[%0d] low for %0d cycles from cycle %0d", what, p,
                     walker_ready_low[p], walker_first_low[p]));
    end
    if (src_stall_cycles[p] != 0) begin
      fail($sformatf("%s: ingress %0d held a beat off for %0d cycles from cycle %0d", what, p,
                     src_stall_cycles[p], first_hold_cycle[p]));
    end
  end
endtask

// =============================================================================
// Mixed speeds starting in one bank
// =============================================================================

// One 100 Gb/s port and up to six 10 Gb/s ports hold stored frames of three
// cells or more, all written into bank 0, and start them in one cycle at the
// reset EGR_START. The 10 Gb/s ports need their third cells about 100 cycles
// after their starts, so the 100 Gb/s read must be served first. Its second
// frame follows at once, so its engine reads the next packet while the last
// cell of the first is still owed.
task automatic test_mixed_speed_start();
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned FAST_PORT = 1;
  localparam int unsigned SLOW_CODE = 3;
  int unsigned slow_ports;
  int unsigned periods;
  watchdog_limit = 800000;
  drain_limit    = 150000;
  slow_ports     = (P - 2 < 6) ? P - 2 : 6;
  periods        = 10 + slow_ports * 12;
  clear_stats();
  walker_watch_start();
  empty_bank_zero(periods, "mixed_speed_start fill");

  for (int k = 0; k < slow_ports; k++) set_speed(FAST_PORT + 1 + k, SLOW_CODE);
  commit();

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    what = $sformatf("mixed_speed_start round %0d", round);
    mark_round(frames_before, queued);

    // Stored frames in bank 0, paused
    set_pause_all('1);
    crowd_write_begin();
    for (int slot = 0; slot <= slow_ports; slot++) begin
      int unsigned port;
      int unsigned len;
      port = (round % 2 == 0) ? FAST_PORT + slot : FAST_PORT + slow_ports - slot;
      if (port == FAST_PORT) begin
        len = 2 * CELL_BYTES + 1 + $urandom % CELL_BYTES;
        send(make_frame(0, port, len, LEAD_CLASS, $urandom % LEAD_GROUP));
        len = 2 * CELL_BYTES + 1 + $urandom % (3 * CELL_BYTES);
        send(make_frame(0, port, len, LEAD_CLASS, $urandom % LEAD_GROUP));
      end else begin
        for (int n = 0; n < 2; n++) begin
          len = 2 * CELL_BYTES + 1 + $urandom % (4 * CELL_BYTES);
          send(make_frame(0, port, len, LEAD_CLASS, $urandom % LEAD_GROUP));
        end
      end
      queued[port] = 2;
    end
    crowd_write_end(what);

    // Every port released in one cycle
    pause_hold_only();
    wait_leads_out();
    check_round_frames(what, frames_before, queued);
    check_walker_run(what, 1'b0);
  end

  restore_defaults();
  set_pause_all('0);
  drain();
  walker_watch = 1'b0;
  finish_pass();
endtask

// =============================================================================
// Stored starts beside a due walker read
// =============================================================================

// Up to five 100 Gb/s ports hold stored frames of three cells in bank 0,
// equal in length across the ports at each position, so the ports start
// every frame in step. While they drain, every ingress sends errored
// two-cell frames whose first cells take bank 0 first, so the walker keeps a
// chain read of bank 0 waiting behind the urgent reads until it falls due.
// s_axis_tready may fall for the chains (interface specification, Section
// 3.4), so only underruns and delivery are checked.
task automatic test_start_walker();
  localparam int unsigned ROUNDS = 4;
  int unsigned ports;
  int unsigned frames;
  int unsigned periods;
  watchdog_limit = 1000000;
  drain_limit    = 150000;
  ports          = min_ports(5);
  frames         = (P > 4) ? 12 : 8;
  periods        = ports * frames * 3 + 24;
  clear_stats();
  walker_watch_start();
  empty_bank_zero(periods, "start_walker fill");

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    what = $sformatf("start_walker round %0d", round);
    mark_round(frames_before, queued);

    // Three-cell frames in bank 0, paused
    set_pause_all('1);
    crowd_write_begin();
    for (int n = 0; n < frames; n++) begin
      int unsigned len;
      len = 2 * CELL_BYTES + 1 + $urandom % CELL_BYTES;
      for (int k = 0; k < ports; k++) begin
        send(make_frame(0, crowd_port(k), len, LEAD_CLASS, $urandom % LEAD_GROUP));
        queued[crowd_port(k)]++;
      end
    end
    crowd_write_end(what);

    // Chains ahead of the release, so the walker already waits on bank 0
    crowd_count_begin();
    send_chain_load(frames * 3 / 2 + 8, 8);
    cycles(20);
    pause_hold_only();
    wait_sources();
    wait_leads_out();
    crowd_count_end(what);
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
// Releases starved by reads and discards
// =============================================================================

// Up to five 100 Gb/s ports hold one-cell copy pairs among themselves and
// unicast backlogs behind them, all in bank 0. The pairs are read first and
// many complete at once, so their releases of bank 0 are still owed while
// the backlogs drain. Bank 0 then has a read in nearly every cycle, and
// every ingress but the chain senders
// sends errored one-beat frames every second cycle whose cells take bank 0
// first, so a discard of bank 0 also comes in nearly every cycle. The chain
// senders add walker reads of bank 0. The releases of the copy pairs must
// still be freed, every frame delivered and s_axis_tready kept high on the
// one-beat senders.
task automatic test_release_starve();
  localparam int unsigned ROUNDS = 3;
  int unsigned     ports;
  int unsigned     backlog_frames;
  int unsigned     pairs;
  int unsigned     periods;
  logic     [15:0] one_beat_ports;
  logic     [31:0] free_cells;
  watchdog_limit = 1000000;
  drain_limit    = 150000;
  ports          = min_ports(5);
  backlog_frames = (P > 4) ? 12 : 6;
  pairs          = (P > 4) ? 64 : 24;
  periods        = ports * backlog_frames * 3 + pairs + 16;
  one_beat_ports = (P > 4) ? all_ports() >> 2 : all_ports() >> 1;
  clear_stats();
  walker_watch_start();
  chain_watch_start();
  set_slice_desc_limit(320);
  set_port_desc_limit(160);
  commit();
  empty_bank_zero(periods, "release_starve fill");

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    longint unsigned release_cycle;
    what = $sformatf("release_starve round %0d", round);
    mark_round(frames_before, queued);

    // Copy pairs ahead of the backlogs, all in bank 0, paused
    set_pause_all('1);
    crowd_write_begin();
    for (int n = 0; n < pairs; n++) begin
      frame_t      pair;
      int unsigned first;
      int unsigned second;
      first    = crowd_port(n % ports);
      second   = crowd_port((n + 1) % ports);
      pair     = bitmap_frame(0, (16'(1) << first) | (16'(1) << second), 1 + $urandom % 26,
                              LEAD_CLASS, $urandom % (LEAD_GROUP + 1));
      pair.gap = 4;
      send(pair);
      queued[first]++;
      queued[second]++;
    end
    for (int n = 0; n < backlog_frames; n++) begin
      for (int k = 0; k < ports; k++) begin
        send(make_frame(0, crowd_port(k), 2 * CELL_BYTES + 1 + $urandom % CELL_BYTES, LEAD_CLASS,
                        $urandom % LEAD_GROUP));
        queued[crowd_port(k)]++;
      end
    end
    crowd_write_end(what);
    walker_watch_start();
    for (int p = 0; p < MAX_PORTS; p++) src_stall_cycles[p] = 0;
    for (int p = 0; p < MAX_PORTS; p++) first_hold_cycle[p] = 0;

    // Discards and chains of bank 0 beside the drain
    crowd_count_begin();
    for (int n = 0; n < backlog_frames * 3 * ports + 40; n++) begin
      for (int p = 0; p < P; p++) begin
        frame_t frame;
        if (one_beat_ports[p]) begin
          frame     = make_frame(p, $urandom % P, 27 + $urandom % 6, ERRORED_CLASS, PGS - 1);
          frame.gap = 1;
        end else if (n % 4 == 0) begin
          frame     = make_frame(p, (p + 2) % P, CELL_BYTES + 1 + $urandom % CELL_BYTES,
                                 ERRORED_CLASS, PGS - 1);
          frame.gap = $urandom % 8;
        end else begin
          continue;
        end
        frame.err = 1'b1;
        send(frame);
      end
    end
    release_cycle = tb_cycle;
    pause_hold_only();
    wait_leads_out();
    $display("INFO %s: lead class drained in %0d cycles", what, tb_cycle - release_cycle);
    wait_sources();
    crowd_count_end(what);
    check_round_frames(what, frames_before, queued);
    check_ready_ports(what, one_beat_ports);
    check_walker_run(what, 1'b0);
    cycles(WALKER_WINDOW);
  end

  // Every released cell must be back once the hold classes have left
  set_pause_all('0);
  drain();
  read_reg(REG_FREE_CELLS, free_cells);
  if (free_cells != TOTAL_CELLS) begin
    fail($sformatf("FREE_CELLS read %0d after the drain, expected %0d", free_cells, TOTAL_CELLS));
  end
  for (int p = 0; p < P; p++) begin
    if (chain_probe_errors[p] != 0) begin
      fail($sformatf("discard-job count of ingress %0d disagreed with walk_valid in %0d cycles", p,
                     chain_probe_errors[p]));
    end
  end
  walker_watch = 1'b0;
  chain_watch  = 1'b0;
  restore_defaults();
  finish_pass();
endtask

// =============================================================================
// Short last cells of cut-through frames
// =============================================================================

// Last cells of good frames granted in bank 0, and the runs of three of them
// within 4 cycles. Taken at the ingress, so not in the gate-level build.
bit              tail_watch = 1'b0;
longint unsigned tail_cells;
longint unsigned tail_triples;
longint unsigned tail_previous[2];

`ifndef DTM_TB_GATE
for (genvar p = 0; p < P; p++) begin : g_tail_probe
  always @(posedge clk) begin
    if (rst_n && tail_watch && u_dut.g_ingress[p].u_ingress.wr_gnt_valid &&
        (int'(u_dut.g_ingress[p].u_ingress.wr_gnt_cell) >> row_w(CFG)) == 0 &&
        u_dut.g_ingress[p].u_ingress.cell_data.tag.last &&
        !u_dut.g_ingress[p].u_ingress.cell_data.tag.err) begin
      tail_cells++;
      if (tail_cells >= 3 && tb_cycle - tail_previous[1] <= 4) tail_triples++;
      tail_previous[1] = tail_previous[0];
      tail_previous[0] = tb_cycle;
    end
  end
end
`endif

// Bank 0 is emptied below a paused backlog, and every port but the last
// sends cut-through frames at line rate whose last cell holds 1 to 32 bytes.
// The ports start in three groups 2 cycles apart and send frames of equal
// length at each position, so they stay in step and the short last cells of
// the groups are written to bank 0 at t, t+2 and t+4. The last port sends
// errored two-cell frames that keep a walker read of bank 0 waiting. A
// cut-through ingress must never be held off, because a stall there would
// permit an underrun.
task automatic test_ct_short_tails();
  localparam int unsigned ROUNDS = 4;
  int unsigned     senders;
  int unsigned     frames;
  logic     [15:0] sender_mask;
  watchdog_limit = 800000;
  drain_limit    = 150000;
  senders        = P - 1;
  frames         = (P > 4) ? 16 : 24;
  sender_mask    = all_ports() >> 1;
  clear_stats();
  walker_watch_start();
  empty_bank_zero(64, "ct_short_tails fill");
  tail_cells       = 0;
  tail_triples     = 0;
  tail_previous[0] = 0;
  tail_previous[1] = 0;
  tail_watch       = 1'b1;

  for (int p = 0; p < senders; p++) set_cut_through(p, 16'(1) << ((p + 1) % senders));
  commit();

  for (int round = 0; round < ROUNDS; round++) begin
    string       what;
    int unsigned whole_cells;
    what        = $sformatf("ct_short_tails round %0d", round);
    whole_cells = 1 + round;
    for (int p = 0; p < MAX_PORTS; p++) src_stall_cycles[p] = 0;
    for (int p = 0; p < MAX_PORTS; p++) first_hold_cycle[p] = 0;
    walker_watch_start();

    crowd_count_begin();
    for (int n = 0; n < frames; n++) begin
      int unsigned len;
      len = whole_cells * CELL_BYTES + 1 + $urandom % BEAT_BYTES;
      for (int p = 0; p < senders; p++) begin
        frame_t frame;
        frame     = make_frame(p, (p + 1) % senders, len, LEAD_CLASS, LEAD_GROUP);
        frame.gap = (n == 0) ? 2 * (p % 3) : 0;
        send(frame);
      end
      if (n % 2 == 0) begin
        frame_t chain;
        chain     = make_frame(P - 1, P - 1, CELL_BYTES + 1 + $urandom % CELL_BYTES,
                               ERRORED_CLASS, PGS - 1);
        chain.err = 1'b1;
        send(chain);
      end
    end
    wait_sources();
    wait_leads_out();
    crowd_count_end(what);
    check_ready_ports(what, sender_mask);
    check_walker_run(what, 1'b0);
  end
  tail_watch = 1'b0;

  // The placement must have been reached, or the run proves nothing
`ifndef DTM_TB_GATE
  $display("INFO ct_short_tails: %0d last cells in bank 0, %0d of them third within 4 cycles",
           tail_cells, tail_triples);
  if (tail_triples == 0) fail("no three last cells were written to bank 0 within 4 cycles");
`endif

  set_pause_all('0);
  drain();
  walker_watch = 1'b0;
  restore_defaults();
  finish_pass();
endtask

// =============================================================================
// Jumbo start with a full MAC allowance
// =============================================================================

// Each round writes one 9,216-byte stored frame per crowd port into bank 0,
// paused, and releases them in one cycle. The MAC sinks have been idle for
// the whole write, so each bucket holds its two beats and takes them at once
// (interface specification, Section 4.3). Errored two-cell frames on every
// ingress make walker reads of bank 0 fall due during the 72 reads of each
// frame. The reduced build has room for one jumbo frame in bank 0, so a
// 20-cell frame for a second port reads beside it.
task automatic test_jumbo_allowance();
  localparam int unsigned ROUNDS = 3;
  localparam int unsigned SIDE_CELLS = 20;
  int unsigned jumbo_ports[ROUNDS];
  int unsigned periods;
  watchdog_limit = 1000000;
  drain_limit    = 150000;
  if (P > 4) jumbo_ports = '{1, 2, 3};
  else jumbo_ports = '{1, 1, 1};
  periods = (P > 4) ? 3 * MAX_CELLS + 16 : MAX_CELLS + SIDE_CELLS + 8;
  clear_stats();
  walker_watch_start();
  empty_bank_zero(periods, "jumbo_allowance fill");

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    what = $sformatf("jumbo_allowance round %0d", round);
    mark_round(frames_before, queued);

    // Jumbo frames in bank 0, paused
    set_pause_all('1);
    crowd_write_begin();
    for (int k = 0; k < jumbo_ports[round]; k++) begin
      send(make_frame(0, crowd_port(round + k), MAX_FRAME, LEAD_CLASS, $urandom % LEAD_GROUP));
      queued[crowd_port(round + k)]++;
    end
    if (P <= 4) begin
      send(make_frame(0, crowd_port(round + 1), CELL_BYTES * (SIDE_CELLS - 1) + 1 +
                      $urandom % CELL_BYTES, LEAD_CLASS, $urandom % LEAD_GROUP));
      queued[crowd_port(round + 1)]++;
    end
    crowd_write_end(what);

    // Release beside the chains
    crowd_count_begin();
    send_chain_load(24, 12);
    cycles(20);
    pause_hold_only();
    wait_sources();
    wait_leads_out();
    crowd_count_end(what);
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
// Dispatch
// =============================================================================

task automatic run_test_lead(string name, output bit found);
  found = 1'b1;
  case (name)
    "mixed_speed_start": test_mixed_speed_start();
    "start_walker":      test_start_walker();
    "release_starve":    test_release_starve();
    "ct_short_tails":    test_ct_short_tails();
    "jumbo_allowance":   test_jumbo_allowance();
    default:             run_test_spread(name, found);
  endcase
endtask
