// =============================================================================
// dtm_tb_tests_lanes.svh : chain jobs of one port beside held walker jobs
// =============================================================================

// =============================================================================
// Fill and lane probes
// =============================================================================

// Kinds of the frames that ingress 0 writes in a fill, popped at each first
// cell, so every cell is counted in its bank by the kind of its frame
typedef enum int unsigned {
  LANE_BACKLOG,
  LANE_SPACER,
  LANE_DRAINED,
  LANE_KEPT,
  LANE_KINDS
} lane_kind_e;

bit              lane_fill = 1'b0;
lane_kind_e      lane_kinds     [$];
lane_kind_e      lane_kind;
longint unsigned lane_fill_cells[LANE_KINDS][MAX_PORTS];
longint unsigned lane_fill_stray;

// In the window the low cycles of s_axis_tready at the watched ingress, the
// banks of its cells and the bank of every egress read grant are recorded.
// Bank 0 reads are also counted from the release of the backlog.
bit              lane_watch    = 1'b0;
bit              lane_release  = 1'b0;
logic     [15:0] lane_blockers = '0;
int unsigned     lane_victim;
longint unsigned lane_low        [$];
longint unsigned lane_low_queued;
longint unsigned lane_cell_cycle [$];
int unsigned     lane_cell_bank  [$];
longint unsigned lane_cells      [MAX_PORTS];
longint unsigned lane_other_cells[MAX_PORTS];
longint unsigned lane_reads      [MAX_PORTS];
longint unsigned lane_read_cycles;

`ifndef DTM_TB_GATE
always @(posedge clk) begin
  if (rst_n && lane_fill && place_grant[0]) begin
    if (place_first[0]) lane_kind = (lane_kinds.size() != 0) ? lane_kinds.pop_front() : LANE_KINDS;
    if (lane_kind == LANE_KINDS) lane_fill_stray++;
    else lane_fill_cells[lane_kind][place_bank[0]]++;
  end
end

always @(posedge clk) begin
  if (rst_n && (lane_watch || lane_release)) begin
    bit bank_zero_read;
    if (lane_watch && !s_axis_tready[lane_victim]) begin
      lane_low.push_back(tb_cycle);
      if (chain_jobs[lane_victim] >= 2) lane_low_queued++;
    end
    if (lane_watch && place_grant[lane_victim]) begin
      lane_cell_cycle.push_back(tb_cycle);
      lane_cell_bank.push_back(place_bank[lane_victim]);
      lane_cells[place_bank[lane_victim]]++;
    end
    for (int p = 0; p < P; p++) begin
      if (lane_blockers[p] && place_grant[p]) lane_other_cells[place_bank[p]]++;
    end
    bank_zero_read = 1'b0;
    for (int p = 0; p < P; p++) begin
      for (int e = 0; e < 2; e++) begin
        if (head_req_valid[p][e] && head_req_gnt[p][e]) begin
          if (lane_watch) lane_reads[head_req_addr[p][e] >> row_w(CFG)]++;
          if ((head_req_addr[p][e] >> row_w(CFG)) == 0) bank_zero_read = 1'b1;
        end
      end
    end
    if (bank_zero_read) lane_read_cycles++;
  end
end
`endif

function automatic void lane_send(frame_t frame, lane_kind_e kind);
  frame.gap = 4;
  send(frame);
  lane_kinds.push_back(kind);
endfunction

task automatic lane_fill_begin();
  for (int k = 0; k < LANE_KINDS; k++) begin
    for (int b = 0; b < MAX_PORTS; b++) lane_fill_cells[k][b] = 0;
  end
  lane_kinds.delete();
  lane_fill_stray = 0;
  lane_fill       = 1'b1;
  crowd_fill_begin();
endtask

task automatic lane_fill_end(string what);
  crowd_fill_end(what);
  lane_fill = 1'b0;
  if (lane_fill_stray != 0 || lane_kinds.size() != 0) begin
    fail($sformatf("%s: %0d cells without a frame and %0d frames without cells, so a frame was dropped",
                   what, lane_fill_stray, lane_kinds.size()));
  end
endtask

// Cells of the kinds that stay in the buffer, per bank
function automatic longint unsigned lane_held(int unsigned bank);
  return lane_fill_cells[LANE_BACKLOG][bank] + lane_fill_cells[LANE_KEPT][bank];
endfunction

task automatic lane_watch_begin(int unsigned victim);
  lane_low.delete();
  lane_cell_cycle.delete();
  lane_cell_bank.delete();
  lane_low_queued  = 0;
  lane_read_cycles = 0;
  for (int b = 0; b < MAX_PORTS; b++) begin
    lane_cells[b] = 0;
    lane_reads[b] = 0;
  end
  lane_victim = victim;
  lane_watch  = 1'b1;
endtask

// Classes drained on the given ports, which then hold nothing of them
task automatic lane_drain_classes(logic [15:0] ports, logic [CLASSES-1:0] classes);
  for (int p = 0; p < P; p++) if (ports[p]) request_pause(p, ~classes);
  cycles(8);
  for (int p = 0; p < P; p++) if (ports[p]) wait_port_idle(p, 100000, classes);
  set_pause_all('1);
endtask

// =============================================================================
// Chain jobs of one port beside those of other sources held on bank 0
// =============================================================================

// A paused class holds one-cell multicast frames in bank 0, and once released
// it keeps bank 0 read in nearly every cycle, so a walker read of bank 0 is
// granted only when it falls due. Other job sources fill the walker with
// chains that wait for bank 0: ingresses 8 and 12 in the full build and the
// release jobs of bank 0 in the reduced build. The watched ingress then
// sends errored two-cell frames into banks that no egress port reads. The
// interface specification (Section 3.4) lets s_axis_tready fall only while a
// chain job of the port waits for a bank read, so the test fails on any low
// cycle of the watched ingress before its first cell in a bank read in the
// window.
//
// A first cell goes to the least-occupied bank, so bank 0 must hold more
// cells than the banks meant for the watched ingress. The fill writer puts
// cell n in bank n mod Banks, and the classes drained after the fill set the
// levels.
//
// In the full build nine egress ports read the backlog. Banks 1 to 4 are
// emptied, and spacer frames drained from bank 0 leave it below banks 5 to
// 15. Ingresses 8 and 12 send errored five-cell frames, whose first four
// cells take banks 1 to 4 and whose fifth is placed in bank 0, the
// least-occupied bank it may use. Their frames are longer than those of
// ingress 4 because two-cell frames would put both cells into banks 1 to 4,
// as those of ingress 4 are. The registers keep their reset values.
//
// In the reduced build the backlog starts with 20 two-cell multicast frames
// for egress ports 0 and 1, whose first cells lie in bank 0, while ports 2
// and 3 keep bank 0 busy with one-cell copies. Their 20 release jobs wait
// for bank 0 on the chains of bank 0 and behind them. Ingress 0 sends once
// the two-cell copies have left, so that no egress port reads banks 1 to 3.
// The shared pool, the lead-class queue shift and the descriptor limits are
// raised to hold the backlog.
task automatic test_walk_lane_block();
`ifdef DTM_TB_GATE
  fail("walk_lane_block needs the ingress and egress probes of the RTL build");
`else
  localparam int unsigned VICTIM_FRAMES = 24;
  localparam int unsigned BLOCKER_FRAMES = 40;
  localparam int unsigned MARGIN = 20;
  localparam int unsigned KEPT_CLASSES = 4;
  localparam int unsigned DRAINED_CLASS = 4;
  localparam int unsigned SPACER_CLASS = 5;
  string           what;
  bit              full;
  int unsigned     victim;
  int unsigned     low_banks;
  int unsigned     backlog;
  int unsigned     chains;
  int unsigned     spacers;
  int unsigned     periods;
  logic     [CLASSES-1:0] drained;
  logic     [15:0] readers;
  logic     [15:0] chain_readers;
  logic     [15:0] drainers;
  logic     [15:0] blockers;
  logic     [15:0] read_banks;
  longint unsigned frames_before[MAX_PORTS];
  longint unsigned deadline;
  longint unsigned release_cycle;
  longint unsigned window_begin;
  longint unsigned window_cycles;
  longint unsigned cutoff;
  int unsigned     clean_cells;
  longint unsigned faulty;
  longint unsigned first_faulty;
  longint unsigned run;
  longint unsigned longest;
  string           placed;
  string           reads;

  what           = "walk_lane_block";
  full           = (P > 4);
  watchdog_limit = 600000;
  drain_limit    = 150000;
  clear_stats();

  // Build plan
  if (full) begin
    victim        = 4;
    blockers      = (16'(1) << 8) | (16'(1) << 12);
    low_banks     = 4;
    backlog       = 200;
    chains        = 0;
    spacers       = 40;
    readers       = 16'h03FE;
    chain_readers = '0;
    drainers      = all_ports() & ~readers;
    drained       = CLASSES'((1 << DRAINED_CLASS) | (1 << SPACER_CLASS));
  end else begin
    victim        = 0;
    blockers      = '0;
    low_banks     = CFG.banks - 1;
    backlog       = 140;
    chains        = 20;
    spacers       = 0;
    readers       = all_ports();
    chain_readers = 16'h0003;
    drainers      = all_ports();
    drained       = HOLD_CLASSES;
    set_shared_size(CFG.banks * CFG.bank_rows - 64);
    set_class(LEAD_CLASS, 1'b0, 1'b0, 0);
    set_slice_desc_limit(448);
    set_port_desc_limit(224);
    commit();
  end
  periods = chains + backlog + spacers;

  // Fill
  set_pause_all('1);
  lane_fill_begin();
  for (int n = 0; n < periods; n++) begin
    int unsigned drainer;
    int unsigned hold_cells;
    int unsigned pg;
    drainer = n % P;
    while (!drainers[drainer]) drainer = (drainer + 1) % P;
    pg = $urandom % (PGS - 1);
    if (n < chains) begin
      lane_send(bitmap_frame(0, chain_readers, CELL_BYTES + 1 + $urandom % BEAT_BYTES, LEAD_CLASS,
                             pg), LANE_BACKLOG);
      hold_cells = CFG.banks - 2;
    end else if (spacers != 0 && n % (periods / spacers) == periods / spacers - 1) begin
      lane_send(make_frame(0, drainer, 1 + $urandom % BEAT_BYTES, SPACER_CLASS, pg), LANE_SPACER);
      hold_cells = CFG.banks - 1;
    end else begin
      lane_send(bitmap_frame(0, readers, 1 + $urandom % BEAT_BYTES, LEAD_CLASS, pg), LANE_BACKLOG);
      hold_cells = CFG.banks - 1;
    end
    if (full) begin
      lane_send(make_frame(0, drainer, CELL_BYTES * (low_banks - 1) + 1 + $urandom % CELL_BYTES,
                           DRAINED_CLASS, $urandom % (PGS - 1)), LANE_DRAINED);
      lane_send(make_frame(0, n % P, CELL_BYTES * (hold_cells - low_banks - 1) + 1 +
                           $urandom % CELL_BYTES, $urandom % KEPT_CLASSES, $urandom % (PGS - 1)),
                LANE_KEPT);
    end else begin
      lane_send(make_frame(0, drainer, CELL_BYTES * (hold_cells - 1) + 1 + $urandom % CELL_BYTES,
                           $urandom % LEAD_CLASS, $urandom % (PGS - 1)), LANE_DRAINED);
    end
  end
  lane_fill_end($sformatf("%s fill", what));

  // Drained classes leave bank 0 between the low and the kept banks
  lane_drain_classes(drainers, drained);
  begin
    longint unsigned low_max;
    longint unsigned high_min;
    low_max  = 0;
    high_min = '1;
    for (int b = 1; b <= low_banks; b++) if (lane_held(b) > low_max) low_max = lane_held(b);
    for (int b = low_banks + 1; b < CFG.banks; b++) begin
      if (lane_held(b) < high_min) high_min = lane_held(b);
    end
    $display("INFO %s: after the fill bank 0 holds %0d cells, banks 1 to %0d at most %0d, the others at least %0d",
             what, lane_held(0), low_banks, low_max, (low_banks + 1 < CFG.banks) ? high_min : 0);
    if (lane_fill_cells[LANE_BACKLOG][0] != chains + backlog ||
        low_max + MARGIN > lane_held(0) ||
        (low_banks + 1 < CFG.banks && lane_held(0) + MARGIN > high_min)) begin
      fail($sformatf("%s: fill placed %0d of %0d backlog frames in bank 0, bank 0 holds %0d, low banks at most %0d, so the levels were not reached",
                     what, lane_fill_cells[LANE_BACKLOG][0], chains + backlog, lane_held(0),
                     low_max));
    end
  end

  // Release of the backlog
  for (int p = 0; p < MAX_PORTS; p++) frames_before[p] = mac_frames[p];
  walker_watch_start();
  for (int b = 0; b < MAX_PORTS; b++) lane_other_cells[b] = 0;
  lane_blockers    = blockers;
  lane_read_cycles = 0;
  lane_release     = 1'b1;
  release_cycle    = tb_cycle;
  pause_hold_only();

  // Other sources held on bank 0
  deadline = tb_cycle + 5000;
  if (full) begin
    for (int n = 0; n < BLOCKER_FRAMES; n++) begin
      for (int p = 0; p < P; p++) begin
        frame_t frame;
        if (!blockers[p]) continue;
        frame     = make_frame(p, (p + 2) % P, CELL_BYTES * low_banks + 1 + $urandom % CELL_BYTES,
                               ERRORED_CLASS, PGS - 1);
        frame.err = 1'b1;
        send(frame);
      end
    end
    for (int p = 0; p < P; p++) begin
      while (blockers[p] && walker_ready_low[p] == 0) begin
        @(posedge clk);
        if (tb_cycle > deadline) begin
          fail($sformatf("%s: s_axis_tready[%0d] stayed high, so its chains never filled",
                         what, p));
        end
      end
    end
    cycles(100);
  end else begin
    // The two-cell copies are read first, and their releases wait for bank 0
    for (int p = 0; p < P; p++) begin
      while (chain_readers[p] && mac_frames[p] < frames_before[p] + chains) begin
        @(posedge clk);
        if (tb_cycle > deadline) fail($sformatf("%s: egress %0d did not send its two-cell copies",
                                                what, p));
      end
    end
    cycles(20);
  end

  // Errored two-cell frames of the watched ingress
  $display("INFO %s: bank 0 read by egress ports in %0d of the %0d cycles from the release",
           what, lane_read_cycles, tb_cycle - release_cycle);
  lane_release = 1'b0;
  chain_watch_start();
  lane_watch_begin(victim);
  window_begin = tb_cycle;
  for (int n = 0; n < VICTIM_FRAMES; n++) begin
    frame_t frame;
    frame     = make_frame(victim, (victim + 2) % P, CELL_BYTES + 1 + $urandom % BEAT_BYTES,
                           ERRORED_CLASS, PGS - 1);
    frame.err = 1'b1;
    send(frame);
  end
  deadline = tb_cycle + 20000;
  while (src_queue[victim].size() != 0 || src_active[victim] || chain_jobs[victim] != 0) begin
    @(posedge clk);
    if (tb_cycle > deadline) fail($sformatf("%s: ingress %0d did not hand over its chain jobs",
                                            what, victim));
  end
  cycles(8);
  lane_watch    = 1'b0;
  window_cycles = tb_cycle - window_begin;

  // Banks read in the window and the placement of the watched cells
  read_banks = '0;
  placed     = "";
  reads      = "";
  for (int b = 0; b < CFG.banks; b++) begin
    if (lane_reads[b] != 0) begin
      read_banks[b] = 1'b1;
      reads = {reads, $sformatf(" %0d:%0d", b, lane_reads[b])};
    end
    if (lane_cells[b] != 0) placed = {placed, $sformatf(" %0d:%0d", b, lane_cells[b])};
  end
  $display("INFO %s: ingress %0d cells per bank%s", what, victim, placed);
  $display("INFO %s: egress read grants per bank in the window%s, bank 0 read in %0d of %0d cycles",
           what, reads, lane_read_cycles, window_cycles);
  placed = "";
  for (int b = 0; b < CFG.banks; b++) begin
    if (lane_other_cells[b] != 0) begin
      placed = {placed, $sformatf(" %0d:%0d", b, lane_other_cells[b])};
    end
  end
  for (int p = 0; p < P; p++) begin
    if (blockers[p]) begin
      $display("INFO %s: ingress %0d s_axis_tready low %0d cycles", what, p, walker_ready_low[p]);
    end
  end
  if (blockers != 0) begin
    $display("INFO %s: cells of the other ingresses per bank%s", what, placed);
  end

  // Low cycles before the first watched cell in a read bank
  cutoff      = '1;
  clean_cells = 0;
  for (int k = 0; k < lane_cell_bank.size() && cutoff == '1; k++) begin
    if (read_banks[lane_cell_bank[k]]) cutoff = lane_cell_cycle[k];
    else clean_cells++;
  end
  faulty       = 0;
  first_faulty = 0;
  run          = 0;
  longest      = 0;
  for (int k = 0; k < lane_low.size(); k++) begin
    run = (k != 0 && lane_low[k] == lane_low[k-1] + 1) ? run + 1 : 1;
    if (run > longest) longest = run;
    if (lane_low[k] < cutoff) begin
      if (faulty == 0) first_faulty = lane_low[k];
      faulty++;
    end
  end
  $display("INFO %s: s_axis_tready[%0d] low %0d of %0d cycles from cycle %0d, longest run %0d, %0d with two chain jobs queued",
           what, victim, lane_low.size(), window_cycles, window_begin, longest, lane_low_queued);
  if (cutoff == '1) begin
    $display("INFO %s: no cell of ingress %0d lay in a bank read by an egress port", what, victim);
  end else begin
    $display("INFO %s: ingress %0d wrote %0d cells before its first in a read bank at cycle %0d",
             what, victim, clean_cells, cutoff);
  end
  $display("RESULT %s.ready_low_unread %0d target 0", what, faulty);
  if (chain_probe_errors[victim] != 0) begin
    fail($sformatf("%s: discard-job count of ingress %0d disagreed with walk_valid in %0d cycles",
                   what, victim, chain_probe_errors[victim]));
  end

  // Two chain jobs outside the read banks fill the walk FIFO of the ingress
  if (clean_cells < 4) begin
    fail($sformatf("%s: ingress %0d wrote only %0d cells before one in a read bank, so the case was not reached",
                   what, victim, clean_cells));
  end

  // Verdict after the drain, so the counters are checked as well
  walker_watch = 1'b0;
  chain_watch  = 1'b0;
  set_pause_all('0);
  drain();
  restore_defaults();
  if (faulty != 0) begin
    check_counters();
    fail($sformatf("%s: s_axis_tready[%0d] low for %0d cycles from cycle %0d while none of its cells lay in a bank read by an egress port",
                   what, victim, faulty, first_faulty));
  end
  finish_pass();
`endif
endtask

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_test_lanes(string name, output bit found);
  found = 1'b1;
  case (name)
    "walk_lane_block": test_walk_lane_block();
    default:           run_test_source(name, found);
  endcase
endtask
