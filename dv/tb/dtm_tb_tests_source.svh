// =============================================================================
// dtm_tb_tests_source.svh : walker jobs of each ingress and release source
// =============================================================================

// =============================================================================
// Deferred checks
// =============================================================================

// Every check is counted, and a failed one is kept until the figures of the
// run are printed, so one run shows every fault.
int unsigned source_checks;
string       source_faults[$];

function automatic void source_begin();
  source_checks = 0;
  source_faults.delete();
endfunction

function automatic void source_check(bit ok, string message);
  source_checks++;
  if (ok) return;
  if (source_faults.size() < 20) $display("ERROR %s", message);
  source_faults.push_back(message);
endfunction

// The counters are compared against the model before a failing verdict as
// well, so a fault in them is not hidden behind the first one.
task automatic source_verdict(string what, string note);
  $display("INFO %s: %0d checks, %0d failed", what, source_checks, source_faults.size());
  if (source_faults.size() != 0) begin
    check_counters();
    fail($sformatf("%0d of %0d checks failed, the first: %s", source_faults.size(), source_checks,
                   source_faults[0]));
  end
  finish_pass(note);
endtask

// =============================================================================
// Watched ingress ports and bank 0 reads
// =============================================================================

bit              source_watch   = 1'b0;
bit              source_release = 1'b0;
logic     [15:0] source_ports   = '0;
longint unsigned source_low       [MAX_PORTS][$];
longint unsigned source_low_queued[MAX_PORTS];
longint unsigned source_cell_cycle[MAX_PORTS][$];
int unsigned     source_cell_bank [MAX_PORTS][$];
longint unsigned source_reads     [MAX_PORTS];
longint unsigned source_busy_cycles;
longint unsigned source_open_cycles;
longint unsigned source_first_read;

// From the first egress read grant of bank 0 after the release every cycle
// without one is counted as open, because only in such a cycle can the
// walker read bank 0, and no release job of bank 0 exists before a copy was
// read there. In the window the low cycles of s_axis_tready of the watched
// ports, the bank of each of their cells and the bank of every egress read
// grant are recorded as well.
`ifndef DTM_TB_GATE
always @(posedge clk) begin
  if (rst_n && (source_watch || source_release)) begin
    bit bank_zero_read;
    bank_zero_read = 1'b0;
    for (int p = 0; p < P; p++) begin
      for (int e = 0; e < 2; e++) begin
        if (head_req_valid[p][e] && head_req_gnt[p][e]) begin
          int unsigned bank;
          bank = head_req_addr[p][e] >> row_w(CFG);
          if (source_watch) source_reads[bank]++;
          if (bank == 0) bank_zero_read = 1'b1;
        end
      end
    end
    if (source_release && bank_zero_read && source_first_read == 0) source_first_read = tb_cycle;
    if (source_release && !bank_zero_read && source_first_read != 0) source_open_cycles++;
    if (source_watch && bank_zero_read) source_busy_cycles++;

    for (int p = 0; p < P; p++) begin
      if (!source_ports[p]) continue;
      if (place_grant[p]) begin
        source_cell_cycle[p].push_back(tb_cycle);
        source_cell_bank[p].push_back(place_bank[p]);
      end
      if (source_watch && !s_axis_tready[p]) begin
        source_low[p].push_back(tb_cycle);
        if (chain_jobs[p] >= 2) source_low_queued[p]++;
      end
    end
  end
end
`endif

task automatic source_release_begin(logic [15:0] ports);
  for (int p = 0; p < MAX_PORTS; p++) begin
    source_low[p].delete();
    source_cell_cycle[p].delete();
    source_cell_bank[p].delete();
    source_low_queued[p] = 0;
    source_reads[p]      = 0;
  end
  source_busy_cycles = 0;
  source_open_cycles = 0;
  source_first_read  = 0;
  source_ports       = ports;
  source_release     = 1'b1;
endtask

// Cells placed before the window are dropped, so a watched port counts only
// the cells it wrote inside it
task automatic source_window_begin(logic [15:0] ports);
  for (int p = 0; p < MAX_PORTS; p++) begin
    if (!ports[p]) continue;
    source_cell_cycle[p].delete();
    source_cell_bank[p].delete();
  end
  for (int b = 0; b < MAX_PORTS; b++) source_reads[b] = 0;
  source_busy_cycles = 0;
  source_watch       = 1'b1;
endtask

function automatic logic [15:0] source_read_banks(output string reads);
  logic [15:0] banks;
  banks = '0;
  reads = "";
  for (int b = 0; b < CFG.banks; b++) begin
    if (source_reads[b] == 0) continue;
    banks[b] = 1'b1;
    reads    = {reads, $sformatf(" %0d:%0d", b, source_reads[b])};
  end
  return banks;
endfunction

function automatic string source_bank_list(int unsigned p);
  longint unsigned count[MAX_PORTS];
  string           text;
  for (int b = 0; b < MAX_PORTS; b++) count[b] = 0;
  foreach (source_cell_bank[p][k]) count[source_cell_bank[p][k]]++;
  text = "";
  for (int b = 0; b < CFG.banks; b++) if (count[b] != 0) text = {text, $sformatf(" %0d:%0d", b, count[b])};
  return text;
endfunction

function automatic longint unsigned source_cells_in(int unsigned p, int unsigned bank);
  longint unsigned count;
  count = 0;
  foreach (source_cell_bank[p][k]) if (source_cell_bank[p][k] == bank) count++;
  return count;
endfunction

// Low cycles of a watched port before its first cell in a bank read by an
// egress port in the window. Section 3.4 of the interface specification
// allows none of them.
function automatic void source_unread_lows(int unsigned p, logic [15:0] read_banks,
                                           output int unsigned clean_cells,
                                           output longint unsigned cutoff,
                                           output longint unsigned faulty,
                                           output longint unsigned first_faulty,
                                           output longint unsigned longest);
  longint unsigned run;
  cutoff      = '1;
  clean_cells = 0;
  for (int k = 0; k < source_cell_bank[p].size() && cutoff == '1; k++) begin
    if (read_banks[source_cell_bank[p][k]]) cutoff = source_cell_cycle[p][k];
    else clean_cells++;
  end
  faulty       = 0;
  first_faulty = 0;
  run          = 0;
  longest      = 0;
  for (int k = 0; k < source_low[p].size(); k++) begin
    run = (k != 0 && source_low[p][k] == source_low[p][k-1] + 1) ? run + 1 : 1;
    if (run > longest) longest = run;
    if (source_low[p][k] < cutoff) begin
      if (faulty == 0) first_faulty = source_low[p][k];
      faulty++;
    end
  end
endfunction

// =============================================================================
// Traffic helpers
// =============================================================================

function automatic frame_t source_errored(int unsigned src, int unsigned dst, int unsigned cells,
                                          int unsigned tail_bytes);
  frame_t frame;
  frame     = make_frame(src, dst, CELL_BYTES * (cells - 1) + 1 + $urandom % tail_bytes,
                         ERRORED_CLASS, PGS - 1);
  frame.err = 1'b1;
  return frame;
endfunction

task automatic source_rates_restore();
  for (int p = 0; p < P; p++) begin
    src_rate_milli[p] = SPEED_MILLI[sb.act.speed[p]] * src_load_pct[p] / 100;
  end
endtask

task automatic source_free_cells(string what, longint unsigned start, int unsigned limit,
                                 output longint unsigned waited);
  logic [31:0] value;
  forever begin
    read_reg(REG_FREE_CELLS, value);
    if (value == TOTAL_CELLS || tb_cycle > start + limit) break;
    cycles(16);
  end
  waited = tb_cycle - start;
  source_check(value == TOTAL_CELLS,
               $sformatf("%s: FREE_CELLS read %0d %0d cycles after the last frame, expected %0d",
                         what, value, waited, TOTAL_CELLS));
endtask

// Underrun and flag checks of every egress port once the traffic is out
task automatic source_egress_checks(string what);
  logic [31:0] word;
  for (int p = 0; p < P; p++) begin
    source_check(walker_underrun_beats[p] == 0,
                 $sformatf("%s: egress %0d sent %0d underrun beats", what, p,
                           walker_underrun_beats[p]));
    source_check(mac_flagged[p] == 0,
                 $sformatf("%s: egress %0d flagged %0d frames", what, p, mac_flagged[p]));
    read_reg(reg_stat(p, OFS_TX_UNDERRUN), word);
    source_check(word == 0, $sformatf("%s: TX_UNDERRUN[%0d] read %0d", what, p, word));
    read_reg(reg_stat(p, OFS_TX_ERR), word);
    source_check(word == 0, $sformatf("%s: TX_ERR[%0d] read %0d", what, p, word));
  end
  read_reg(REG_INT_STATUS, word);
  source_check(!word[3], $sformatf("%s: INT_STATUS bit 3 (underrun) set", what));
endtask

// =============================================================================
// Fill around a busy bank 0
// =============================================================================

// Two-cell copies go to the chain readers in pairs, taken in turn
function automatic logic [15:0] source_chain_pair(logic [15:0] chain_readers, int unsigned n);
  int unsigned ports[$];
  int unsigned pair;
  for (int p = 0; p < P; p++) if (chain_readers[p]) ports.push_back(p);
  pair = n % (ports.size() / 2);
  return (16'(1) << ports[2*pair]) | (16'(1) << ports[2*pair+1]);
endfunction

// Ingress 0 writes one period per lead frame. A period holds the lead frame
// in bank 0 (a two-cell copy for a pair of chain readers, a one-cell copy for
// the readers, or a one-cell spacer), a drained frame over banks 1 to low_banks
// and a kept frame over the other banks. Once the drained frames and spacers
// are gone, bank 0 holds the backlog and the first cells of the two-cell
// copies, and the kept banks one cell per period. The second cells of the
// copies are placed by the offers rather than by occupancy (architecture,
// Section 4.4), so they fall into other banks. The spacers set bank 0 below
// the kept banks, and are spread evenly behind the two-cell copies.
localparam int unsigned SOURCE_KEPT_CLASSES = 4;
localparam int unsigned SOURCE_DRAINED_CLASS = 4;
localparam int unsigned SOURCE_SPACER_CLASS = 5;
localparam int unsigned SOURCE_MARGIN = 20;

task automatic source_fill(string what, int unsigned chains, logic [15:0] chain_readers,
                           int unsigned backlog, logic [15:0] readers, int unsigned spacers,
                           int unsigned low_banks, logic [15:0] drainers);
  int unsigned rest;
  int unsigned periods;
  rest    = backlog + spacers;
  periods = chains + rest;

  // Periods
  set_pause_all('1);
  lane_fill_begin();
  for (int n = 0; n < periods; n++) begin
    int unsigned drainer;
    int unsigned lead_cells;
    int unsigned kept_cells;
    int unsigned m;
    drainer = n % P;
    while (!drainers[drainer]) drainer = (drainer + 1) % P;
    m = n - chains;
    if (n < chains) begin
      lane_send(bitmap_frame(0, source_chain_pair(chain_readers, n),
                             CELL_BYTES + 1 + $urandom % BEAT_BYTES, LEAD_CLASS,
                             $urandom % (PGS - 1)), LANE_BACKLOG);
      lead_cells = 2;
    end else if (spacers != 0 && ((m + 1) * spacers) / rest != (m * spacers) / rest) begin
      lane_send(make_frame(0, drainer, 1 + $urandom % BEAT_BYTES, SOURCE_SPACER_CLASS,
                           $urandom % (PGS - 1)), LANE_SPACER);
      lead_cells = 1;
    end else begin
      lane_send(bitmap_frame(0, readers, 1 + $urandom % BEAT_BYTES, LEAD_CLASS,
                             $urandom % (PGS - 1)), LANE_BACKLOG);
      lead_cells = 1;
    end
    lane_send(make_frame(0, drainer, CELL_BYTES * (low_banks - lead_cells) + 1 +
                         $urandom % CELL_BYTES, SOURCE_DRAINED_CLASS, $urandom % (PGS - 1)),
              LANE_DRAINED);
    kept_cells = CFG.banks - 1 - low_banks;
    if (kept_cells != 0) begin
      lane_send(make_frame(0, n % P, CELL_BYTES * (kept_cells - 1) + 1 + $urandom % CELL_BYTES,
                           $urandom % SOURCE_KEPT_CLASSES, $urandom % (PGS - 1)), LANE_KEPT);
    end
  end
  lane_fill_end($sformatf("%s fill", what));

  // Levels once the drained classes are out
  lane_drain_classes(drainers, CLASSES'((1 << SOURCE_DRAINED_CLASS) | (1 << SOURCE_SPACER_CLASS)));
  begin
    longint unsigned low_max;
    longint unsigned high_min;
    string           seconds;
    low_max  = 0;
    high_min = '1;
    seconds  = "";
    for (int b = 1; b <= low_banks; b++) if (lane_held(b) > low_max) low_max = lane_held(b);
    for (int b = low_banks + 1; b < CFG.banks; b++) begin
      if (lane_held(b) < high_min) high_min = lane_held(b);
    end
    for (int b = 1; b < CFG.banks; b++) begin
      if (lane_fill_cells[LANE_BACKLOG][b] != 0) begin
        seconds = {seconds, $sformatf(" %0d:%0d", b, lane_fill_cells[LANE_BACKLOG][b])};
      end
    end
    $display("INFO %s: after the fill bank 0 holds %0d cells, banks 1 to %0d at most %0d, the others at least %0d",
             what, lane_held(0), low_banks, low_max, (low_banks + 1 < CFG.banks) ? high_min : 0);
    if (chains != 0) begin
      $display("INFO %s: second cells of the two-cell copies per bank%s", what, seconds);
    end
    if (lane_fill_cells[LANE_BACKLOG][0] != chains + backlog ||
        low_max + SOURCE_MARGIN > lane_held(0) ||
        (low_banks + 1 < CFG.banks && lane_held(0) + SOURCE_MARGIN > high_min)) begin
      fail($sformatf("%s: fill placed %0d of %0d backlog cells in bank 0, bank 0 holds %0d, low banks at most %0d, so the levels were not reached",
                     what, lane_fill_cells[LANE_BACKLOG][0], chains + backlog, lane_held(0),
                     low_max));
    end
  end
endtask

// The reduced build holds the backlog only with the shared pool, the
// lead-class queue shift and the descriptor limits raised
task automatic source_reduced_limits();
  set_shared_size(CFG.banks * CFG.bank_rows - 64);
  set_class(LEAD_CLASS, 1'b0, 1'b0, 0);
  set_slice_desc_limit(448);
  set_port_desc_limit(224);
  commit();
endtask

// =============================================================================
// Walker rate with every job source on its own
// =============================================================================

// Every ingress sends errored frames of 2 cells (129 to 160 bytes, 5 beats),
// then of 3 cells (257 to 288 bytes, 9 beats), at one beat per cycle into an
// empty buffer with no egress traffic. First beats are 5 or 9 cycles apart,
// above the 2 of Section 3.4 of the interface specification, and no chain
// job waits for an urgent read, so s_axis_tready must be high in every cycle.
// Every frame must be admitted, so that each becomes a chain job, none may
// leave, and FREE_CELLS must return to the whole buffer.
task automatic test_walk_source_rate();
`ifdef DTM_TB_GATE
  fail("walk_source_rate needs the ingress probes of the RTL build");
`else
  localparam int unsigned FRAMES = 300;
  localparam int unsigned FREE_LIMIT = 1000;
  int unsigned     phase_cells[2] = '{2, 3};
  string           what;
  longint unsigned total_frames;
  watchdog_limit = 400000;
  drain_limit    = 100000;
  clear_stats();
  source_begin();
  total_frames = 0;

  for (int phase = 0; phase < 2; phase++) begin
    int unsigned     cells;
    longint unsigned rx_err_before [MAX_PORTS];
    longint unsigned rx_drop_before[MAX_PORTS];
    longint unsigned sent_before   [MAX_PORTS];
    longint unsigned mac_before    [MAX_PORTS];
    longint unsigned start;
    longint unsigned last_frame;
    longint unsigned waited;
    longint unsigned low_total;
    cells = phase_cells[phase];
    what  = $sformatf("walk_source_rate %0d-cell", cells);

    // Counters before the phase
    for (int p = 0; p < P; p++) begin
      read_counter64(reg_stat(p, OFS_RX_ERR), rx_err_before[p]);
      read_counter64(reg_stat(p, OFS_RX_DROP), rx_drop_before[p]);
      sent_before[p] = src_frames_sent[p];
      mac_before[p]  = mac_frames[p];
    end

    // Errored frames at one beat per cycle on every port
    walker_watch_start();
    chain_watch_start();
    for (int p = 0; p < P; p++) begin
      src_stall_cycles[p] = 0;
      offer_every_cycle(p);
    end
    start = tb_cycle;
    for (int n = 0; n < FRAMES; n++) begin
      for (int p = 0; p < P; p++) begin
        frame_t frame;
        frame     = source_errored(p, $urandom % P, cells, BEAT_BYTES);
        frame.gap = (n == 0) ? $urandom % 5 : 0;
        send(frame);
      end
    end
    wait_sources();
    last_frame = tb_cycle;
    cycles(16);
    walker_watch = 1'b0;
    chain_watch  = 1'b0;
    source_rates_restore();
    source_free_cells(what, last_frame, FREE_LIMIT, waited);

    // Figures
    low_total = 0;
    for (int p = 0; p < P; p++) begin
      longint unsigned rx_err;
      longint unsigned rx_drop;
      longint unsigned sent;
      read_counter64(reg_stat(p, OFS_RX_ERR), rx_err);
      read_counter64(reg_stat(p, OFS_RX_DROP), rx_drop);
      sent = src_frames_sent[p] - sent_before[p];
      low_total += walker_ready_low[p];
      $display("INFO %s: ingress %0d sent %0d frames, RX_ERR +%0d, RX_DROP +%0d, s_axis_tready low %0d cycles, beats held off %0d, discard-job queue peak %0d, two jobs queued %0d cycles",
               what, p, sent, rx_err - rx_err_before[p], rx_drop - rx_drop_before[p],
               walker_ready_low[p], src_stall_cycles[p], chain_jobs_peak[p],
               chain_full_cycles[p]);

      source_check(walker_ready_low[p] == 0,
                   $sformatf("%s: s_axis_tready[%0d] low for %0d cycles from cycle %0d", what, p,
                             walker_ready_low[p], walker_first_low[p]));
      source_check(src_stall_cycles[p] == 0,
                   $sformatf("%s: ingress %0d held a beat off for %0d cycles", what, p,
                             src_stall_cycles[p]));
      source_check(sent == FRAMES, $sformatf("%s: ingress %0d sent %0d of %0d frames", what, p,
                                             sent, FRAMES));
      source_check(rx_err - rx_err_before[p] == FRAMES && rx_drop == rx_drop_before[p],
                   $sformatf("%s: ingress %0d counted %0d errored and %0d dropped of %0d frames, so not every frame became a chain job",
                             what, p, rx_err - rx_err_before[p], rx_drop - rx_drop_before[p],
                             FRAMES));
      source_check(mac_frames[p] == mac_before[p],
                   $sformatf("%s: egress %0d sent %0d frames", what, p,
                             mac_frames[p] - mac_before[p]));
      source_check(chain_probe_errors[p] == 0,
                   $sformatf("%s: discard-job count of ingress %0d disagreed with walk_valid in %0d cycles",
                             what, p, chain_probe_errors[p]));
      total_frames += sent;
    end
    $display("INFO %s: %0d frames per port in %0d cycles, s_axis_tready low %0d port cycles, FREE_CELLS whole %0d cycles after the last frame",
             what, FRAMES, last_frame - start, low_total, waited);
    $display("RESULT %s.ready_low %0d target 0", what, low_total);

    // The model holds walker frees in its band for WALKER_WINDOW cycles
    cycles(WALKER_WINDOW);
  end

  source_egress_checks("walk_source_rate");
  source_verdict("walk_source_rate", $sformatf("%0d errored frames", total_frames));
`endif
endtask

// =============================================================================
// Walker rate behind runs of falling length
// =============================================================================

// Every frame has the shortest length for its cell count (128(n-1)+1 bytes,
// 4n-3 beats), and each cell count is the least whose job, at 4n-1 cycles
// (architecture, Section 4.6), is still being freed when every later frame of
// the run has been handed over. A run so keeps all its jobs in the walker at
// once. The tail run
// appends two-cell frames, whose jobs take 7 cycles against one every 5, and
// the jumbo run puts a 9,216-byte frame ahead of the plain run.
localparam int unsigned SOURCE_RUN_LENGTH = 7;
localparam int unsigned SOURCE_RUN_CELLS[SOURCE_RUN_LENGTH] = '{41, 21, 11, 6, 3, 2, 2};
localparam int unsigned SOURCE_RUNS = 9;
localparam int unsigned SOURCE_TAIL_FRAMES = 24;

typedef enum {
  RUN_PLAIN,
  RUN_TAIL,
  RUN_JUMBO
} source_run_e;

function automatic source_run_e source_run_kind(int unsigned run);
  if (run == SOURCE_RUNS / 3) return RUN_JUMBO;
  if (run == 2 * SOURCE_RUNS / 3) return RUN_TAIL;
  return RUN_PLAIN;
endfunction

// Each port sends to its own egress queue, so that the queue threshold of
// Section 6.2 sees the cells of one port only and admits every frame.
function automatic frame_t source_discarded(int unsigned src, int unsigned bytes);
  frame_t frame;
  frame     = make_frame(src, (src + 1) % P, bytes, ERRORED_CLASS, PGS - 1);
  frame.err = 1'b1;
  return frame;
endfunction

function automatic int unsigned source_send_run(int unsigned p, source_run_e kind, int unsigned gap);
  int unsigned cells[$];
  int unsigned frames;
  frames = 0;
  for (int k = 0; k < SOURCE_RUN_LENGTH; k++) begin
    if (kind == RUN_TAIL && k >= SOURCE_RUN_LENGTH - 2) break;
    cells.push_back(SOURCE_RUN_CELLS[k]);
  end
  if (kind == RUN_TAIL) for (int k = 0; k < SOURCE_TAIL_FRAMES; k++) cells.push_back(2);

  if (kind == RUN_JUMBO) begin
    frame_t frame;
    frame     = source_discarded(p, MAX_FRAME);
    frame.gap = gap;
    send(frame);
    gap = 0;
    frames++;
  end
  foreach (cells[k]) begin
    frame_t frame;
    frame     = source_discarded(p, CELL_BYTES * (cells[k] - 1) + 1);
    frame.gap = gap;
    send(frame);
    gap = 0;
    frames++;
  end
  return frames;
endfunction

// One phase of runs from the senders, checked on every port
task automatic source_lengths_phase(string what, logic [15:0] senders);
  localparam int unsigned FREE_LIMIT = 1000;
  longint unsigned rx_err_before [MAX_PORTS];
  longint unsigned rx_drop_before[MAX_PORTS];
  longint unsigned sent_before   [MAX_PORTS];
  longint unsigned mac_before    [MAX_PORTS];
  longint unsigned frames        [MAX_PORTS];
  longint unsigned start;
  longint unsigned last_frame;
  longint unsigned waited;
  longint unsigned low_total;
  int              queue_peak;

  // Counters before the phase
  for (int p = 0; p < P; p++) begin
    read_counter64(reg_stat(p, OFS_RX_ERR), rx_err_before[p]);
    read_counter64(reg_stat(p, OFS_RX_DROP), rx_drop_before[p]);
    sent_before[p] = src_frames_sent[p];
    mac_before[p]  = mac_frames[p];
    frames[p]      = 0;
  end

  // Runs at one beat per cycle
  walker_watch_start();
  chain_watch_start();
  for (int p = 0; p < P; p++) begin
    src_stall_cycles[p] = 0;
    if (senders[p]) offer_every_cycle(p);
  end
  start = tb_cycle;
  for (int p = 0; p < P; p++) begin
    if (!senders[p]) continue;
    for (int run = 0; run < SOURCE_RUNS; run++) begin
      frames[p] += source_send_run(p, source_run_kind(run), (run == 0) ? $urandom % 5 : 0);
    end
  end
  wait_sources();
  last_frame = tb_cycle;
  cycles(16);
  walker_watch = 1'b0;
  chain_watch  = 1'b0;
  source_rates_restore();
  source_free_cells(what, last_frame, FREE_LIMIT, waited);

  // Figures and checks per port
  low_total  = 0;
  queue_peak = 0;
  for (int p = 0; p < P; p++) begin
    longint unsigned rx_err;
    longint unsigned rx_drop;
    longint unsigned sent;
    read_counter64(reg_stat(p, OFS_RX_ERR), rx_err);
    read_counter64(reg_stat(p, OFS_RX_DROP), rx_drop);
    sent = src_frames_sent[p] - sent_before[p];
    low_total += walker_ready_low[p];
    if (chain_jobs_peak[p] > queue_peak) queue_peak = chain_jobs_peak[p];
    $display("INFO %s: ingress %0d sent %0d frames, RX_ERR +%0d, RX_DROP +%0d, s_axis_tready low %0d cycles, longest run %0d, beats held off %0d, discard-job queue peak %0d, two jobs queued %0d cycles",
             what, p, sent, rx_err - rx_err_before[p], rx_drop - rx_drop_before[p],
             walker_ready_low[p], chain_longest_low[p], src_stall_cycles[p], chain_jobs_peak[p],
             chain_full_cycles[p]);

    source_check(walker_ready_low[p] == 0,
                 $sformatf("%s: s_axis_tready[%0d] low for %0d cycles from cycle %0d, %0d of them with two discard jobs queued",
                           what, p, walker_ready_low[p], walker_first_low[p],
                           chain_full_cycles[p]));
    source_check(src_stall_cycles[p] == 0,
                 $sformatf("%s: ingress %0d held a beat off for %0d cycles", what, p,
                           src_stall_cycles[p]));
    source_check(sent == frames[p], $sformatf("%s: ingress %0d sent %0d of %0d frames", what, p,
                                              sent, frames[p]));
    source_check(rx_err - rx_err_before[p] == frames[p] && rx_drop == rx_drop_before[p],
                 $sformatf("%s: ingress %0d counted %0d errored and %0d dropped of %0d frames",
                           what, p, rx_err - rx_err_before[p], rx_drop - rx_drop_before[p],
                           frames[p]));
    source_check(mac_frames[p] == mac_before[p],
                 $sformatf("%s: egress %0d sent %0d frames", what, p,
                           mac_frames[p] - mac_before[p]));
    source_check(chain_probe_errors[p] == 0,
                 $sformatf("%s: discard-job count of ingress %0d disagreed with walk_valid in %0d cycles",
                           what, p, chain_probe_errors[p]));
    source_check(chain_jobs[p] == 0,
                 $sformatf("%s: ingress %0d left %0d discard jobs queued", what, p, chain_jobs[p]));
  end
  $display("INFO %s: senders %04h, %0d cycles of traffic, s_axis_tready low %0d port cycles, discard-job queue peak %0d, FREE_CELLS whole %0d cycles after the last frame",
           what, senders, last_frame - start, low_total, queue_peak, waited);
  $display("RESULT %s.ready_low %0d target 0", what, low_total);
  $display("RESULT %s.free_cycles %0d limit %0d", what, waited, FREE_LIMIT);

  // The model holds walker frees in its band for WALKER_WINDOW cycles
  cycles(WALKER_WINDOW);
endtask

// One ingress sends alone, then every ingress sends at once. The buffer is
// empty and no frame is read, so no chain waits for an urgent read and
// s_axis_tready must stay high on every port (interface specification,
// Section 3.4). Every frame must be counted in RX_ERR, none may leave, and
// FREE_CELLS must return to the whole buffer after the last frame.
task automatic test_walk_source_lengths();
`ifdef DTM_TB_GATE
  fail("walk_source_lengths needs the ingress probes of the RTL build");
`else
  int unsigned lone;
  string       plan;
  watchdog_limit = 200000;
  drain_limit    = 100000;
  clear_stats();
  source_begin();

  plan = "";
  for (int k = 0; k < SOURCE_RUN_LENGTH; k++) plan = {plan, $sformatf(" %0d", SOURCE_RUN_CELLS[k])};
  $display("INFO walk_source_lengths: %0d runs of%s cells, run %0d behind a %0d-byte frame, run %0d ending in %0d two-cell frames",
           SOURCE_RUNS, plan, SOURCE_RUNS / 3, MAX_FRAME, 2 * SOURCE_RUNS / 3,
           SOURCE_TAIL_FRAMES);

  lone = $urandom % P;
  source_lengths_phase($sformatf("walk_source_lengths ingress %0d", lone), 16'(1) << lone);
  source_lengths_phase("walk_source_lengths every ingress", all_ports());

  source_egress_checks("walk_source_lengths");
  source_verdict("walk_source_lengths", "");
`endif
endtask

// =============================================================================
// Release jobs of a busy bank beside ingress chains
// =============================================================================

// The readers drain a paused backlog of one-cell copies in bank 0, which keeps
// bank 0 read by urgent reads in nearly every cycle, so a walker read of bank
// 0 is granted only when it falls due. Two-cell multicast copies whose first
// cells lie in bank 0 sit at the head of the chain readers' queues, and once
// their last copies are read their release jobs wait for bank 0. The watched
// ingress ports then send errored two-cell frames at line rate into banks
// that no egress port reads. Section 3.4 of the interface specification lets
// s_axis_tready fall only while a chain job of the port waits for a read of
// the port's own cells, so the test fails on any low cycle of a watched port
// before its first cell in a bank read in the window.
//
// The walker reads bank 0 only in cycles without an egress read of it, so
// the two-cell copies less the open cycles since the first read is a lower
// bound of the release jobs still waiting. It must stay above zero to the
// end of the window, and bank 0 must be read by egress ports in three
// quarters of the window's cycles, or the case was not reached.
//
// EGR_LOW is written as 15, above the FIFO depth, so that every egress read
// is urgent and the walker reads bank 0 only when due.
//
// In the full build the readers are egress ports 1 to 9, 90 two-cell copies
// go to ports 1 and 2, and banks 1 to 7 are emptied. The watched ports are 0,
// 4, 8 and 12, which shared walker lane 0 with bank 0 in the lane scheme.
// In the reduced build every port reads, ports 0 and 1 take the two-cell
// copies, banks 1 to 3 are emptied and ingresses 0 and 1 are watched.
task automatic test_walk_release_block();
`ifdef DTM_TB_GATE
  fail("walk_release_block needs the ingress and egress probes of the RTL build");
`else
  string           what;
  bit              full;
  logic     [15:0] victims;
  logic     [15:0] readers;
  logic     [15:0] chain_readers;
  logic     [15:0] drainers;
  logic     [15:0] read_banks;
  int unsigned     chains;
  int unsigned     backlog;
  int unsigned     spacers;
  int unsigned     low_banks;
  int unsigned     victim_frames;
  longint unsigned frames_before[MAX_PORTS];
  int unsigned     copies       [MAX_PORTS];
  longint unsigned deadline;
  longint unsigned release_cycle;
  longint unsigned copies_out;
  longint unsigned window_begin;
  longint unsigned window_cycles;
  longint signed   waiting_start;
  longint signed   waiting_end;
  string           reads;

  what           = "walk_release_block";
  full           = (P > 4);
  watchdog_limit = 600000;
  drain_limit    = 150000;
  clear_stats();
  source_begin();

  // Build plan
  if (full) begin
    victims       = 16'h1111;
    readers       = 16'h03FE;
    chain_readers = 16'h0006;
    drainers      = all_ports() & ~readers;
    chains        = 90;
    backlog       = 200;
    spacers       = 40;
    low_banks     = 7;
    victim_frames = 16;
  end else begin
    victims       = 16'h0003;
    readers       = all_ports();
    chain_readers = 16'h0003;
    drainers      = all_ports();
    chains        = 20;
    backlog       = 140;
    spacers       = 0;
    low_banks     = CFG.banks - 1;
    victim_frames = 16;
    source_reduced_limits();
  end
  set_egr_cfg(2, 15);
  commit();

  source_fill(what, chains, chain_readers, backlog, readers, spacers, low_banks, drainers);
  for (int p = 0; p < MAX_PORTS; p++) copies[p] = 0;
  for (int n = 0; n < chains; n++) begin
    logic [15:0] pair;
    pair = source_chain_pair(chain_readers, n);
    for (int p = 0; p < P; p++) if (pair[p]) copies[p]++;
  end

  // Release of the backlog
  for (int p = 0; p < MAX_PORTS; p++) frames_before[p] = mac_frames[p];
  walker_watch_start();
  source_release_begin(victims);
  release_cycle = tb_cycle;
  pause_hold_only();

  // Two-cell copies read first, their releases queued for bank 0
  deadline = tb_cycle + 5000;
  for (int p = 0; p < P; p++) begin
    while (mac_frames[p] < frames_before[p] + copies[p]) begin
      @(posedge clk);
      if (tb_cycle > deadline) break;
    end
    source_check(mac_frames[p] >= frames_before[p] + copies[p],
                 $sformatf("%s: egress %0d sent %0d of its %0d two-cell copies by cycle %0d", what,
                           p, mac_frames[p] - frames_before[p], copies[p], deadline));
  end
  copies_out = tb_cycle;
  cycles(20);
  waiting_start = longint'(chains) - longint'(source_open_cycles);

  // Errored two-cell frames of the watched ports
  chain_watch_start();
  source_window_begin(victims);
  window_begin = tb_cycle;
  for (int n = 0; n < victim_frames; n++) begin
    for (int p = 0; p < P; p++) begin
      if (victims[p]) send(source_errored(p, (p + 2) % P, 2, CELL_BYTES));
    end
  end
  deadline = tb_cycle + 20000;
  for (int p = 0; p < P; p++) begin
    while (victims[p] && (src_queue[p].size() != 0 || src_active[p])) begin
      @(posedge clk);
      if (tb_cycle > deadline) fail($sformatf("%s: ingress %0d did not send its frames", what, p));
    end
  end
  cycles(16);
  source_watch  = 1'b0;
  window_cycles = tb_cycle - window_begin;
  waiting_end   = longint'(chains) - longint'(source_open_cycles);
  source_release = 1'b0;

  // Figures of the window
  read_banks = source_read_banks(reads);
  $display("INFO %s: egress read grants per bank in the window%s, bank 0 read in %0d of %0d cycles",
           what, reads, source_busy_cycles, window_cycles);
  $display("INFO %s: release at cycle %0d, first egress read of bank 0 at %0d, two-cell copies out by %0d, window from %0d to %0d",
           what, release_cycle, source_first_read, copies_out, window_begin,
           window_begin + window_cycles);
  $display("INFO %s: %0d two-cell packets, bank 0 open in %0d cycles from its first read, at least %0d release jobs waiting at the window start and %0d at its end",
           what, chains, source_open_cycles, waiting_start, waiting_end);
  for (int p = 0; p < P; p++) begin
    int unsigned     clean_cells;
    longint unsigned cutoff;
    longint unsigned faulty;
    longint unsigned first_faulty;
    longint unsigned longest;
    if (!victims[p]) continue;
    source_unread_lows(p, read_banks, clean_cells, cutoff, faulty, first_faulty, longest);
    $display("INFO %s: ingress %0d cells per bank%s", what, p, source_bank_list(p));
    $display("INFO %s: ingress %0d s_axis_tready low %0d of %0d cycles, longest run %0d, %0d with two chain jobs queued, %0d before its first cell in a read bank",
             what, p, source_low[p].size(), window_cycles, longest, source_low_queued[p], faulty);
    if (cutoff != '1) begin
      $display("INFO %s: ingress %0d wrote %0d cells before its first in a read bank at cycle %0d",
               what, p, clean_cells, cutoff);
    end
    $display("RESULT %s.ready_low_unread_%0d %0d target 0", what, p, faulty);
    source_check(faulty == 0,
                 $sformatf("%s: s_axis_tready[%0d] low for %0d cycles from cycle %0d while none of its cells lay in a bank read by an egress port",
                           what, p, faulty, first_faulty));
    source_check(clean_cells >= 8,
                 $sformatf("%s: ingress %0d wrote only %0d cells before one in a read bank, so the case was not reached",
                           what, p, clean_cells));
    source_check(chain_probe_errors[p] == 0,
                 $sformatf("%s: discard-job count of ingress %0d disagreed with walk_valid in %0d cycles",
                           what, p, chain_probe_errors[p]));
  end
  source_check(waiting_end > 0,
               $sformatf("%s: bank 0 was open in %0d cycles for %0d release jobs, so none need have waited through the window",
                         what, source_open_cycles, chains));
  source_check(4 * source_busy_cycles >= 3 * window_cycles,
               $sformatf("%s: bank 0 read by egress ports in only %0d of %0d window cycles, so the case was not reached",
                         what, source_busy_cycles, window_cycles));

  // Drain, copies and underruns
  walker_watch = 1'b0;
  chain_watch  = 1'b0;
  set_pause_all('0);
  drain();
  for (int p = 0; p < P; p++) begin
    $display("INFO %s: egress %0d sent %0d frames, %0d underrun beats, %0d flagged", what, p,
             mac_frames[p] - frames_before[p], walker_underrun_beats[p], mac_flagged[p]);
  end
  source_egress_checks(what);
  set_egr_cfg(2, 3);
  restore_defaults();
  source_verdict(what, "");
`endif
endtask

// =============================================================================
// Several ports of a former lane blocked beside one that is not
// =============================================================================

// As walk_lane_block, with three blocked ingress ports. Bank 0 is kept busy
// by the backlog as above, and the blockers send errored frames of
// low_banks + 1 cells, whose earlier cells take the emptied banks and whose
// last cell is placed in bank 0, the least-occupied bank it may use. Their
// chain jobs then wait for bank 0, which lets their own s_axis_tready fall,
// so those low cycles are reported only. The watched ingress sends errored
// two-cell frames, which land in the emptied banks, and must keep
// s_axis_tready high until its first cell in a bank read by an egress port.
// Two-cell blocker frames would land in the same banks as the watched ones.
//
// The blockers send at one beat per cycle, so that they are held soon after
// the release, and bank 0 must be read by egress ports in three quarters of
// the window's cycles, or the case was not reached.
//
// In the full build the blockers are ingresses 0, 8 and 12 with five-cell
// frames, and ingress 4, of the same former lane, is watched. In the reduced
// build, whose former lanes each held one port, ingresses 1 to 3 block with
// three-cell frames (two excluded banks) and ingress 0 is watched. Banks 1
// and 2 are emptied there and bank 3 is kept above bank 0. The backlog of
// 136 periods is the most that the raised descriptor limits hold beside the
// drained and kept frames.
task automatic test_walk_lane_block_many();
`ifdef DTM_TB_GATE
  fail("walk_lane_block_many needs the ingress and egress probes of the RTL build");
`else
  localparam int unsigned BLOCKER_FRAMES = 40;
  string           what;
  bit              full;
  int unsigned     victim;
  logic     [15:0] blockers;
  logic     [15:0] readers;
  logic     [15:0] drainers;
  logic     [15:0] read_banks;
  int unsigned     backlog;
  int unsigned     spacers;
  int unsigned     low_banks;
  int unsigned     victim_frames;
  longint unsigned frames_before[MAX_PORTS];
  longint unsigned deadline;
  longint unsigned release_cycle;
  longint unsigned held_cycle;
  longint unsigned window_begin;
  longint unsigned window_cycles;
  int unsigned     clean_cells;
  longint unsigned cutoff;
  longint unsigned faulty;
  longint unsigned first_faulty;
  longint unsigned longest;
  string           reads;

  what           = "walk_lane_block_many";
  full           = (P > 4);
  watchdog_limit = 600000;
  drain_limit    = 150000;
  clear_stats();
  source_begin();

  // Build plan
  if (full) begin
    victim    = 4;
    blockers  = 16'h1101;
    readers   = 16'h03FE;
    drainers  = all_ports() & ~readers;
    backlog       = 200;
    spacers       = 40;
    low_banks     = 4;
    victim_frames = 24;
  end else begin
    victim    = 0;
    blockers  = 16'h000E;
    readers   = all_ports();
    drainers  = all_ports();
    backlog       = 136;
    spacers       = 24;
    low_banks     = 2;
    victim_frames = 16;
    source_reduced_limits();
  end

  source_fill(what, 0, '0, backlog, readers, spacers, low_banks, drainers);

  // Release of the backlog
  for (int p = 0; p < MAX_PORTS; p++) frames_before[p] = mac_frames[p];
  walker_watch_start();
  source_release_begin(blockers | (16'(1) << victim));
  release_cycle = tb_cycle;
  pause_hold_only();

  // Blockers, each until its own chain jobs hold it
  for (int p = 0; p < P; p++) if (blockers[p]) offer_every_cycle(p);
  for (int n = 0; n < BLOCKER_FRAMES; n++) begin
    for (int p = 0; p < P; p++) begin
      if (blockers[p]) send(source_errored(p, (p + 2) % P, low_banks + 1, CELL_BYTES));
    end
  end
  deadline = tb_cycle + 5000;
  for (int p = 0; p < P; p++) begin
    while (blockers[p] && walker_ready_low[p] == 0) begin
      @(posedge clk);
      if (tb_cycle > deadline) begin
        fail($sformatf("%s: s_axis_tready[%0d] stayed high, so its chains never waited for bank 0",
                       what, p));
      end
    end
  end
  held_cycle = tb_cycle;
  cycles(20);

  // Errored two-cell frames of the watched ingress
  chain_watch_start();
  source_window_begin(16'(1) << victim);
  window_begin = tb_cycle;
  for (int n = 0; n < victim_frames; n++) begin
    send(source_errored(victim, (victim + 2) % P, 2, BEAT_BYTES));
  end
  deadline = tb_cycle + 20000;
  while (src_queue[victim].size() != 0 || src_active[victim]) begin
    @(posedge clk);
    if (tb_cycle > deadline) fail($sformatf("%s: ingress %0d did not send its frames", what,
                                            victim));
  end
  cycles(16);
  source_watch   = 1'b0;
  source_release = 1'b0;
  window_cycles  = tb_cycle - window_begin;

  // Figures of the window
  read_banks = source_read_banks(reads);
  $display("INFO %s: egress read grants per bank in the window%s, bank 0 read in %0d of %0d cycles",
           what, reads, source_busy_cycles, window_cycles);
  $display("INFO %s: release at cycle %0d, first egress read of bank 0 at %0d, every blocker held by %0d, window from %0d to %0d",
           what, release_cycle, source_first_read, held_cycle, window_begin,
           window_begin + window_cycles);
  source_check(4 * source_busy_cycles >= 3 * window_cycles,
               $sformatf("%s: bank 0 read by egress ports in only %0d of %0d window cycles, so the case was not reached",
                         what, source_busy_cycles, window_cycles));
  for (int p = 0; p < P; p++) begin
    if (!blockers[p]) continue;
    $display("INFO %s: blocker %0d s_axis_tready low %0d cycles from the release, cells per bank%s",
             what, p, walker_ready_low[p], source_bank_list(p));
    source_check(source_cells_in(p, 0) != 0,
                 $sformatf("%s: blocker %0d placed no cell in bank 0, so the case was not reached",
                           what, p));
  end
  source_unread_lows(victim, read_banks, clean_cells, cutoff, faulty, first_faulty, longest);
  $display("INFO %s: ingress %0d cells per bank%s", what, victim, source_bank_list(victim));
  $display("INFO %s: ingress %0d s_axis_tready low %0d of %0d cycles, longest run %0d, %0d with two chain jobs queued, %0d before its first cell in a read bank",
           what, victim, source_low[victim].size(), window_cycles, longest,
           source_low_queued[victim], faulty);
  if (cutoff != '1) begin
    $display("INFO %s: ingress %0d wrote %0d cells before its first in a read bank at cycle %0d",
             what, victim, clean_cells, cutoff);
  end
  $display("RESULT %s.ready_low_unread %0d target 0", what, faulty);
  source_check(faulty == 0,
               $sformatf("%s: s_axis_tready[%0d] low for %0d cycles from cycle %0d while none of its cells lay in a bank read by an egress port",
                         what, victim, faulty, first_faulty));
  source_check(clean_cells >= 4,
               $sformatf("%s: ingress %0d wrote only %0d cells before one in a read bank, so the case was not reached",
                         what, victim, clean_cells));
  source_check(chain_probe_errors[victim] == 0,
               $sformatf("%s: discard-job count of ingress %0d disagreed with walk_valid in %0d cycles",
                         what, victim, chain_probe_errors[victim]));

  // Drain and underruns
  walker_watch = 1'b0;
  chain_watch  = 1'b0;
  set_pause_all('0);
  drain();
  source_egress_checks(what);
  restore_defaults();
  source_verdict(what, "");
`endif
endtask

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_test_source(string name, output bit found);
  found = 1'b1;
  case (name)
    "walk_source_rate":     test_walk_source_rate();
    "walk_source_lengths":  test_walk_source_lengths();
    "walk_release_block":   test_walk_release_block();
    "walk_lane_block_many": test_walk_lane_block_many();
    default:                found = 1'b0;
  endcase
endtask
