// =============================================================================
// dtm_tb_tests_spread.svh : multicast spread and crowded stored reads
// =============================================================================

// =============================================================================
// Link-bank probe
// =============================================================================

// Spread requests (cells after the first of a packet admitted to several
// targets) are counted at the ingress write requests, together with the
// cycles in which one of them stayed without a grant while another port was
// granted a cell whose previous cell lies in the same link bank. Both ports
// must have requested with that link bank in the cycle before. The longest
// wait of a spread request for its grant is kept as well. Taken at the
// ingress, so not in the gate-level build.
bit              spread_watch = 1'b0;
longint unsigned spread_cells;
longint unsigned spread_link_losses;
longint unsigned spread_longest_wait;
longint unsigned spread_since        [P];

`ifndef DTM_TB_GATE
logic        [P-1:0] probe_linked;
logic        [P-1:0] probe_mcast;
logic        [P-1:0] probe_grant;
int unsigned         probe_link_bank     [P];
logic        [P-1:0] probe_linked_before;
logic        [P-1:0] probe_grant_before;
int unsigned         probe_bank_before   [P];

for (genvar p = 0; p < P; p++) begin : g_spread_probe
  assign probe_linked[p] = u_dut.g_ingress[p].u_ingress.wr_req_valid &&
                           u_dut.g_ingress[p].u_ingress.wr_req.prev_valid;
  assign probe_mcast[p] = u_dut.g_ingress[p].u_ingress.wr_req.mcast;
  assign probe_grant[p] = u_dut.g_ingress[p].u_ingress.wr_gnt_valid;
  assign probe_link_bank[p] = int'(u_dut.g_ingress[p].u_ingress.wr_req.prev) >> row_w(CFG);
end

always @(posedge clk) begin
  if (rst_n && spread_watch) begin
    for (int m = 0; m < P; m++) begin
      if (!(probe_linked[m] && probe_mcast[m])) continue;
      if (spread_since[m] == 0) spread_since[m] = tb_cycle;
      if (probe_grant[m]) begin
        spread_cells++;
        if (tb_cycle - spread_since[m] > spread_longest_wait) begin
          spread_longest_wait = tb_cycle - spread_since[m];
        end
        spread_since[m] = 0;
        continue;
      end
      if (!probe_linked_before[m] || probe_grant_before[m] ||
          probe_bank_before[m] != probe_link_bank[m]) continue;
      for (int u = 0; u < P; u++) begin
        if (u != m && probe_grant[u] && probe_linked_before[u] &&
            probe_bank_before[u] == probe_link_bank[m]) begin
          spread_link_losses++;
          break;
        end
      end
    end
  end
  for (int p = 0; p < P; p++) begin
    if (!(probe_linked[p] && probe_mcast[p])) spread_since[p] = 0;
    probe_linked_before[p] = probe_linked[p];
    probe_grant_before[p]  = probe_grant[p];
    probe_bank_before[p]   = probe_link_bank[p];
  end
end
`endif

task automatic spread_watch_start();
  spread_cells        = 0;
  spread_link_losses  = 0;
  spread_longest_wait = 0;
  for (int p = 0; p < P; p++) spread_since[p] = 0;
  spread_watch = 1'b1;
endtask

// =============================================================================
// Multicast spread beside link-bank conflicts
// =============================================================================

// Every fourth ingress sends multicast bitmap frames of several cells to the
// next two ports, and the other ports send unicast frames of 2 to 12 cells,
// all at one beat per cycle. The unicast cells are placed by occupancy into
// the banks the multicast first cells also take, so the spread requests
// after them compete with unicast pointer writes for their link banks.
// Successive rounds send longer multicast frames, and the second half of the
// rounds moves the multicast senders by two ports. Section 3.4 of the
// interface specification keeps s_axis_tready high for this traffic, and the
// rounds are sized so that admission takes every frame.
task automatic test_mc_link_conflict();
  localparam int unsigned ROUNDS = 8;
  localparam int unsigned UNICAST_MIN = 2;
  localparam int unsigned UNICAST_MAX = 12;
  int unsigned     multicast_max [4] = '{2, 4, 8, 12};
  int unsigned     round_cells;
  longint unsigned total_losses;
  longint unsigned total_spread;
  watchdog_limit = 1000000;
  drain_limit    = 150000;
  round_cells    = (P > 4) ? 96 : 48;
  total_losses   = 0;
  total_spread   = 0;
  clear_stats();

  for (int round = 0; round < ROUNDS; round++) begin
    string       what;
    int unsigned shift;
    what  = $sformatf("mc_link_conflict round %0d", round);
    shift = (round < ROUNDS / 2) ? 0 : 2;

    // Frames of the round, each sender about round_cells cells. Role 0 of
    // each group of four ports sends multicast.
    for (int p = 0; p < P; p++) begin
      int unsigned sent;
      int unsigned role;
      int unsigned group_base;
      int unsigned count;
      role       = (p + P - shift) % 4;
      group_base = (p + P - role) % P;
      offer_every_cycle(p);
      sent  = 0;
      count = 0;
      while (sent < round_cells) begin
        frame_t      frame;
        int unsigned cells;
        int unsigned dst;
        if (role == 0) begin
          cells = 2 + $urandom % (multicast_max[round % 4] - 1);
          frame = bitmap_frame(p, (16'(1) << ((p + 1) % P)) | (16'(1) << ((p + 2) % P)),
                               CELL_BYTES * (cells - 1) + 1 + $urandom % CELL_BYTES,
                               $urandom % CLASSES, $urandom % PGS);
        end else begin
          cells = UNICAST_MIN + $urandom % (UNICAST_MAX - UNICAST_MIN + 1);
          case (role)
            1:       dst = group_base;
            2:       dst = (group_base + 3) % P;
            default: dst = (count % 2 == 0) ? group_base : (group_base + 3) % P;
          endcase
          frame = make_frame(p, dst, CELL_BYTES * (cells - 1) + 1 + $urandom % CELL_BYTES,
                             $urandom % CLASSES, $urandom % PGS);
        end
        send(frame);
        sent += cells;
        count++;
      end
    end

    // Every sender at once
    for (int p = 0; p < MAX_PORTS; p++) src_stall_cycles[p] = 0;
    walker_watch_start();
    spread_watch_start();
    while (!sources_idle()) @(posedge clk);
    walker_watch = 1'b0;
    spread_watch = 1'b0;
    check_spread_ready(what, all_ports());
`ifndef DTM_TB_GATE
    $display("INFO %s: %0d spread cells granted, %0d cycles of a spread request passed over for its link bank, longest wait for a grant %0d cycles",
             what, spread_cells, spread_link_losses, spread_longest_wait);
    total_losses += spread_link_losses;
    total_spread += spread_cells;
`endif
    drain();
  end

  for (int p = 0; p < P; p++) begin
    src_rate_milli[p] = SPEED_MILLI[sb.act.speed[p]] * src_load_pct[p] / 100;
    if (mac_flagged[p] != 0) release_fault($sformatf("egress %0d flagged %0d frames", p, mac_flagged[p]));
  end
  if (sb.verdicts[VERDICT_DROP] != 0 || sb.either_dropped != 0) begin
    release_fault($sformatf("%0d copies dropped", sb.verdicts[VERDICT_DROP] + sb.either_dropped));
  end

  // The conflicts must have been reached, or the run proves nothing
`ifndef DTM_TB_GATE
  $display("RESULT mc_link_conflict.link_losses %0d of %0d spread cells", total_losses,
           total_spread);
  if (total_spread == 0) release_fault("no spread request was granted");
  if (total_losses == 0) release_fault("no spread request was passed over for its link bank");
`endif
  release_verdict();
endtask

// =============================================================================
// Stored jumbo multicast to every port
// =============================================================================

// Each round sends one 9,216-byte multicast bitmap frame to every port of an
// empty block, stored, with every port at 100 Gb/s, and the last round sends
// two back to back. The copies are enqueued whole and start together, so
// every port reads the same cell of the same bank within one cell time.
// Each round waits for every cell to return before the next.
task automatic test_mc_jumbo_all();
  localparam int unsigned ROUNDS = 5;
  logic [31:0] free_cells;
  watchdog_limit = 1000000;
  drain_limit    = 150000;
  clear_stats();
  walker_watch_start();

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    longint unsigned admitted;
    int unsigned     frames;
    int unsigned     src;
    what   = $sformatf("mc_jumbo_all round %0d", round);
    frames = (round == ROUNDS - 1) ? 2 : 1;
    src    = (3 * round) % P;
    mark_round(frames_before, queued);

    read_reg(REG_FREE_CELLS, free_cells);
    if (free_cells != TOTAL_CELLS) begin
      fail($sformatf("%s: FREE_CELLS read %0d before the frame, expected %0d", what, free_cells,
                     TOTAL_CELLS));
    end

    admitted = sb.verdicts[VERDICT_ADMIT];
    for (int n = 0; n < frames; n++) begin
      send(bitmap_frame(src, all_ports(), MAX_FRAME, $urandom % CLASSES, $urandom % PGS));
    end
    for (int p = 0; p < P; p++) queued[p] = frames;
    wait_sources();
    if (sb.verdicts[VERDICT_ADMIT] - admitted != P * frames) begin
      fail($sformatf("%s: %0d of %0d copies certain of admission", what,
                     sb.verdicts[VERDICT_ADMIT] - admitted, P * frames));
    end
    for (int p = 0; p < P; p++) wait_port_idle(p, 100000);
    check_round_frames(what, frames_before, queued);
    check_walker_run(what, 1'b0);

    // The cells of the copies return through the free walker
    cycles(WALKER_WINDOW);
  end

  walker_watch = 1'b0;
  finish_pass();
endtask

// =============================================================================
// Stored crowd on one bank, repeated
// =============================================================================

// Bank 0 is emptied below a paused backlog as in stored_crowd, and six rounds
// follow. In each, ingress 0 writes at half rate into paused queues of the
// lead class a shuffled mix of frames for every port: one long frame of 8 to
// 16 cells or two of 6 to 9, and frames of 1 to 3 cells for the rest of the
// port's cells. The frames of the ports are interleaved. Nearly all cells
// land in bank 0, and the lead class is released on every port in one cycle
// with the MACs at 100 Gb/s and EGR_CFG at its reset value.
task automatic test_stored_crowd_repeat();
  localparam int unsigned ROUNDS = 6;
  int unsigned port_cells;
  int unsigned periods;
  watchdog_limit = 1500000;
  drain_limit    = 150000;
  port_cells     = (P > 4) ? 20 : 24;
  periods        = P * port_cells;
  clear_stats();
  walker_watch_start();
  empty_bank_zero(periods, "stored_crowd_repeat fill");

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    int unsigned     sizes[MAX_PORTS][$];
    int unsigned     longest;
    what = $sformatf("stored_crowd_repeat round %0d", round);
    mark_round(frames_before, queued);

    // Frame sizes in cells, per port
    longest = 0;
    for (int p = 0; p < P; p++) begin
      int unsigned left;
      left = port_cells;
      sizes[p].delete();
      if (round % 2 == 0) begin
        sizes[p].push_back(8 + $urandom % 9);
      end else begin
        sizes[p].push_back(6 + $urandom % 4);
        sizes[p].push_back(6 + $urandom % 4);
      end
      foreach (sizes[p][k]) left -= sizes[p][k];
      while (left > 0) begin
        int unsigned cells;
        cells = 1 + $urandom % ((left < 3) ? left : 3);
        sizes[p].push_back(cells);
        left -= cells;
      end
      sizes[p].shuffle();
      if (sizes[p].size() > longest) longest = sizes[p].size();
    end

    // Crowd frames, paused
    set_pause_all('1);
    crowd_write_begin();
    for (int k = 0; k < longest; k++) begin
      for (int p = 0; p < P; p++) begin
        if (k >= sizes[p].size()) continue;
        send(make_frame(0, p, CELL_BYTES * (sizes[p][k] - 1) + 1 + $urandom % CELL_BYTES,
                        LEAD_CLASS, $urandom % LEAD_GROUP));
        queued[p]++;
      end
    end
    crowd_write_end(what);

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

task automatic run_test_spread(string name, output bit found);
  found = 1'b1;
  case (name)
    "mc_link_conflict":    test_mc_link_conflict();
    "mc_jumbo_all":        test_mc_jumbo_all();
    "stored_crowd_repeat": test_stored_crowd_repeat();
    default:               run_test_crowd(name, found);
  endcase
endtask
