// =============================================================================
// dtm_tb_tests_walker.svh : free walker against urgent egress reads
// =============================================================================

// =============================================================================
// Ready and underrun monitors
// =============================================================================

bit              walker_watch = 1'b0;
longint unsigned walker_ready_low    [MAX_PORTS];
longint unsigned walker_first_low    [MAX_PORTS];
longint unsigned walker_underrun_beats[MAX_PORTS];

// s_axis_tready is watched in every cycle, with or without a beat offered
always @(posedge clk) begin
  if (rst_n && walker_watch) begin
    for (int p = 0; p < P; p++) begin
      if (!s_axis_tready[p]) begin
        if (walker_ready_low[p] == 0) walker_first_low[p] = tb_cycle;
        walker_ready_low[p]++;
      end
      if (m_axis_tvalid[p] && m_axis_tready[p] && m_axis_tlast[p] && m_axis_tuser[p].err &&
          m_axis_tkeep[p] == '1) begin
        walker_underrun_beats[p]++;
      end
    end
  end
end

task automatic walker_watch_start();
  for (int p = 0; p < MAX_PORTS; p++) begin
    walker_ready_low[p]      = 0;
    walker_first_low[p]      = 0;
    walker_underrun_beats[p] = 0;
  end
  walker_watch = 1'b1;
endtask

// =============================================================================
// Traffic helpers
// =============================================================================

task automatic set_egr_cfg(int unsigned start, int unsigned low);
  cfg_write(REG_EGR_CFG, 32'((start << 4) | low));
  sb.shadow.egr_start = start;
endtask

// Errored one-beat frames on every port, first beats 2 cycles apart. Class
// and group 7 are left free of backlog, so admission takes these frames and
// each becomes a discard job.
localparam int unsigned ERRORED_CLASS = CLASSES - 1;

task automatic send_errored(int unsigned per_port);
  for (int n = 0; n < per_port; n++) begin
    for (int p = 0; p < P; p++) begin
      frame_t frame;
      frame     = make_frame(p, $urandom % P, 1 + $urandom % BEAT_BYTES, ERRORED_CLASS,
                             PGS - 1);
      frame.err = 1'b1;
      frame.gap = 1;
      send(frame);
    end
  end
endtask

// Ready, underrun and flag checks shared by the walker tests. A test whose
// traffic the interface specification (Section 3.4) lets hold s_axis_tready
// low leaves the ready checks out.
task automatic check_walker_run(string what, bit check_ready = 1'b1);
  logic [31:0] word;
  for (int p = 0; p < P; p++) begin
    if (check_ready && walker_ready_low[p] != 0) begin
      fail($sformatf("%s: s_axis_tready[%0d] low for %0d cycles from cycle %0d, %0d with a beat held off",
                     what, p, walker_ready_low[p], walker_first_low[p], src_stall_cycles[p]));
    end
    if (check_ready && src_stall_cycles[p] != 0) begin
      fail($sformatf("%s: ingress %0d held a beat off for %0d cycles", what, p,
                     src_stall_cycles[p]));
    end
    if (walker_underrun_beats[p] != 0) begin
      fail($sformatf("%s: egress %0d sent %0d underrun beats", what, p, walker_underrun_beats[p]));
    end
    if (mac_flagged[p] != 0) fail($sformatf("%s: egress %0d flagged %0d frames", what, p,
                                            mac_flagged[p]));
    read_reg(reg_stat(p, OFS_TX_UNDERRUN), word);
    if (word != 0) fail($sformatf("%s: TX_UNDERRUN[%0d] read %0d", what, p, word));
    read_reg(reg_stat(p, OFS_TX_ERR), word);
    if (word != 0) fail($sformatf("%s: TX_ERR[%0d] read %0d", what, p, word));
  end
  read_reg(REG_INT_STATUS, word);
  if (word[3]) fail($sformatf("%s: INT_STATUS bit 3 (underrun) set", what));
endtask

// =============================================================================
// Urgent reads beside line-rate discards
// =============================================================================

// Each round fills paused queues with large frames, then lifts the pause on
// every port while every ingress sends errored one-beat frames every second
// cycle. The egress ports drain at line rate, so their FIFOs stay low and
// their reads urgent, while each errored frame becomes a one-cell discard job.
// The first round writes EGR_START 2 and EGR_LOW 3. The later rounds write
// EGR_LOW at 15, above the FIFO depth, so every read of the drain is urgent.
task automatic test_urgent_hold();
  localparam int unsigned ROUNDS = 3;
  localparam int unsigned BACKLOG_CELLS = 150;
  localparam int unsigned LINE_BYTES_MILLI = RATE_100G_MILLI;
  int unsigned     low_mark  [ROUNDS] = '{3, 15, 15};
  longint unsigned busy_bytes;
  longint unsigned busy_cycles;
  watchdog_limit = 400000;
  drain_limit    = 150000;
  clear_stats();
  walker_watch_start();
  busy_bytes  = 0;
  busy_cycles = 0;

  for (int round = 0; round < ROUNDS; round++) begin
    int unsigned     cells     [MAX_PORTS];
    int unsigned     drain_cycles;
    longint unsigned release_cycle;
    longint unsigned sent_before[MAX_PORTS];

    set_egr_cfg(2, low_mark[round]);
    commit();

    // Backlog of large frames in paused queues
    set_pause_all('1);
    for (int p = 0; p < P; p++) cells[p] = 0;
    for (int n = 0; n < 64; n++) begin
      bit placed;
      placed = 1'b0;
      for (int p = 0; p < P; p++) begin
        int unsigned dst;
        int unsigned len;
        dst = (p + 1 + n) % P;
        if (cells[dst] >= BACKLOG_CELLS) continue;
        len = 1519 + $urandom % (MAX_FRAME - 1518);
        send(make_frame(p, dst, len, $urandom % ERRORED_CLASS, $urandom % (PGS - 1)));
        cells[dst] += cells_of(len);
        placed = 1'b1;
      end
      if (!placed) break;
    end
    wait_sources();
    cycles(200);

    // Drain at line rate beside the discards
    drain_cycles = BACKLOG_CELLS * CELL_BYTES * 1000 / LINE_BYTES_MILLI;
    for (int p = 0; p < P; p++) sent_before[p] = mac_window_bytes[p];
    release_cycle = tb_cycle;
    window_start  = release_cycle + 100;
    window_end    = release_cycle + drain_cycles / 2;
    set_pause_all('0);
    send_errored(drain_cycles / 2 + 100);
    wait_sources();
    for (int p = 0; p < P; p++) busy_bytes += mac_window_bytes[p] - sent_before[p];
    busy_cycles += longint'(P) * (window_end - window_start);
    drain();
    check_walker_run($sformatf("round %0d", round));
  end

  // The backlog must have kept the egress ports near line rate
  $display("INFO urgent_hold: egress at %.1f%% of line rate while the backlogs drained",
           100.0 * real'(busy_bytes) * 1000.0 / (real'(busy_cycles) * real'(LINE_BYTES_MILLI)));
  if (real'(busy_bytes) * 1000.0 < 0.8 * real'(busy_cycles) * real'(LINE_BYTES_MILLI)) begin
    fail("egress ports below 80% of line rate while their backlogs drained");
  end

  set_egr_cfg(2, 3);
  restore_defaults();
  walker_watch = 1'b0;
  finish_pass();
endtask

// =============================================================================
// Discard-job queue of an ingress
// =============================================================================

// Ingress 0 fills paused queues with good one-beat frames sent to every
// port, then every port drains them while every ingress sends errored
// one-beat frames every second cycle. The egress ports read the same cells in
// nearly the same order, so the four urgent reads of a cell hold its bank for
// runs of cycles, and each egress dequeues a one-cell copy every second cycle,
// the most its scheduler gives. Each bank also takes about one discard job
// every second cycle and the releases of the copies, which can be more than
// the cycles the reads leave to the walker, so a discard that waited for a
// read of its bank would fill the discard-job queue of its ingress. Every
// ingress keeps to one frame every second cycle, so s_axis_tready must stay
// high. The first rounds keep the reset values, which allow 48 queued copies
// per port. The later rounds raise the descriptor limits to queue 150.
task automatic test_discard_fill();
  localparam int unsigned ROUNDS = 6;
  int unsigned backlog;
  watchdog_limit = 400000;
  drain_limit    = 150000;
  clear_stats();
  walker_watch_start();

  for (int round = 0; round < ROUNDS; round++) begin
    if (round == ROUNDS / 2) begin
      set_slice_desc_limit(320);
      set_port_desc_limit(160);
      commit();
    end
    backlog = (round < ROUNDS / 2) ? 48 : 150;

    // Backlog of one-cell copies in paused queues
    set_pause_all('1);
    for (int n = 0; n < backlog; n++) begin
      frame_t frame;
      frame     = bitmap_frame(0, all_ports(), 1 + $urandom % BEAT_BYTES,
                               $urandom % ERRORED_CLASS, $urandom % (PGS - 1));
      frame.gap = 1;
      send(frame);
    end
    wait_sources();
    cycles(100);

    // Drain beside the discards
    set_pause_all('0);
    send_errored(backlog + 50);
    wait_sources();
    drain();
    check_walker_run($sformatf("round %0d", round));
  end

  walker_watch = 1'b0;
  restore_defaults();
  finish_pass();
endtask

// =============================================================================
// Chained discards beside urgent reads
// =============================================================================

localparam int unsigned PORT_GROUPS = 4;

bit              chain_watch = 1'b0;
int              chain_jobs        [MAX_PORTS];
int              chain_jobs_peak   [MAX_PORTS];
longint unsigned chain_full_cycles [MAX_PORTS];
longint unsigned chain_probe_errors[MAX_PORTS];
longint unsigned chain_low_run     [MAX_PORTS];
longint unsigned chain_longest_low [MAX_PORTS];

// Discard-job queue of each ingress, counted at its ports. A job enters with
// the grant of the last cell of an errored stored frame that is not also its
// first, because a one-cell discard bypasses the queue, and leaves with the
// walker's handshake. The count is checked against walk_valid in every cycle,
// so a probe that loses track fails the test rather than report a wrong fill.
// The ingress ports are not in the gate-level netlist, so the count is kept
// only at RTL.
`ifndef DTM_TB_GATE
for (genvar p = 0; p < P; p++) begin : g_chain_probe
  always @(posedge clk) begin
    if (rst_n && chain_watch) begin
      int jobs;
      jobs = chain_jobs[p];
      if (jobs > 0 && !u_dut.g_ingress[p].u_ingress.walk_valid) chain_probe_errors[p]++;
      if (u_dut.g_ingress[p].u_ingress.wr_gnt_valid &&
          u_dut.g_ingress[p].u_ingress.cell_data.tag.last &&
          u_dut.g_ingress[p].u_ingress.cell_data.tag.err &&
          u_dut.g_ingress[p].u_ingress.wr_req.prev_valid) begin
        jobs++;
      end
      if (u_dut.g_ingress[p].u_ingress.walk_valid && u_dut.g_ingress[p].u_ingress.walk_ready) begin
        jobs--;
      end
      if (jobs < 0) begin
        chain_probe_errors[p]++;
        jobs = 0;
      end
      chain_jobs[p] = jobs;
      if (jobs > chain_jobs_peak[p]) chain_jobs_peak[p] = jobs;
      if (jobs >= 2) chain_full_cycles[p]++;
    end
  end
end
`endif

always @(posedge clk) begin
  if (rst_n && chain_watch) begin
    for (int p = 0; p < P; p++) begin
      chain_low_run[p] = s_axis_tready[p] ? 0 : chain_low_run[p] + 1;
      if (chain_low_run[p] > chain_longest_low[p]) chain_longest_low[p] = chain_low_run[p];
    end
  end
end

task automatic chain_watch_start();
  for (int p = 0; p < MAX_PORTS; p++) begin
    chain_jobs[p]         = 0;
    chain_jobs_peak[p]    = 0;
    chain_full_cycles[p]  = 0;
    chain_probe_errors[p] = 0;
    chain_low_run[p]      = 0;
    chain_longest_low[p]  = 0;
  end
  chain_watch = 1'b1;
endtask

// Errored frames of two cells at line rate on the ports in mask
task automatic send_chained(logic [15:0] mask, int unsigned per_port);
  for (int n = 0; n < per_port; n++) begin
    for (int p = 0; p < P; p++) begin
      frame_t frame;
      if (!mask[p]) continue;
      frame     = make_frame(p, $urandom % P, CELL_BYTES + 1 + $urandom % 32, ERRORED_CLASS,
                             PGS - 1);
      frame.err = 1'b1;
      send(frame);
    end
  end
endtask

// Ports group, group + PORT_GROUPS, ...
function automatic logic [15:0] group_ports(int unsigned group);
  logic [15:0] mask;
  mask = '0;
  for (int p = group; p < P; p += PORT_GROUPS) mask[p] = 1'b1;
  return mask;
endfunction

// Ingress 0 fills paused queues with one-beat frames to every port, as in
// discard_fill, and every read of the drain is urgent (EGR_LOW 15). While the
// egress ports drain, every fourth port sends errored frames of two cells at
// line rate, and in the later rounds every port does. One-cell
// discard jobs are never sent, so only chains can hold up the discard-job
// queue of an ingress. The interface specification (Section 3.4) lets
// s_axis_tready fall while the cells of discarded frames wait, so its low
// cycles are reported, not checked.
task automatic test_chain_fill();
  localparam int unsigned ROUNDS = 8;
  localparam int unsigned BACKLOG = 150;
  longint unsigned low_cycles;
  longint unsigned longest_low;
  int unsigned     filled;
  longint unsigned full_before[MAX_PORTS];
  watchdog_limit = 600000;
  drain_limit    = 150000;
  clear_stats();
  walker_watch_start();
  chain_watch_start();
  for (int p = 0; p < MAX_PORTS; p++) full_before[p] = 0;
  set_slice_desc_limit(320);
  set_port_desc_limit(160);
  set_egr_cfg(2, 15);
  commit();

  for (int round = 0; round < ROUNDS; round++) begin
    logic [15:0] senders;
    senders = (round < ROUNDS / 2) ? group_ports(round % PORT_GROUPS) : all_ports();

    // Backlog of one-cell copies in paused queues
    set_pause_all('1);
    for (int n = 0; n < BACKLOG; n++) begin
      frame_t frame;
      frame     = bitmap_frame(0, all_ports(), 1 + $urandom % BEAT_BYTES,
                               $urandom % ERRORED_CLASS, $urandom % (PGS - 1));
      frame.gap = 1;
      send(frame);
    end
    wait_sources();
    cycles(100);

    // Chains beside the drain
    set_pause_all('0);
    send_chained(senders, BACKLOG / 3 + 10);
    wait_sources();
    drain();
    check_walker_run($sformatf("round %0d", round), 1'b0);

`ifndef DTM_TB_GATE
    filled = 0;
    for (int p = 0; p < P; p++) begin
      if (chain_full_cycles[p] != full_before[p]) filled++;
      full_before[p] = chain_full_cycles[p];
    end
    $display("INFO chain_fill: round %0d, senders %04h, %0d discard-job queues filled", round,
             senders, filled);
`endif
  end

  // Measured figures
  low_cycles  = 0;
  longest_low = 0;
  filled      = 0;
  for (int p = 0; p < P; p++) begin
    if (chain_probe_errors[p] != 0) begin
      fail($sformatf("discard-job count of ingress %0d disagreed with walk_valid in %0d cycles", p,
                     chain_probe_errors[p]));
    end
    if (chain_jobs[p] != 0) fail($sformatf("ingress %0d left %0d discard jobs", p, chain_jobs[p]));
    $display("INFO chain_fill: ingress %0d discard-job queue peak %0d, full %0d cycles, ready low %0d cycles, longest %0d",
             p, chain_jobs_peak[p], chain_full_cycles[p], walker_ready_low[p], chain_longest_low[p]);
    low_cycles += walker_ready_low[p];
    if (chain_longest_low[p] > longest_low) longest_low = chain_longest_low[p];
    if (chain_full_cycles[p] != 0) filled++;
  end
`ifdef DTM_TB_GATE
  $display("INFO chain_fill: discard-job queues not probed in the gate-level build");
`else
  $display("INFO chain_fill: %0d of %0d discard-job queues filled", filled, P);
`endif
  $display("INFO chain_fill: s_axis_tready low %0d port cycles, longest run %0d cycles", low_cycles,
           longest_low);

  walker_watch = 1'b0;
  chain_watch  = 1'b0;
  set_egr_cfg(2, 3);
  restore_defaults();
  finish_pass();
endtask

// =============================================================================
// One bank crowded by reads and frees
// =============================================================================

// A single writer (ingress 0) into an empty buffer gets every cell in the
// least-occupied bank, ties to the lower number, so its n-th cell lands in
// bank n mod Banks. The fills below use that to place cells on purpose.
localparam int unsigned LEAD_CLASS = CLASSES - 2;
localparam int unsigned LEAD_GROUP = PGS - 2;
localparam logic [CLASSES-1:0] HOLD_CLASSES = (CLASSES'(1) << LEAD_CLASS) - 1;

bit              crowd_fill  = 1'b0;
bit              crowd_count = 1'b0;
longint unsigned crowd_fill_cells;
longint unsigned crowd_fill_misses;
longint unsigned crowd_bank_cells[MAX_PORTS];

// Bank of every write grant, taken at the ingress. The gate-level build has
// no ingress ports, so placement is not measured there.
`ifndef DTM_TB_GATE
for (genvar p = 0; p < P; p++) begin : g_crowd_probe
  always @(posedge clk) begin
    if (rst_n && u_dut.g_ingress[p].u_ingress.wr_gnt_valid) begin
      int unsigned bank;
      bank = int'(u_dut.g_ingress[p].u_ingress.wr_gnt_cell) >> row_w(CFG);
      if (crowd_count) crowd_bank_cells[bank]++;
      if (crowd_fill && p == 0) begin
        if (bank != crowd_fill_cells % CFG.banks) crowd_fill_misses++;
        crowd_fill_cells++;
      end
    end
  end
end
`endif

// Ingress 0 writes the fills at half its line rate. Its cells then complete
// after their admission decision and are granted about 11 cycles apart,
// whereas at line rate they wait for the decision and leave staging 2 cycles
// apart, faster than the occupancy counts follow.
task automatic crowd_fill_begin();
  crowd_fill_cells  = 0;
  crowd_fill_misses = 0;
  crowd_fill        = 1'b1;
  src_rate_milli[0] = RATE_100G_MILLI / 2;
endtask

task automatic crowd_fill_end(string what);
  wait_sources();
  cycles(50);
  crowd_fill        = 1'b0;
  src_rate_milli[0] = SPEED_MILLI[sb.act.speed[0]] * src_load_pct[0] / 100;
`ifndef DTM_TB_GATE
  $display("INFO %s: %0d of %0d fill cells in bank n mod %0d", what,
           crowd_fill_cells - crowd_fill_misses, crowd_fill_cells, CFG.banks);
  if (4 * crowd_fill_misses > crowd_fill_cells) begin
    fail($sformatf("%s: %0d of %0d fill cells placed elsewhere, so no bank is crowded", what,
                   crowd_fill_misses, crowd_fill_cells));
  end
`endif
endtask

task automatic crowd_count_begin();
  for (int b = 0; b < MAX_PORTS; b++) crowd_bank_cells[b] = 0;
  crowd_count = 1'b1;
endtask

task automatic crowd_count_end(string what);
  longint unsigned total;
  crowd_count = 1'b0;
`ifndef DTM_TB_GATE
  total = 0;
  for (int b = 0; b < CFG.banks; b++) total += crowd_bank_cells[b];
  $display("INFO %s: %0d of %0d cells written to bank 0 (%.1f%%)", what, crowd_bank_cells[0],
           total, (total == 0) ? 0.0 : 100.0 * real'(crowd_bank_cells[0]) / real'(total));
`endif
endtask

// Each period puts one one-cell lead frame in bank 0 and one hold frame of
// Banks - 1 cells in the other banks, so every bank ends with one cell per
// period. The lead frames go to port n mod P in LEAD_CLASS, as unicast or
// as a copy pair, and the hold frames to classes 0 to 5, which stay paused.
task automatic fill_bank_zero(int unsigned periods, bit pairs);
  for (int n = 0; n < periods; n++) begin
    frame_t      lead;
    frame_t      hold;
    int unsigned dst;
    dst = n % P;
    if (pairs) begin
      lead = bitmap_frame(0, (16'(1) << dst) | (16'(1) << ((dst + 1) % P)),
                          1 + $urandom % BEAT_BYTES, LEAD_CLASS, LEAD_GROUP);
    end else begin
      lead = make_frame(0, dst, 1 + $urandom % BEAT_BYTES, LEAD_CLASS, LEAD_GROUP);
    end
    lead.gap = 4;
    send(lead);
    hold = make_frame(0, (n + 1 + n / P) % P,
                      CELL_BYTES * (CFG.banks - 2) + 1 + $urandom % CELL_BYTES,
                      $urandom % LEAD_CLASS, $urandom % LEAD_GROUP);
    hold.gap = 4;
    send(hold);
  end
endtask

task automatic pause_hold_only();
  for (int p = 0; p < P; p++) request_pause(p, HOLD_CLASSES);
  cycles(8);
endtask

task automatic wait_leads_out();
  for (int p = 0; p < P; p++) wait_port_idle(p, 100000, CLASSES'(1) << LEAD_CLASS);
endtask

// Errored two-cell frames from every port to port p + 2, which is never cut
// through here, so each becomes a chain that the walker reads
task automatic send_chain_load(int unsigned per_port, int unsigned gap_max);
  for (int n = 0; n < per_port; n++) begin
    for (int p = 0; p < P; p++) begin
      frame_t frame;
      frame     = make_frame(p, (p + 2) % P, CELL_BYTES + 1 + $urandom % CELL_BYTES,
                             ERRORED_CLASS, PGS - 1);
      frame.err = 1'b1;
      frame.gap = $urandom % (gap_max + 1);
      send(frame);
    end
  end
endtask

// Two kinds of round, each with EGR_LOW at its reset value of 3 and the
// lowest starts. The stored rounds fill every port with frames of a multiple
// of Banks cells, so cell k of every frame lies in bank k mod Banks, and lift
// the pause on all ports in one cycle. Every port then reads cell k of its
// frame from the same bank at about the same time. The cut-through rounds
// empty bank 0 while the other banks keep a paused backlog, so the first
// write request of every cycle takes bank 0, and every ingress then sends
// frames at line rate to the next port, cut through at a start of 2 (written
// as 0). Errored two-cell frames run beside both, so the walker keeps taking
// bank reads. The ingress ports of cut-through frames must never be held
// off, because a stall there would permit an underrun.
task automatic test_urgent_crowd();
  localparam int unsigned ROUNDS = 4;
  int unsigned frame_cells;
  int unsigned frames_per_port;
  int unsigned periods;
  int unsigned ct_frames;
  watchdog_limit  = 800000;
  drain_limit     = 150000;
  frame_cells     = (CFG.banks >= 8) ? CFG.banks : 2 * CFG.banks;
  frames_per_port = (P > 4) ? 6 : 12;
  periods         = 64;
  ct_frames       = (P > 4) ? 24 : 40;
  clear_stats();
  walker_watch_start();

  for (int round = 0; round < ROUNDS; round++) begin
    string what;
    what = $sformatf("urgent_crowd round %0d", round);

    if (round % 2 == 0) begin
      // Aligned backlog, every frame starting in bank 0
      set_egr_cfg(1, 3);
      commit();
      set_pause_all('1);
      crowd_fill_begin();
      for (int n = 0; n < frames_per_port; n++) begin
        for (int p = 0; p < P; p++) begin
          send(make_frame(0, p, CELL_BYTES * (frame_cells - 1) + 1 + $urandom % CELL_BYTES,
                          $urandom % LEAD_CLASS, $urandom % LEAD_GROUP));
        end
      end
      crowd_fill_end(what);
      cycles(200);

      // Every port released in one cycle
      send_chain_load(frames_per_port * frame_cells / 2, 12);
      set_pause_all('0);
      wait_sources();
      drain();
      check_walker_run(what, 1'b0);
    end else begin
      // Bank 0 emptied below a paused backlog
      set_pause_all('1);
      crowd_fill_begin();
      fill_bank_zero(periods, 1'b0);
      crowd_fill_end(what);
      pause_hold_only();
      wait_leads_out();
      cycles(100);

      // Cut-through frames at line rate, written mostly into bank 0
      for (int p = 0; p < P; p++) begin
        set_cut_through(p, 16'(1) << ((p + 1) % P));
        set_ct_start(p, 0);
      end
      commit();
      for (int p = 0; p < MAX_PORTS; p++) src_stall_cycles[p] = 0;
      crowd_count_begin();
      for (int n = 0; n < ct_frames; n++) begin
        for (int p = 0; p < P; p++) begin
          frame_t frame;
          frame = make_frame(p, (p + 1) % P, 257 + $urandom % 1262, LEAD_CLASS, LEAD_GROUP);
          frame.gap = (n == 0) ? 3 * p : 0;
          send(frame);
          if (n % 4 == 3) begin
            frame     = make_frame(p, (p + 2) % P, CELL_BYTES + 1 + $urandom % CELL_BYTES,
                                   ERRORED_CLASS, PGS - 1);
            frame.err = 1'b1;
            send(frame);
          end
        end
      end
      wait_sources();
      wait_leads_out();
      crowd_count_end(what);
      for (int p = 0; p < P; p++) begin
        if (src_stall_cycles[p] != 0) begin
          fail($sformatf("%s: ingress %0d held off for %0d cycles, so an underrun would be allowed",
                         what, p, src_stall_cycles[p]));
        end
      end

      set_pause_all('0);
      drain();
      check_walker_run(what, 1'b0);
      for (int p = 0; p < P; p++) begin
        set_cut_through(p, '0);
        set_ct_start(p, 2);
      end
      commit();
    end
  end

  set_egr_cfg(2, 3);
  restore_defaults();
  walker_watch = 1'b0;
  finish_pass();
endtask

// Every round fills bank 0 with one-cell copy pairs below a paused backlog
// in the other banks, so bank 0 ties for the least occupied and wins the
// tie. The copies are then drained, each pair released through the release
// source of bank 0, while every ingress sends errored one-cell frames at
// line rate (first beats at least 2 cycles apart). Bank 0 takes the first
// write request of every cycle in which it was not written the cycle before,
// so its discard and release frees meet in the same cycles. Such frees never
// wait for a bank read, so s_axis_tready must stay high.
task automatic test_release_meet();
  localparam int unsigned ROUNDS = 4;
  int unsigned periods;
  watchdog_limit = 800000;
  drain_limit    = 150000;
  periods        = (P > 4) ? 150 : 120;
  clear_stats();
  walker_watch_start();
  chain_watch_start();
  set_slice_desc_limit(320);
  set_port_desc_limit(160);
  commit();

  for (int round = 0; round < ROUNDS; round++) begin
    string what;
    what = $sformatf("release_meet round %0d", round);

    // Copy pairs in bank 0, backlog in the others
    set_pause_all('1);
    crowd_fill_begin();
    fill_bank_zero(periods, 1'b1);
    crowd_fill_end(what);
    cycles(100);

    // Releases and discards meeting at bank 0
    crowd_count_begin();
    for (int n = 0; n < periods + 20; n++) begin
      for (int p = 0; p < P; p++) begin
        frame_t frame;
        int unsigned len;
        len       = ($urandom % 5 == 0) ? 33 + $urandom % 96 : 27 + $urandom % 6;
        frame     = make_frame(p, $urandom % P, len, ERRORED_CLASS, PGS - 1);
        frame.err = 1'b1;
        frame.gap = 1;
        send(frame);
      end
    end
    pause_hold_only();
    wait_sources();
    wait_leads_out();
    crowd_count_end(what);

    set_pause_all('0);
    drain();
    for (int p = 0; p < P; p++) begin
      $display("INFO %s: ingress %0d s_axis_tready low %0d cycles, longest run %0d", what, p,
               walker_ready_low[p], chain_longest_low[p]);
`ifndef DTM_TB_GATE
      $display("INFO %s: ingress %0d discard-job queue peak %0d, full %0d cycles", what, p,
               chain_jobs_peak[p], chain_full_cycles[p]);
`endif
    end
    check_walker_run(what);

    // The model keeps walker frees in its band for WALKER_WINDOW cycles, so
    // the next fill waits them out. Its last lead frames meet the group's
    // shared limit, and a copy the model cannot decide there is never settled,
    // because no later frame of its flow follows.
    cycles(WALKER_WINDOW);
  end

  // Discard-job queues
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
// Stored reads and releases crowding bank 0
// =============================================================================

// Bank 0 is emptied below a paused backlog of the other banks, which stays
// for the whole test. The hold classes stay paused, and every later single
// writer finds bank 0 the least occupied until it has written that many cells.
task automatic empty_bank_zero(int unsigned periods, string what);
  set_pause_all('1);
  crowd_fill_begin();
  fill_bank_zero(periods, 1'b0);
  crowd_fill_end(what);
  pause_hold_only();
  wait_leads_out();
  cycles(100);
endtask

task automatic crowd_write_begin();
  src_rate_milli[0] = RATE_100G_MILLI / 2;
  crowd_count_begin();
endtask

task automatic crowd_write_end(string what);
  wait_sources();
  cycles(50);
  src_rate_milli[0] = SPEED_MILLI[sb.act.speed[0]] * src_load_pct[0] / 100;
  crowd_count_end(what);
endtask

// Every port must have sent each frame of the round once, unflagged
task automatic check_round_frames(string what, longint unsigned frames_before[MAX_PORTS],
                                  int unsigned expected[MAX_PORTS]);
  for (int p = 0; p < P; p++) begin
    if (mac_frames[p] - frames_before[p] != expected[p]) begin
      fail($sformatf("%s: egress %0d sent %0d frames, %0d were queued", what, p,
                     mac_frames[p] - frames_before[p], expected[p]));
    end
  end
endtask

// Each round ingress 0 writes stored frames for every port into the lead
// class at half rate, paused, so that nearly all their cells land in bank 0.
// Each port gets one long frame first, which one read engine follows cell by
// cell, and short frames behind it. The lead class is then released on every
// port in one cycle, and every port reads its next cells from bank 0 while
// its MAC takes them at line rate. EGR_CFG keeps its reset value. No frame
// may be flagged or end in an underrun.
task automatic test_stored_crowd();
  localparam int unsigned ROUNDS = 4;
  int unsigned long_cells;
  int unsigned short_frames;
  int unsigned periods;
  watchdog_limit = 800000;
  drain_limit    = 150000;
  long_cells     = 16;
  short_frames   = (P > 4) ? 2 : 4;
  periods        = P * (long_cells + 2 * short_frames);
  clear_stats();
  walker_watch_start();
  empty_bank_zero(periods, "stored_crowd fill");

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    what = $sformatf("stored_crowd round %0d", round);

    // Crowd frames, paused
    set_pause_all('1);
    crowd_write_begin();
    for (int p = 0; p < P; p++) begin
      int unsigned len;
      len = CELL_BYTES * (long_cells - 1) + 1 + $urandom % CELL_BYTES;
      send(make_frame(0, p, len, LEAD_CLASS, $urandom % LEAD_GROUP));
      for (int n = 0; n < short_frames; n++) begin
        len = CELL_BYTES + 1 + $urandom % CELL_BYTES;
        send(make_frame(0, p, len, LEAD_CLASS, $urandom % LEAD_GROUP));
      end
      queued[p] = 1 + short_frames;
      frames_before[p] = mac_frames[p];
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

// Each round ingress 0 writes one-cell copy pairs into the lead class of
// every port, paused, so that they land in bank 0. The lead class is then
// released on every port in one cycle while every ingress sends errored
// one-beat frames of 27 to 32 bytes at line rate, one every second cycle,
// whose cells take bank 0 first. Every port dequeues a copy every second
// cycle, the most its scheduler gives, and the reads of the two ports of a
// pair come close together, so the releases of bank 0 come at the highest
// rate the egress ports can make while the discard jobs meet them. Every job
// is one cell, so s_axis_tready must stay high.
task automatic test_release_meet_max();
  localparam int unsigned ROUNDS = 4;
  int unsigned pairs;
  int unsigned periods;
  watchdog_limit = 800000;
  drain_limit    = 150000;
  pairs          = (P > 4) ? 256 : 120;
  periods        = pairs;
  clear_stats();
  walker_watch_start();
  set_slice_desc_limit(320);
  set_port_desc_limit(160);
  commit();
  empty_bank_zero(periods, "release_meet_max fill");

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    int unsigned     errored;
    what = $sformatf("release_meet_max round %0d", round);

    // Copy pairs in bank 0, paused
    set_pause_all('1);
    for (int p = 0; p < P; p++) begin
      queued[p] = 0;
      frames_before[p] = mac_frames[p];
    end
    crowd_write_begin();
    for (int n = 0; n < pairs; n++) begin
      frame_t      lead;
      int unsigned dst;
      dst  = n % P;
      lead = bitmap_frame(0, (16'(1) << dst) | (16'(1) << ((dst + 1) % P)), 1 + $urandom % 26,
                          LEAD_CLASS, $urandom % (LEAD_GROUP + 1));
      lead.gap = 4;
      send(lead);
      queued[dst]++;
      queued[(dst + 1) % P]++;
    end
    crowd_write_end(what);

    // Releases and discards meeting at bank 0
    errored = 2 * pairs / P + 40;
    crowd_count_begin();
    for (int n = 0; n < errored; n++) begin
      for (int p = 0; p < P; p++) begin
        frame_t frame;
        frame     = make_frame(p, $urandom % P, 27 + $urandom % 6, ERRORED_CLASS, PGS - 1);
        frame.err = 1'b1;
        frame.gap = 1;
        send(frame);
      end
    end
    pause_hold_only();
    wait_sources();
    wait_leads_out();
    crowd_count_end(what);
    for (int p = 0; p < P; p++) begin
      $display("INFO %s: ingress %0d s_axis_tready low %0d cycles from cycle %0d", what, p,
               walker_ready_low[p], walker_first_low[p]);
    end
    check_walker_run(what);
    check_round_frames(what, frames_before, queued);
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

task automatic run_test_walker(string name, output bit found);
  found = 1'b1;
  case (name)
    "urgent_hold":  test_urgent_hold();
    "discard_fill": test_discard_fill();
    "chain_fill":   test_chain_fill();
    "urgent_crowd": test_urgent_crowd();
    "release_meet": test_release_meet();
    "stored_crowd": test_stored_crowd();
    "release_meet_max": test_release_meet_max();
    default:        run_test_release(name, found);
  endcase
endtask
