// =============================================================================
// dtm_tb_tests_wait.svh : write waits of crowded cut-through cells
// =============================================================================

// =============================================================================
// Write waits and read leads
// =============================================================================

// The wait of a cell is counted in request cycles after its first, so a cell
// decided in its first request cycle waits 0, and a grant shows at the
// ingress one cycle after its decision. A held reservation cannot be seen
// from the ingress, so a wait of 3 or more stands for a withheld, reserved
// and held cell, although a lost link bank can also give one.
localparam int unsigned WAIT_BINS       = 6;
localparam int unsigned WAIT_LATE       = 3;
localparam int unsigned WAIT_NOTES      = 4;

// Grant to data at the egress, and the reset PORT_CT_START
localparam int unsigned WAIT_DATA       = 5;
localparam int unsigned WAIT_START      = 2;
localparam int unsigned WAIT_CELL_BEATS = CELL_BYTES / BEAT_BYTES;

typedef struct {
  longint unsigned request;
  longint unsigned grant;
  int unsigned     address;
  bit              granted;
} wait_read_t;

typedef struct {
  longint unsigned cycle;
  int unsigned     position;
} wait_need_t;

bit              wait_watch = 1'b0;
longint unsigned wait_since         [MAX_PORTS];
longint unsigned wait_member        [MAX_PORTS];
int unsigned     wait_member_address[MAX_PORTS];
int unsigned     wait_bank_port     [longint unsigned];
int unsigned     wait_triple_hits   [longint unsigned];
bit              wait_case_cell     [int unsigned];
longint unsigned wait_histogram     [WAIT_BINS];
longint unsigned wait_bank_cells;
longint unsigned wait_triples;
longint unsigned wait_reached;
longint unsigned wait_reached_two;
longint unsigned wait_late_cells;
longint unsigned wait_late_next;
longint unsigned wait_longest;
wait_read_t      wait_reads         [MAX_PORTS][$];
wait_need_t      wait_needs         [MAX_PORTS][$];
longint unsigned wait_pushed        [MAX_PORTS];
longint unsigned wait_popped        [MAX_PORTS];
longint          wait_open          [MAX_PORTS][2];
bit              wait_in_frame      [MAX_PORTS];
int unsigned     wait_beat          [MAX_PORTS];
longint unsigned wait_matched;
longint unsigned wait_case_reads;
longint unsigned wait_short_leads;
longint          wait_lead_min;
longint          wait_case_lead_min;
string           wait_lead_where;
string           wait_case_lead_where;
int unsigned     wait_lead_notes;

`ifndef DTM_TB_GATE
int unsigned wait_grant_cell[P];

for (genvar p = 0; p < P; p++) begin : g_wait_probe
  assign wait_grant_cell[p] = int'(u_dut.g_ingress[p].u_ingress.wr_gnt_cell);
end

// Bank 0 took cut-through cells of three ingresses at start, start + 2 and
// start + 4
function automatic bit wait_triple_at(longint unsigned start);
  if (!wait_bank_port.exists(start) || !wait_bank_port.exists(start + 2) ||
      !wait_bank_port.exists(start + 4)) begin
    return 1'b0;
  end
  return wait_bank_port[start] != wait_bank_port[start + 2] &&
         wait_bank_port[start] != wait_bank_port[start + 4] &&
         wait_bank_port[start + 2] != wait_bank_port[start + 4];
endfunction

// The next cell of the bank 0 cell written at member by port waited long.
// Its grant comes at least 5 cycles after the member, so every crowd that
// holds the member is already written.
function automatic void wait_late_member(int unsigned port, longint unsigned member,
                                         int unsigned address, longint unsigned waited);
  bit in_case;
  in_case = 1'b0;
  for (int s = 0; s < 3; s++) begin
    longint unsigned start;
    int unsigned     hits;
    start = member - 4 + 2 * s;
    if (!wait_triple_at(start)) continue;
    hits                    = wait_triple_hits.exists(start) ? wait_triple_hits[start] + 1 : 1;
    wait_triple_hits[start] = hits;
    in_case                 = 1'b1;
    if (hits == 2) wait_reached_two++;
    if (hits != 1) continue;
    wait_reached++;
    if (wait_reached <= WAIT_NOTES) begin
      $display("INFO ct_write_wait_crowd: bank 0 took cut-through cells of ingresses %0d, %0d and %0d at cycles %0d, %0d and %0d, and the next cell of ingress %0d was granted at cycle %0d, %0d cycles after its first request",
               wait_bank_port[start], wait_bank_port[start + 2], wait_bank_port[start + 4],
               start, start + 2, start + 4, port, tb_cycle, waited);
    end
  end
  if (in_case) wait_case_cell[address] = 1'b1;
endfunction

// Lead of a read, from its request and the cycles from grant to data, to the
// cycle after the last beat of the cell before it was taken. It is taken at
// m_axis, so it includes the output stage of the egress. Reads and cells are
// paired in order per port, because each port here takes the frames of one
// ingress only.
function automatic void wait_match(int unsigned port);
  while (wait_reads[port].size() != 0 && wait_needs[port].size() != 0) begin
    wait_read_t read;
    wait_need_t need;
    longint     lead;
    string      granted;
    string      where;
    read = wait_reads[port].pop_front();
    need = wait_needs[port].pop_front();
    wait_popped[port]++;
    if (need.position < WAIT_START) continue;
    lead    = longint'(need.cycle) - longint'(read.request) - WAIT_DATA;
    granted = read.granted ? $sformatf("granted after %0d cycles", read.grant - read.request) :
                             "not granted by then";
    where   = $sformatf("egress %0d, cell %0d in bank %0d, requested at cycle %0d, %s, needed at cycle %0d",
                        port, need.position, read.address >> row_w(CFG), read.request, granted,
                        need.cycle);
    wait_matched++;
    if (lead <= 1) wait_short_leads++;
    if (lead < wait_lead_min) begin
      wait_lead_min   = lead;
      wait_lead_where = where;
      if (lead <= 1 && wait_lead_notes < WAIT_NOTES) begin
        wait_lead_notes++;
        $display("INFO ct_write_wait_crowd: read lead %0d cycles, %s", lead, where);
      end
    end
    if (wait_case_cell.exists(read.address)) begin
      wait_case_cell.delete(read.address);
      wait_case_reads++;
      if (lead < wait_case_lead_min) begin
        wait_case_lead_min   = lead;
        wait_case_lead_where = where;
      end
      if (wait_case_reads <= WAIT_NOTES) begin
        $display("INFO ct_write_wait_crowd: read lead %0d cycles at a crowded cell, %s", lead,
                 where);
      end
    end
  end
endfunction

always @(posedge clk) begin
  if (rst_n && wait_watch) begin

    // Write waits and the bank 0 crowd
    for (int p = 0; p < P; p++) begin
      if (place_grant[p]) begin
        longint unsigned waited;
        int unsigned     address;
        waited         = (wait_since[p] != 0) ? tb_cycle - 1 - wait_since[p] : 0;
        wait_since[p]  = 0;
        address        = wait_grant_cell[p];
        if (!place_first[p] && ct_write_grant[p]) begin
          wait_histogram[(waited < WAIT_BINS - 1) ? waited : WAIT_BINS - 1]++;
          if (waited >= WAIT_LATE) wait_late_cells++;
          if (waited > wait_longest) wait_longest = waited;
        end
        if (wait_member[p] != 0 && !place_first[p] && waited >= WAIT_LATE) begin
          wait_late_next++;
          wait_late_member(p, wait_member[p], wait_member_address[p], waited);
        end
        wait_member[p] = 0;
        if (ct_write_grant[p] && place_bank[p] == 0) begin
          wait_bank_cells++;
          wait_bank_port[tb_cycle] = p;
          wait_member[p]           = tb_cycle;
          wait_member_address[p]   = address;
          if (wait_triple_at(tb_cycle - 4)) wait_triples++;
        end
      end else if (level_request[p] && wait_since[p] == 0) begin
        wait_since[p] = tb_cycle;
      end
    end

    // Read requests and grants of every engine
    for (int p = 0; p < P; p++) begin
      for (int e = 0; e < 2; e++) begin
        if (!head_req_valid[p][e]) continue;
        if (wait_open[p][e] < 0) begin
          wait_reads[p].push_back('{tb_cycle, 0, head_req_addr[p][e], 1'b0});
          wait_open[p][e] = longint'(wait_pushed[p]);
          wait_pushed[p]++;
        end
        if (head_req_gnt[p][e]) begin
          if (wait_open[p][e] >= longint'(wait_popped[p])) begin
            int unsigned index;
            index                        = int'(wait_open[p][e] - longint'(wait_popped[p]));
            wait_reads[p][index].grant   = tb_cycle;
            wait_reads[p][index].granted = 1'b1;
          end
          wait_open[p][e] = -1;
        end
      end
    end

    // Cycles in which the output needs each cell
    for (int p = 0; p < P; p++) begin
      if (m_axis_tvalid[p] && !wait_in_frame[p]) begin
        wait_in_frame[p] = 1'b1;
        wait_beat[p]     = 0;
        wait_needs[p].push_back('{tb_cycle, 0});
      end
      if (m_axis_tvalid[p] && m_axis_tready[p]) begin
        if (m_axis_tlast[p]) begin
          wait_in_frame[p] = 1'b0;
        end else if (wait_beat[p] % WAIT_CELL_BEATS == WAIT_CELL_BEATS - 1) begin
          wait_needs[p].push_back('{tb_cycle + 1, (wait_beat[p] + 1) / WAIT_CELL_BEATS});
        end
        wait_beat[p]++;
      end
      wait_match(p);
    end
  end
end
`endif

task automatic wait_watch_begin();
  for (int p = 0; p < MAX_PORTS; p++) begin
    wait_since[p]          = 0;
    wait_member[p]         = 0;
    wait_member_address[p] = 0;
    wait_pushed[p]         = 0;
    wait_popped[p]         = 0;
    wait_open[p][0]        = -1;
    wait_open[p][1]        = -1;
    wait_in_frame[p]       = 1'b0;
    wait_beat[p]           = 0;
    wait_reads[p].delete();
    wait_needs[p].delete();
  end
  for (int k = 0; k < WAIT_BINS; k++) wait_histogram[k] = 0;
  wait_bank_port.delete();
  wait_triple_hits.delete();
  wait_case_cell.delete();
  wait_bank_cells      = 0;
  wait_triples         = 0;
  wait_reached         = 0;
  wait_reached_two     = 0;
  wait_late_cells      = 0;
  wait_late_next       = 0;
  wait_longest         = 0;
  wait_matched         = 0;
  wait_case_reads      = 0;
  wait_short_leads     = 0;
  wait_lead_min        = longint'(1) << 40;
  wait_case_lead_min   = longint'(1) << 40;
  wait_lead_where      = "none";
  wait_case_lead_where = "none";
  wait_lead_notes      = 0;
  wait_watch           = 1'b1;
endtask

task automatic wait_watch_end(string what);
  string histogram;
  wait_watch = 1'b0;
`ifndef DTM_TB_GATE
  histogram = "";
  for (int k = 0; k < WAIT_BINS; k++) begin
    string bin;
    bin       = (k == WAIT_BINS - 1) ? $sformatf("%0d+", k) : $sformatf("%0d", k);
    histogram = {histogram, $sformatf(" %s:%0d", bin, wait_histogram[k])};
  end
  $display("RESULT %s: %0d cut-through cells in bank 0, %0d bank 0 crowds at t, t+2 and t+4, %0d of them with a next cell granted %0d or more cycles after its request (%0d with two such cells)",
           what, wait_bank_cells, wait_triples, wait_reached, WAIT_LATE, wait_reached_two);
  $display("RESULT %s: waits of later cut-through cells%s, %0d of %0d or more, longest %0d, %0d of them next to a bank 0 cell",
           what, histogram, wait_late_cells, WAIT_LATE, wait_longest, wait_late_next);
  $display("RESULT %s: %0d reads after the start, smallest lead %0d cycles (%s), %0d at 1 cycle or less",
           what, wait_matched, wait_lead_min, wait_lead_where, wait_short_leads);
  $display("RESULT %s: %0d reads of crowded cells, smallest lead %0d cycles (%s)", what,
           wait_case_reads, wait_case_lead_min, wait_case_lead_where);
  for (int p = 0; p < P; p++) begin
    if (wait_reads[p].size() != 0 || wait_needs[p].size() != 0) begin
      $display("INFO %s: egress %0d left %0d reads and %0d cells unmatched, so its leads are out of step",
               what, p, wait_reads[p].size(), wait_needs[p].size());
    end
  end
`endif
endtask

// =============================================================================
// Cut-through writers crowding one bank beside walker chains
// =============================================================================

// Bank 0 is emptied below a paused backlog, and every ingress but the last
// sends cut-through frames of 513 to 768 bytes at line rate to the next
// writer, so cell 4 is full in some frames and a short last cell in others.
// The last ingress sends errored two-cell frames whose cells take bank 0
// first, so a walker read of bank 0 waits behind the reads there. Bank 0
// takes cell k of several frames 2 cycles apart, and cell k + 1 of such a
// frame can be withheld, reserved and held before its grant, which can take
// most of the lead of the read of cell k. The crowd and the late grants are counted
// from the write probes, and the leads from the read probes and the beats
// on m_axis. No writer may be held off, and no frame may end in an underrun.
task automatic test_ct_write_wait_crowd();
  localparam int unsigned ROUNDS = 3;
  int unsigned     writers;
  int unsigned     frames;
  int unsigned     periods;
  logic     [15:0] writer_mask;
  longint unsigned reached;
  longint unsigned reached_two;
  longint unsigned case_reads;
  longint          lead_min;
  longint          case_lead_min;
  watchdog_limit = 1500000;
  drain_limit    = 150000;
  writers        = P - 1;
  frames         = (P > 4) ? 32 : 48;
  periods        = (P > 4) ? 96 : 48;
  writer_mask    = all_ports() >> 1;
  reached        = 0;
  reached_two    = 0;
  case_reads     = 0;
  lead_min       = longint'(1) << 40;
  case_lead_min  = longint'(1) << 40;
`ifdef DTM_TB_GATE
  fail("ct_write_wait_crowd counts its writes and reads through the probes, absent at gate level");
`endif
  clear_stats();
  walker_watch_start();

  for (int round = 0; round < ROUNDS; round++) begin
    string what;
    what = $sformatf("ct_write_wait_crowd round %0d", round);
    for (int p = 0; p < P; p++) set_cut_through(p, '0);
    commit();
    empty_bank_zero(periods, {what, " fill"});

    // Line-rate writers and chains of the last ingress
    for (int p = 0; p < writers; p++) set_cut_through(p, 16'(1) << ((p + 1) % writers));
    commit();
    for (int p = 0; p < MAX_PORTS; p++) src_stall_cycles[p] = 0;
    for (int p = 0; p < MAX_PORTS; p++) first_hold_cycle[p] = 0;
    walker_watch_start();
    crowd_count_begin();
    wait_watch_begin();
    for (int n = 0; n < frames; n++) begin
      for (int p = 0; p < writers; p++) begin
        frame_t frame;
        frame     = make_frame(p, (p + 1) % writers, 513 + $urandom % 256, LEAD_CLASS,
                               LEAD_GROUP);
        frame.gap = (n == 0) ? 2 * p : 0;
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
    cycles(20);
    crowd_count_end(what);
    wait_watch_end(what);
    reached     += wait_reached;
    reached_two += wait_reached_two;
    case_reads  += wait_case_reads;
    if (wait_lead_min < lead_min) lead_min = wait_lead_min;
    if (wait_case_lead_min < case_lead_min) case_lead_min = wait_case_lead_min;
    check_ready_ports(what, writer_mask);
    check_walker_run(what, 1'b0);

    set_pause_all('0);
    drain();
    cycles(WALKER_WINDOW);
  end

  // The crowd must have been reached, or the run proves nothing
`ifndef DTM_TB_GATE
  $display("RESULT ct_write_wait_crowd: %0d crowds with a late next cell (%0d with two), smallest read lead %0d cycles, %0d at %0d crowded cells",
           reached, reached_two, lead_min, case_lead_min, case_reads);
  if (reached == 0) begin
    fail($sformatf("no bank 0 crowd of cut-through cells at t, t+2 and t+4 had a next cell granted %0d or more cycles after its request, so the case was not reached",
                   WAIT_LATE));
  end
`endif

  walker_watch = 1'b0;
  restore_defaults();
  finish_pass($sformatf("%0d crowds with a late next cell, smallest read lead %0d cycles",
                        reached, lead_min));
endtask

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_test_wait(string name, output bit found);
  found = 1'b1;
  case (name)
    "ct_write_wait_crowd": test_ct_write_wait_crowd();
    default:               run_test_lanes(name, found);
  endcase
endtask
