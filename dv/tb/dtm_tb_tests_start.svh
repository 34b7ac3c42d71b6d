// =============================================================================
// dtm_tb_tests_start.svh : first-cell crowds and packet start waits
// =============================================================================

// =============================================================================
// Cut-through frames in paused queues, first cells in one bank
// =============================================================================

// Bank 0 is emptied far below a paused backlog. Every ingress in turn sends
// cut-through frames at line rate into paused queues, one frame at a time.
// A first cell has no excluded bank, and no cut-through cell was written in
// the cycle before it, so every first cell lies in bank 0. Each port's queue
// starts with a frame of S + 2 cells, whose cell S + 1 ranks onto bank 0
// again, and goes on with two-cell frames. The lead class is then released on
// every port in one cycle, so every port reads its first cells and the last
// cell of its long frame from bank 0 in step with the others. No ingress
// stalled, so no frame may end in an underrun.
task automatic test_ct_paused_spread_crowd2();
  localparam int unsigned ROUNDS = 3;
  int unsigned long_cells;
  int unsigned short_frames;
  int unsigned periods;
  watchdog_limit = 1000000;
  drain_limit    = 150000;
  long_cells     = stored_apart() + 2;
  short_frames   = (P > 4) ? 3 : 6;
  periods        = P * (short_frames + 2) + 64;
  clear_stats();
  walker_watch_start();
  empty_bank_zero(periods, "ct_paused_spread_crowd2 fill");
  for (int p = 0; p < P; p++) set_cut_through(p, all_ports());
  commit();

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    longint unsigned long_total;
    int unsigned     bank;
    what = $sformatf("ct_paused_spread_crowd2 round %0d", round);
    mark_round(frames_before, queued);
    for (int p = 0; p < MAX_PORTS; p++) src_stall_cycles[p] = 0;
    for (int p = 0; p < MAX_PORTS; p++) first_hold_cycle[p] = 0;

    // Long frame first in every queue, then two-cell frames, paused
    set_pause_all('1);
    place_watch_begin();
    for (int n = 0; n <= short_frames; n++) begin
      for (int k = 0; k < P; k++) begin
        int unsigned src;
        int unsigned dst;
        int unsigned len;
        src = (k + round) % P;
        dst = (k + n + 1) % P;
        len = (n == 0) ? CELL_BYTES * long_cells - $urandom % BEAT_BYTES :
                         CELL_BYTES + 1 + $urandom % CELL_BYTES;
        send(make_frame(src, dst, len, LEAD_CLASS, $urandom % LEAD_GROUP));
        queued[dst]++;
        wait_sources();
        cycles(12);
      end
    end
    cycles(50);

    // Probe of the crowd
    long_total = 0;
    for (int b = 0; b < CFG.banks; b++) long_total += place_cells[long_cells - 1][b];
`ifndef DTM_TB_GATE
    $display("RESULT %s: %0d of %0d long-frame cells at position %0d in bank 0", what,
             place_cells[long_cells - 1][0], long_total, long_cells - 1);
`endif
    place_watch_end(what, 0, bank);
`ifndef DTM_TB_GATE
    if (bank != 0) fail($sformatf("%s: the first cells lie in bank %0d, not bank 0", what, bank));
`endif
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
// Start reads of one port against a crowd of long stored frames
// =============================================================================

// Cells of the frames that ingress 0 writes, in the order they were sent,
// and the waits of the start reads of one egress port
bit              head_write = 1'b0;
bit              head_watch = 1'b0;
int unsigned     head_port;
int unsigned     head_order[$];
int unsigned     head_dst;
int unsigned     head_position;
longint unsigned head_long_cells;
longint unsigned head_long_in_bank;
longint unsigned head_first_in_bank;
longint unsigned head_packets;
int unsigned     head_cells[int unsigned];
longint unsigned head_wait[int unsigned];
longint unsigned head_plain[int unsigned];
longint unsigned head_reads;
longint unsigned head_worst;
longint unsigned head_worst_plain;
longint unsigned head_worst_cycle;
longint unsigned head_worst_crowd;
longint unsigned head_over;
longint unsigned head_requested[$];
longint unsigned head_gap_worst;
longint unsigned head_last_end;
longint unsigned head_bank_grants;
longint unsigned head_bank_grants_at[int unsigned];
int unsigned     head_bound;
bit              head_in_frame;

`ifndef DTM_TB_GATE
logic [P-1:0][1:0] head_req_valid;
logic [P-1:0][1:0] head_req_gnt;
logic [P-1:0][1:0] head_req_urgent;
int unsigned       head_req_addr[P][2];

for (genvar p = 0; p < P; p++) begin : g_start_probe
  for (genvar e = 0; e < 2; e++) begin : g_engine
    assign head_req_valid[p][e]  = u_dut.g_egress[p].u_egress.rd_req_valid[e];
    assign head_req_gnt[p][e]    = u_dut.g_egress[p].u_egress.rd_gnt[e];
    assign head_req_urgent[p][e] = u_dut.g_egress[p].u_egress.rd_req[e].urgent;
    assign head_req_addr[p][e]   = int'(u_dut.g_egress[p].u_egress.rd_req[e].addr);
  end
end

// Cells written by ingress 0, matched to the frames in send order
always @(posedge clk) begin
  if (rst_n && head_write && u_dut.g_ingress[0].u_ingress.wr_gnt_valid) begin
    int unsigned address;
    int unsigned bank;
    address = int'(u_dut.g_ingress[0].u_ingress.wr_gnt_cell);
    bank = address >> row_w(CFG);
    if (!u_dut.g_ingress[0].u_ingress.wr_req.prev_valid) begin
      head_dst      = (head_order.size() != 0) ? head_order.pop_front() : MAX_PORTS;
      head_position = 0;
    end else begin
      head_position++;
    end
    if (head_dst == head_port) begin
      if (head_position < 2) head_cells[address] = head_position;
      if (head_position == 0) begin
        head_packets++;
        if (bank == 0) head_first_in_bank++;
      end
    end else if (head_dst < MAX_PORTS) begin
      head_long_cells++;
      if (bank == 0) head_long_in_bank++;
    end
  end
end

// Waits of the start reads, bank 0 grants of the other ports, frame gaps
always @(posedge clk) begin
  if (rst_n && head_watch) begin
    for (int p = 0; p < P; p++) begin
      for (int e = 0; e < 2; e++) begin
        if (p != head_port && head_req_valid[p][e] && head_req_gnt[p][e] &&
            (head_req_addr[p][e] >> row_w(CFG)) == 0) begin
          head_bank_grants++;
        end
      end
    end

    for (int e = 0; e < 2; e++) begin
      int unsigned address;
      if (!head_req_valid[head_port][e]) continue;
      address = head_req_addr[head_port][e];
      if (!head_cells.exists(address)) continue;
      if (!head_wait.exists(address)) begin
        head_wait[address]           = 0;
        head_plain[address]          = 0;
        head_bank_grants_at[address] = head_bank_grants;
        if (head_cells[address] == 0) head_requested.push_back(tb_cycle);
      end
      if (head_req_gnt[head_port][e]) begin
        head_reads++;
        if (head_wait[address] > head_bound) head_over++;
        if (head_wait[address] >= head_worst) begin
          head_worst       = head_wait[address];
          head_worst_plain = head_plain[address];
          head_worst_cycle = tb_cycle;
          head_worst_crowd = head_bank_grants - head_bank_grants_at[address];
        end
        head_cells.delete(address);
      end else begin
        head_wait[address]++;
        if (!head_req_urgent[head_port][e]) head_plain[address]++;
      end
    end

    if (m_axis_tvalid[head_port] && m_axis_tready[head_port]) begin
      if (!head_in_frame) begin
        if (head_requested.size() != 0) begin
          longint unsigned requested;
          requested = head_requested.pop_front();
          if (head_last_end != 0 && head_last_end > requested &&
              tb_cycle - head_last_end > head_gap_worst) begin
            head_gap_worst = tb_cycle - head_last_end;
          end
        end
        head_in_frame = 1'b1;
      end
      if (m_axis_tlast[head_port]) begin
        head_in_frame = 1'b0;
        head_last_end = tb_cycle;
      end
    end
  end
end
`endif

// Wait asserted for a start read. The specification bounds a plain read
// only while no urgent read competes. Every urgent grant of the bank during
// the wait can add one cycle, so the plain bound of the read-scheduler table
// is extended by the reads of bank 0 that the other ports can bring into a
// window of that length: one per S + 1 cells of a packet at 100 Gb/s, one
// more per port for a packet boundary, and the due walker read once in 33
// cycles. The window is widened until the figure stops growing.
function automatic int unsigned plain_start_bound();
  int unsigned plain;
  int unsigned bound;
  int unsigned last;
  real         window;
  plain  = 2 * P - 1 + (2 * P + 15) / 16;
  window = real'(stored_apart() + 1) * 5.46;
  bound  = plain;
  do begin
    last  = bound;
    bound = plain + (P - 1) * ($rtoi($ceil(real'(last) / window)) + 1) + (last + 32) / 33;
  end while (bound != last);
  return bound;
endfunction

// Bank 0 is emptied far below a paused backlog. Ingress 0 writes, at half
// its line rate into paused queues, one long stored frame for every port but
// one. Written alone, each long frame takes bank 0 with one cell in every
// S + 1, the most the placement rule allows. It then writes two-cell to
// six-cell stored frames for the remaining port, each with its first cell in
// bank 0. The lead class is released on every port in one cycle. The long
// frames read bank 0 in step while that port starts its packets one after
// the other, and each start read must be granted within the figure above.
// No frame of any port may underrun.
task automatic test_plain_start_wait();
  localparam int unsigned ROUNDS = 3;
  int unsigned long_cells;
  int unsigned head_frames;
  int unsigned periods;
  watchdog_limit = 1500000;
  drain_limit    = 150000;
  head_port     = 1;
  long_cells     = (P > 4) ? 40 : 24;
  head_frames   = (P > 4) ? 12 : 8;
  periods        = (P > 4) ? 160 : 80;
  head_bound    = plain_start_bound();
  clear_stats();
  walker_watch_start();
  empty_bank_zero(periods, "plain_start_wait fill");
  $display("INFO plain_start_wait: start reads asserted to wait at most %0d cycles", head_bound);

  for (int round = 0; round < ROUNDS; round++) begin
    string           what;
    int unsigned     queued[MAX_PORTS];
    longint unsigned frames_before[MAX_PORTS];
    longint unsigned most_in_bank;
    what = $sformatf("plain_start_wait round %0d", round);
    mark_round(frames_before, queued);

    // Long frames for the other ports, then the start port's frames, paused
    set_pause_all('1);
    head_order.delete();
    head_cells.delete();
    head_dst           = MAX_PORTS;
    head_position      = 0;
    head_long_cells    = 0;
    head_long_in_bank  = 0;
    head_first_in_bank = 0;
    head_packets       = 0;
    head_write         = 1'b1;
    crowd_write_begin();
    for (int k = 0; k < P - 1; k++) begin
      int unsigned dst;
      dst = (head_port + 1 + k) % P;
      send(make_frame(0, dst, CELL_BYTES * long_cells - $urandom % BEAT_BYTES, LEAD_CLASS,
                      $urandom % LEAD_GROUP));
      head_order.push_back(dst);
      queued[dst]++;
    end
    for (int n = 0; n < head_frames; n++) begin
      send(make_frame(0, head_port, CELL_BYTES * (2 + $urandom % 5) - $urandom % BEAT_BYTES,
                      LEAD_CLASS, $urandom % LEAD_GROUP));
      head_order.push_back(head_port);
      queued[head_port]++;
    end
    crowd_write_end(what);
    head_write = 1'b0;

    // Probe of the crowd
`ifndef DTM_TB_GATE
    most_in_bank = (P - 1) * ((long_cells + stored_apart()) / (stored_apart() + 1));
    $display("RESULT %s: %0d of %0d long-frame cells in bank 0, at most %0d allowed", what,
             head_long_in_bank, head_long_cells, most_in_bank);
    $display("RESULT %s: %0d of %0d first cells of egress %0d in bank 0", what,
             head_first_in_bank, head_packets, head_port);
    if (head_long_cells != (P - 1) * long_cells || head_packets != head_frames ||
        4 * head_long_in_bank < 3 * most_in_bank || head_first_in_bank != head_frames) begin
      fail($sformatf("%s: bank 0 holds %0d long-frame cells and %0d of %0d first cells, so it is not crowded",
                     what, head_long_in_bank, head_first_in_bank, head_packets));
    end
`endif

    // Every port released in one cycle
    for (int p = 0; p < MAX_PORTS; p++) src_stall_cycles[p] = 0;
    head_wait.delete();
    head_plain.delete();
    head_bank_grants_at.delete();
    head_requested.delete();
    head_reads       = 0;
    head_worst       = 0;
    head_worst_plain = 0;
    head_worst_cycle = 0;
    head_worst_crowd = 0;
    head_over        = 0;
    head_gap_worst   = 0;
    head_last_end    = 0;
    head_bank_grants = 0;
    head_in_frame    = 1'b0;
    head_watch       = 1'b1;
    pause_hold_only();
    wait_leads_out();
    cycles(20);
    head_watch = 1'b0;

`ifndef DTM_TB_GATE
    $display("RESULT %s: %0d start reads of egress %0d, longest wait %0d cycles (%0d of them plain, %0d bank 0 grants to other ports) at cycle %0d, %0d over %0d",
             what, head_reads, head_port, head_worst, head_worst_plain, head_worst_crowd,
             head_worst_cycle, head_over, head_bound);
    $display("RESULT %s: egress %0d longest gap before a frame whose first read came during the frame before %0d cycles",
             what, head_port, head_gap_worst);
    if (head_reads != 2 * head_frames) begin
      fail($sformatf("%s: %0d start reads of egress %0d seen, %0d expected", what, head_reads,
                     head_port, 2 * head_frames));
    end
    if (head_over != 0) begin
      fail($sformatf("%s: %0d start reads of egress %0d waited more than %0d cycles, the longest %0d cycles granted at cycle %0d",
                     what, head_over, head_port, head_bound, head_worst, head_worst_cycle));
    end
`endif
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

task automatic run_test_start(string name, output bit found);
  found = 1'b1;
  case (name)
    "ct_paused_spread_crowd2": test_ct_paused_spread_crowd2();
    "plain_start_wait":        test_plain_start_wait();
    default:                   run_test_ctplace(name, found);
  endcase
endtask
