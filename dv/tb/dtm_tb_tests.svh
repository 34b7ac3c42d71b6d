// =============================================================================
// dtm_tb_tests.svh : top-level tests, included in dtm_tb
// =============================================================================

// -----------------------------------------------------------------------------
// Traffic helpers
// -----------------------------------------------------------------------------

function automatic frame_t random_frame(int unsigned src, profile_e profile);
  frame_t frame;
  frame     = make_frame(src, $urandom % P, pick_len(profile), $urandom % CLASSES, $urandom % PGS);
  frame.gap = (($urandom % 100) < 30) ? $urandom % 40 : 0;
  return frame;
endfunction

task automatic send_random(int unsigned per_port, profile_e profile, int unsigned err_pct = 0);
  for (int n = 0; n < per_port; n++) begin
    for (int p = 0; p < P; p++) begin
      frame_t frame;
      frame     = random_frame(p, profile);
      frame.err = ($urandom % 100) < err_pct;
      send(frame);
    end
  end
endtask

task automatic wait_sources(int unsigned limit = 200000);
  longint unsigned deadline;
  deadline = tb_cycle + limit;
  while (!sources_idle()) begin
    @(posedge clk);
    if (tb_cycle > deadline) fail("sources did not finish");
  end
endtask

// =============================================================================
// Functional tests
// =============================================================================

// Every length class to every port, one source per egress at a time
task automatic test_sf_directed();
  int unsigned lengths[] = '{
      1,
      2,
      31,
      32,
      33,
      63,
      64,
      65,
      127,
      128,
      129,
      255,
      256,
      257,
      1500,
      1518,
      4096,
      9215,
      9216
  };
  watchdog_limit = 60000;
  foreach (lengths[k]) begin
    for (int p = 0; p < P; p++) begin
      frame_t frame;
      frame     = make_frame(p, (p + k) % P, lengths[k], $urandom % CLASSES, $urandom % PGS);
      frame.gap = $urandom % 16;
      send(frame);
    end
  end
  finish_pass();
endtask

task automatic test_uc_random();
  watchdog_limit = 120000;
  for (int p = 0; p < P; p++) begin
    src_inner_idle_pct[p] = 10;
    src_junk_user[p]      = 1'b1;
    mac_stall_pct[p]      = 20;
  end
  send_random(100, PROFILE_ANY);
  finish_pass();
endtask

task automatic test_mac_backpressure();
  watchdog_limit = 150000;
  for (int p = 0; p < P; p++) mac_stall_pct[p] = 40 + $urandom % 50;
  send_random(60, PROFILE_SMALL);
  send_random(20, PROFILE_ANY);
  fork
    begin
      for (int burst = 0; burst < 12; burst++) begin
        int unsigned port;
        port = $urandom % P;
        mac_hold[port] = 1'b1;
        cycles(200 + $urandom % 1500);
        mac_hold[port] = 1'b0;
        cycles($urandom % 300);
      end
    end
  join
  finish_pass();
endtask

task automatic test_err_frames();
  watchdog_limit = 120000;
  for (int p = 0; p < P; p++) begin
    src_junk_user[p] = 1'b1;
    mac_stall_pct[p] = 10;
  end
  send_random(90, PROFILE_ANY, 30);
  finish_pass();
endtask

// Frames shorter and longer than their sideband length, among good ones
task automatic test_len_mismatch();
  int unsigned pairs[][2] = '{
      '{65, 64},
      '{64, 65},
      '{128, 129},
      '{129, 128},
      '{256, 384},
      '{384, 256},
      '{9216, 64},
      '{9216, 9300},
      '{1, 32},
      '{32, 1},
      '{1500, 1499},
      '{1500, 1501},
      '{2000, 9216}
  };
  watchdog_limit = 150000;
  for (int n = 0; n < 40; n++) begin
    for (int p = 0; p < P; p++) begin
      frame_t frame;
      frame = random_frame(p, PROFILE_ANY);
      case ($urandom % 4)
        0: begin
          int unsigned cut;
          cut = 1 + $urandom % ((frame.len > 300) ? 300 : frame.len);
          if (cut < frame.len) frame.bytes = frame.len - cut;
          else frame.bytes = frame.len + 1;
        end
        1:       frame.bytes = frame.len + 1 + $urandom % 300;
        2: begin
          int unsigned pick;
          pick        = $urandom % pairs.size();
          frame.len   = pairs[pick][0];
          frame.bytes = pairs[pick][1];
        end
        default: ;
      endcase
      send(frame);
    end
  end
  finish_pass();
endtask

// Frames that the block must drop at the first beat (Sections 3.3 and 7)
task automatic test_mcast_drop();
  watchdog_limit = 100000;
  for (int n = 0; n < 50; n++) begin
    for (int p = 0; p < P; p++) begin
      frame_t frame;
      frame = random_frame(p, PROFILE_SMALL);
      case ($urandom % 8)
        0: begin
          frame.mcast = 1'b1;
          frame.dest  = DEST_W'($urandom % 4096);
        end
        1: begin
          frame.dest = DEST_W'($urandom) | (DEST_W'(1) << ($urandom % P));
          frame.dest = frame.dest | (DEST_W'(1) << ((port_index(frame.dest) + 1) % P));
        end
        2: frame.dest = (P < DEST_W) ? ~DEST_W'((1 << P) - 1) & DEST_W'($urandom) : '0;
        3: begin
          frame.len   = 0;
          frame.bytes = 1 + $urandom % 128;
        end
        4: begin
          frame.len   = MAX_FRAME + 1 + $urandom % (16383 - MAX_FRAME);
          frame.bytes = 64 + $urandom % 1000;
        end
        default: ;
      endcase
      send(frame);
    end
  end
  finish_pass();
endtask

function automatic int unsigned port_index(logic [DEST_W-1:0] dest);
  for (int p = 0; p < P; p++) begin
    if (dest[p]) return p;
  end
  return 0;
endfunction

// -----------------------------------------------------------------------------
// Admission thresholds
// -----------------------------------------------------------------------------

// One source, spaced frames, egress paused: the model knows every counter
task automatic send_spaced(int unsigned src, int unsigned dst, int unsigned count, int unsigned len,
                           int unsigned tc, int unsigned pg);
  for (int n = 0; n < count; n++) begin
    frame_t frame;
    frame     = make_frame(src, dst, len, tc, pg);
    frame.gap = 8;
    send(frame);
  end
endtask

task automatic settle_and_check(string phase);
  wait_sources();
  cycles(100);
  check_occupancy();
  $display("INFO %s: %0d cells held, %0d frames dropped so far", phase, sb.held_cells,
           sb.verdicts[VERDICT_DROP]);
endtask

task automatic test_adm_drop();
  watchdog_limit = 150000;

  // Queue threshold of a lossy class
  request_pause(3, 8'h04);
  cycles(10);
  set_shared_size(400);
  set_class(2, 1'b0, 1'b0, 2);
  send_spaced(1, 3, 40, 1500, 2, 1);
  settle_and_check("queue threshold");
  if (sb.verdicts[VERDICT_DROP] == 0) fail("queue threshold phase produced no drop");
  request_pause(3, 8'h00);
  drain();

  // Group threshold, where a lossless class skips the queue threshold
  request_pause(0, 8'h10);
  request_pause(2, 8'h10);
  cycles(10);
  set_class(4, 1'b1, 1'b0, 0);
  set_pg(2, 0, 2);
  send_spaced(3, 0, 15, 2000, 4, 2);
  send_spaced(3, 2, 15, 1000, 4, 2);
  settle_and_check("group threshold");
  request_pause(0, 8'h00);
  request_pause(2, 8'h00);
  drain();

  // Minimum only, with no shared pool
  request_pause(1, 8'hff);
  cycles(10);
  set_shared_size(0);
  set_pg(3, 40, 1);
  set_pg(4, 0, 1);
  send_spaced(0, 1, 60, 64, 0, 3);
  send_spaced(2, 1, 10, 200, 5, 4);
  settle_and_check("minimum");
  request_pause(1, 8'h00);
  drain();

  // Descriptor limit of the slice of ports 2 and 3
  request_pause(2, 8'hff);
  request_pause(3, 8'hff);
  cycles(10);
  set_shared_size(TOTAL_CELLS - P * MAX_CELLS - PGS * 16 * P);
  set_pg(5, 0, 1);
  set_slice_desc_limit(10);
  send_spaced(0, 2, 8, 64, 1, 5);
  send_spaced(1, 3, 8, 64, 6, 5);
  settle_and_check("slice descriptors");
  request_pause(2, 8'h00);
  request_pause(3, 8'h00);
  drain();

  // Defaults back, then a short burst that must all pass
  set_slice_desc_limit(CFG.slice_lanes * (CFG.lane_descs - 16));
  set_class(2, 1'b0, 1'b0, 1);
  set_class(4, 1'b0, 1'b0, 1);
  for (int g = 0; g < PGS; g++) set_pg(g, 16, 1);
  send_random(10, PROFILE_SMALL);
  finish_pass($sformatf(
              "admission verdicts: %0d admit, %0d drop, %0d either",
              sb.verdicts[VERDICT_ADMIT],
              sb.verdicts[VERDICT_DROP],
              sb.verdicts[VERDICT_EITHER]
              ));
endtask

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------

task automatic test_reset_traffic();
  watchdog_limit = 150000;
  for (int p = 0; p < P; p++) mac_stall_pct[p] = 15;
  send_random(120, PROFILE_ANY);
  cycles(2000 + $urandom % 4000);
  apply_reset(1 + $urandom % 20);
  wait_out_of_reset();
  cycles(1 + $urandom % 1000);
  apply_reset(1 + $urandom % 5);
  wait_out_of_reset();
  finish_pass();
endtask

task automatic test_reset_full();
  watchdog_limit = 150000;
  set_pause_all(8'hff);
  send_random(30, PROFILE_ANY);
  wait_sources();
  cycles(200);
  check_occupancy();
  if (sb.held_cells == 0) fail("queues did not fill before reset");
  $display("INFO %0d cells queued before reset", sb.held_cells);
  apply_reset(3);
  wait_out_of_reset();
  check_counters();
  set_pause_all(8'h00);
  send_random(30, PROFILE_ANY);
  finish_pass();
endtask

// A read, a write and ingress frames in the first cycle after each reset
task automatic test_reset_first_cycle();
  logic            [31:0] value;
  logic            [ 1:0] resp;
  longint unsigned        release_cycle;
  watchdog_limit = 60000;
  for (int round = 0; round < 3; round++) begin
    apply_reset(2 + $urandom % 4);
    for (int p = 0; p < P; p++) send(random_frame(p, PROFILE_SMALL));
    for (int p = 0; p < P; p++) src_queue[p][0].gap = 0;
    u_axil.read_accept_cycle  = 0;
    u_axil.write_accept_cycle = 0;
    u_axil.random_order       = 1'b0;
    u_axil.write_order        = 0;
    rst_n <= 1'b1;
    @(posedge clk);

    // The first cycle after reset ends is the third with rst_n high
    release_cycle = tb_cycle + 2;
    case (round)
      0: begin
        u_axil.read(REG_ID, value, resp);
        if (resp != 2'b00 || value != 32'h44544D01) fail($sformatf("first read gave %h", value));
      end
      1: begin
        u_axil.write(REG_XON_HYST, 32'h0000_1234, 4'hf, resp);
        if (resp != 2'b00) fail("first write not OKAY");
        expect_reg(REG_XON_HYST, 32'h1234, 32'h1234, "XON_HYST after first-cycle write");
      end
      default: begin
        fork
          u_axil.read(REG_SHARED_SIZE, value, resp);
          u_axil.write_ok(REG_XON_HYST, 32'h0000_0042);
        join
        if (value != sb.shared_size) fail($sformatf("first-cycle SHARED_SIZE read %0d", value));
      end
    endcase
    if (round != 1 && u_axil.read_accept_cycle != release_cycle) begin
      fail($sformatf(
           "read accepted in cycle %0d, expected %0d", u_axil.read_accept_cycle, release_cycle));
    end
    if (round != 0 && u_axil.write_accept_cycle != release_cycle) begin
      fail($sformatf(
           "write accepted in cycle %0d, expected %0d", u_axil.write_accept_cycle, release_cycle));
    end
    if (first_cycle_beats != P) begin
      fail($sformatf(
           "%0d ingress beats taken in the first cycle after reset, expected %0d",
           first_cycle_beats,
           P
           ));
    end
    u_axil.random_order = 1'b1;
    wait_sources();
    drain();
    check_counters();
  end
  finish_pass();
endtask

// -----------------------------------------------------------------------------
// Pause
// -----------------------------------------------------------------------------

task automatic test_pause();
  int unsigned targets[3] = '{0, P / 2 - 1, P - 1};
  longint unsigned stop;
  watchdog_limit = 150000;
  for (int k = 0; k < 3; k++) mac_pause_delay[targets[k]] = $urandom % 12;
  stop = tb_cycle + 25000;
  fork
    // Oversubscribed classes toward three egress ports
    begin
      while (tb_cycle < stop) begin
        for (int p = 0; p < P; p++) begin
          if (src_queue[p].size() < 2) begin
            frame_t frame;
            frame = make_frame(p, targets[$urandom%3], pick_len(PROFILE_SMALL), $urandom % 4,
                               $urandom % PGS);
            frame.gap = $urandom % 40;
            send(frame);
          end
        end
        @(posedge clk);
      end
    end
    // Random pause patterns, held long enough for the queues to build
    begin
      while (tb_cycle < stop) begin
        for (int k = 0; k < 3; k++) begin
          if (($urandom % 8) == 0) request_pause(targets[k], 8'($urandom) & 8'h0f);
        end
        cycles(50 + $urandom % 400);
      end
      for (int k = 0; k < 3; k++) request_pause(targets[k], 8'h00);
    end
  join
  finish_pass($sformatf("most late starts in one pause interval: %0d", sb.most_late_starts()));
endtask

// Cycles one frame of len bytes takes on the wire at line rate, rounded up
function automatic int unsigned frame_cycles(int unsigned len);
  return (wire_milli(len) + RATE_100G_MILLI - 1) / RATE_100G_MILLI;
endfunction

// Frames of one class queue behind a MAC that holds tready low, so the port
// holds every packet it can before pause_rx rises. A negative release offset
// lets the MAC run for that many cycles before the rise.
task automatic pause_worst_round(int unsigned src, int unsigned dst, int unsigned tc,
                                 int unsigned len, int unsigned count, int release_offset,
                                 int other_tc);
  int unsigned     other_src;
  int unsigned     hold;
  int unsigned     admitted;
  longint unsigned released;
  longint unsigned deadline;
  admitted = sb.verdicts[VERDICT_ADMIT];

  // Fill behind a held MAC
  mac_hold[dst] = 1'b1;
  for (int n = 0; n < count; n++) send(make_frame(src, dst, len, tc, $urandom % PGS));
  other_src = (src + 1) % P;
  if (other_tc >= 0) begin
    for (int n = 0; n < count; n++) begin
      send(make_frame(other_src, dst, len, other_tc, $urandom % PGS));
    end
  end
  wait_sources();
  cycles(300);

  // The order check below is strict only when no frame may be dropped
  if (sb.verdicts[VERDICT_ADMIT] - admitted != ((other_tc >= 0) ? 2 * count : count)) begin
    fail("frames of the worst-case pause scenario were not all certain of admission");
  end

  // Pause and release
  if (release_offset < 0) begin
    mac_hold[dst] = 1'b0;
    cycles(-release_offset);
    request_pause(dst, CLASSES'(1) << tc);
  end else begin
    request_pause(dst, CLASSES'(1) << tc);
    cycles(release_offset);
    mac_hold[dst] = 1'b0;
  end

  // Hold the pause well past the allowed starts and any other class
  hold = (PAUSE_LATE_STARTS + 2 + ((other_tc >= 0) ? count : 0)) * (frame_cycles(len) + 4) + 500;
  cycles(hold);
  if (other_tc >= 0 && sb.pending[dst][other_tc] != 0) begin
    fail($sformatf(
         "port %0d still held %0d frames of class %0d after %0d cycles with only class %0d paused",
         dst,
         sb.pending[dst][other_tc],
         other_tc,
         hold,
         tc
         ));
  end
  $display("INFO pause_worst: %0d x %0d bytes, port %0d class %0d, release %0d: %0d late starts",
           count, len, dst, tc, release_offset, sb.latest_late_starts(dst, tc));

  // Release the pause, then the rest must follow in order
  request_pause(dst, '0);
  released = tb_cycle;
  deadline = tb_cycle + longint'((count + 2) * (frame_cycles(len) + 4) + 2000);
  while (sb.pending[dst][tc] != 0 || mac_busy[dst]) begin
    @(posedge clk);
    if (tb_cycle > deadline) begin
      fail($sformatf(
           "port %0d class %0d still held %0d frames %0d cycles after pause_rx fell",
           dst,
           tc,
           sb.pending[dst][tc],
           tb_cycle - released
           ));
    end
  end
  cycles(20);
endtask

task automatic test_pause_worst();
  int release_offsets[] = '{0, 1, 2, 3, 4, 6, 10, -1, -2, -5};
  watchdog_limit = 200000;
  for (int p = 0; p < P; p++) mac_pause_delay[p] = 0;

  // Small frames, tready released around the rise
  foreach (release_offsets[k]) begin
    pause_worst_round($urandom % P, $urandom % P, $urandom % CLASSES, 64, 24, release_offsets[k],
                      -1);
  end

  // A second class stays eligible while the first is paused
  for (int k = 0; k < 2; k++) begin
    int unsigned tc;
    tc = $urandom % CLASSES;
    pause_worst_round($urandom % P, $urandom % P, tc, 64, 24, k, (tc + 1 + $urandom % 7) % CLASSES);
  end

  // Large frames
  pause_worst_round($urandom % P, $urandom % P, $urandom % CLASSES, 1500, 16, 0, -1);
  pause_worst_round($urandom % P, $urandom % P, $urandom % CLASSES, 1500, 16, 5, -1);
  pause_worst_round($urandom % P, $urandom % P, $urandom % CLASSES, 1500, 16, -30, -1);
  pause_worst_round($urandom % P, $urandom % P, $urandom % CLASSES, MAX_FRAME, 10, 0, -1);
  finish_pass($sformatf("most late starts in one pause interval: %0d", sb.most_late_starts()));
endtask

// -----------------------------------------------------------------------------
// Register map
// -----------------------------------------------------------------------------

typedef enum int {
  ACCESS_RO   = 0,
  ACCESS_RW   = 1,
  ACCESS_RW1C = 2
} access_e;

typedef struct {
  string           name;
  logic [15:0]     addr;
  access_e access;
  logic [31:0]     reset;
  logic [31:0]     mask;
} reg_spec_t;

reg_spec_t reg_table[$];

function automatic void add_reg(string name, logic [15:0] addr, access_e access, logic [31:0] reset,
                                logic [31:0] mask);
  reg_table.push_back('{name, addr, access, reset, mask});
endfunction

function automatic void build_reg_table();
  logic [31:0] build;
  build = {16'(CFG.bank_rows), 8'(CFG.banks), 8'(CFG.ports)};
  reg_table.delete();
  add_reg("ID", REG_ID, ACCESS_RO, 32'h44544D01, '0);
  add_reg("BUILD", REG_BUILD, ACCESS_RO, build, '0);
  add_reg("INT_STATUS", REG_INT_STATUS, ACCESS_RW1C, 0, 32'hf);
  add_reg("INT_ENABLE", REG_INT_ENABLE, ACCESS_RW, 0, 32'hf);
  add_reg("FREE_CELLS", REG_FREE_CELLS, ACCESS_RO, TOTAL_CELLS, '0);
  add_reg("ECC_SBE_COUNT", REG_ECC_SBE_COUNT, ACCESS_RO, 0, '0);
  add_reg("ECC_DBE_COUNT", REG_ECC_DBE_COUNT, ACCESS_RO, 0, '0);
  add_reg("SHARED_SIZE", REG_SHARED_SIZE, ACCESS_RW, TOTAL_CELLS - P * MAX_CELLS - PGS * 16 * P,
          32'h1ffff);
  add_reg("SLICE_DESC_LIMIT", REG_SLICE_DESC_LIMIT, ACCESS_RW,
          CFG.slice_lanes * (CFG.lane_descs - 16), 32'hffff);
  add_reg("XON_HYST", REG_XON_HYST, ACCESS_RW, 32, 32'hffff);
  add_reg("EGR_CFG", REG_EGR_CFG, ACCESS_RW, 32'h23, 32'hff);
  for (int c = 0; c < CLASSES; c++) begin
    add_reg($sformatf("CLASS_CFG[%0d]", c), reg_class(c, 'h0), ACCESS_RW, 0, 32'h7);
    add_reg($sformatf("QUANTUM[%0d]", c), reg_class(c, 'h4), ACCESS_RW, 2048, 32'hffff);
    add_reg($sformatf("QUEUE_DT[%0d]", c), reg_class(c, 'h8), ACCESS_RW, 1, 32'h7);
  end
  for (int g = 0; g < PGS; g++) begin
    add_reg($sformatf("PG_MIN[%0d]", g), reg_pg(g, 'h0), ACCESS_RW, 16, 32'hffff);
    add_reg($sformatf("PG_DT[%0d]", g), reg_pg(g, 'h4), ACCESS_RW, 1, 32'h7);
    add_reg($sformatf("PG_XOFF[%0d]", g), reg_pg(g, 'h8), ACCESS_RW, 1024, 32'hffff);
    add_reg($sformatf("PG_HEADROOM[%0d]", g), reg_pg(g, 'hC), ACCESS_RW, 420, 32'hffff);
  end
  for (int p = 0; p < P; p++) begin
    add_reg($sformatf("PORT_CFG[%0d]", p), reg_port(p, 'h0), ACCESS_RW, 0, 32'h3);
    add_reg($sformatf("PORT_CT[%0d]", p), reg_port(p, 'h4), ACCESS_RW, 0, 32'((64'd1 << P) - 1));
    add_reg($sformatf("PORT_CT_START[%0d]", p), reg_port(p, 'h8), ACCESS_RW, 2, 32'h7f);
  end
  for (int p = 0; p < P; p++) begin
    add_reg($sformatf("RX_PKTS[%0d]", p), reg_stat(p, OFS_RX_PKTS), ACCESS_RO, 0, '0);
    add_reg($sformatf("RX_BYTES[%0d]", p), reg_stat(p, OFS_RX_BYTES), ACCESS_RO, 0, '0);
    add_reg($sformatf("RX_DROP[%0d]", p), reg_stat(p, OFS_RX_DROP), ACCESS_RO, 0, '0);
    add_reg($sformatf("RX_ERR[%0d]", p), reg_stat(p, OFS_RX_ERR), ACCESS_RO, 0, '0);
    add_reg($sformatf("TX_PKTS[%0d]", p), reg_stat(p, OFS_TX_PKTS), ACCESS_RO, 0, '0);
    add_reg($sformatf("TX_BYTES[%0d]", p), reg_stat(p, OFS_TX_BYTES), ACCESS_RO, 0, '0);
    add_reg($sformatf("TX_ERR[%0d]", p), reg_stat(p, OFS_TX_ERR), ACCESS_RO, 0, '0);
  end
  for (int q = 0; q < Q; q++) begin
    add_reg($sformatf("Q_DEPTH[%0d]", q), reg_queue(q, 'h0), ACCESS_RO, 0, '0);
    add_reg($sformatf("Q_DROP[%0d]", q), reg_queue(q, 'h4), ACCESS_RO, 0, '0);
  end
endfunction

function automatic logic [31:0] strobe_mask(logic [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction

import "DPI-C" function int dtm_regs_count();
import "DPI-C" function string dtm_regs_name(input int index);
import "DPI-C" function int unsigned dtm_regs_offset(input int index);
import "DPI-C" function int dtm_regs_access(input int index);
import "DPI-C" function int unsigned dtm_regs_reset(input int index);
import "DPI-C" function int unsigned dtm_regs_mask(input int index);

task automatic check_value(reg_spec_t entry, logic [31:0] expected, string when);
  logic [31:0] value;
  logic [ 1:0] resp;
  u_axil.read(entry.addr, value, resp);
  if (resp != 2'b00) fail($sformatf("%s read answered %0d %s", entry.name, resp, when));
  if (value != expected) begin
    fail($sformatf("%s read %h, expected %h %s", entry.name, value, expected, when));
  end
endtask

task automatic expect_slverr(logic [15:0] addr, bit write_too);
  logic [31:0] value;
  logic [ 1:0] resp;
  u_axil.read(addr, value, resp);
  if (resp != 2'b10 || value != 0) begin
    fail($sformatf(
         "read of 0x%04h answered %0d with %h, expected SLVERR and zero", addr, resp, value));
  end
  if (write_too) begin
    u_axil.write(addr, 32'hffff_ffff, 4'hf, resp);
    if (resp != 2'b10) fail($sformatf("write of 0x%04h answered %0d, expected SLVERR", addr, resp));
  end
endtask

task automatic test_regs();
  logic        [31:0] value;
  logic        [31:0] expected;
  logic        [31:0] pattern;
  logic        [ 3:0] strb;
  logic        [ 1:0] resp;
  int                 header_count;
  int unsigned        header_matched;
  watchdog_limit = 200000;
  build_reg_table();

  // Reset values
  foreach (reg_table[k]) check_value(reg_table[k], reg_table[k].reset, "after reset");

  // Access types and byte strobes
  foreach (reg_table[k]) begin
    reg_spec_t entry;
    entry   = reg_table[k];
    pattern = {$urandom};
    case (entry.access)
      ACCESS_RW: begin
        u_axil.write_ok(entry.addr, pattern);
        check_value(entry, pattern & entry.mask, "after a full write");
        strb     = 4'($urandom);
        value    = {$urandom};
        expected = ((pattern & ~strobe_mask(strb)) | (value & strobe_mask(strb))) & entry.mask;
        u_axil.write(entry.addr, value, strb, resp);
        if (resp != 2'b00) fail($sformatf("%s strobed write answered %0d", entry.name, resp));
        check_value(entry, expected, $sformatf("after a write with strobes %b", strb));
        u_axil.write_ok(entry.addr, entry.reset);
      end
      ACCESS_RW1C: begin
        u_axil.write_ok(entry.addr, 32'hffff_ffff);
        check_value(entry, 0, "after writing ones");
      end
      default: begin
        u_axil.write_ok(entry.addr, ~entry.reset);
        check_value(entry, entry.reset, "after a write to a read-only register");
      end
    endcase
  end

  // Unmapped and misaligned addresses
  begin
    logic [15:0] unmapped[$];
    unmapped = '{
        16'h0008,
        16'h0020,
        16'h003C,
        16'h0050,
        16'h00FC,
        16'h010C,
        16'(16'h0100 + 16'h10 * CLASSES),
        16'(16'h0200 + 16'h10 * PGS),
        16'h040C,
        16'(16'h0400 + 16'h10 * P),
        16'h101C,
        16'h103C,
        16'(16'h1000 + 16'h40 * P),
        16'h2008,
        16'h200C,
        16'(16'h2000 + 16'h10 * Q),
        16'h3000,
        16'h8000,
        16'hFFFC
    };
    foreach (unmapped[k]) expect_slverr(unmapped[k], 1'b1);
    for (int k = 0; k < 12; k++) begin
      reg_spec_t entry;
      entry = reg_table[$urandom%reg_table.size()];
      expect_slverr(entry.addr | 16'(1 + $urandom % 3), 1'b1);
    end
    foreach (reg_table[k]) check_value(reg_table[k], reg_table[k].reset, "after SLVERR writes");
  end

  // Read and write of one address accepted in the same cycle
  u_axil.random_order = 1'b0;
  u_axil.write_order  = 0;
  for (int k = 0; k < 8; k++) begin
    logic [31:0] previous;
    pattern = {$urandom} & 32'hffff;
    read_reg(REG_XON_HYST, previous);
    fork
      u_axil.read(REG_XON_HYST, value, resp);
      u_axil.write_ok(REG_XON_HYST, pattern);
    join
    if (u_axil.read_accept_cycle == u_axil.write_accept_cycle && value != previous) begin
      fail($sformatf(
           "read in the cycle of a write returned %h, expected the old %h", value, previous));
    end
  end
  u_axil.write_ok(REG_XON_HYST, 32);
  u_axil.random_order = 1'b1;

  // Register header, seen through DPI-C
  header_count = dtm_regs_count();
  header_matched = 0;
  for (int i = 0; i < header_count; i++) begin
    int    index;
    string name;
    bit    same;
    name  = dtm_regs_name(i);
    index = -1;
    foreach (reg_table[k]) begin
      if (reg_table[k].addr == 16'(dtm_regs_offset(i))) index = k;
    end
    if (index < 0) fail($sformatf("header entry %s is not in the register map", name));
    same = int'(reg_table[index].access) == dtm_regs_access(i);

    // The header gives full-build values for registers that depend on the build
    if (CFG == FULL_CFG || !(name inside {"BUILD", "FREE_CELLS", "SHARED_SIZE",
                                          "SLICE_DESC_LIMIT", "PORT_CT[0]"})) begin
      same = same && reg_table[index].reset == dtm_regs_reset(i);
      same = same && reg_table[index].mask == dtm_regs_mask(i);
    end
    if (!same) fail($sformatf("header entry %s disagrees with the register map", name));
    header_matched++;
  end
  if (header_count == 0) fail("register header table is empty");
  test_over = 1'b1;
  $display("INFO regs: %0d registers walked, %0d header entries matched", reg_table.size(),
           header_matched);
  $display("TEST %s PASS", test_name);
  $finish;
endtask

// =============================================================================
// Performance tests
// =============================================================================

localparam int unsigned PERF_WARMUP = 5000;
localparam int unsigned PERF_WINDOW = 200000;
localparam real PERF_TARGET = 100.0;
localparam real PERF_TOLERANCE = 0.5;

typedef struct {
  int unsigned len;
  int unsigned dst[MAX_PORTS];
} round_t;

// One frame per port and round, destinations a random permutation, so every
// egress port is offered exactly its line rate.
function automatic round_t make_round(profile_e profile);
  round_t      round;
  int unsigned order [$];
  for (int p = 0; p < P; p++) order.push_back(p);
  order.shuffle();
  round.len = pick_len(profile);
  for (int p = 0; p < P; p++) round.dst[p] = order[p];
  return round;
endfunction

task automatic start_window();
  window_start = tb_cycle + PERF_WARMUP;
  window_end   = window_start + PERF_WINDOW;
  sb.reset_ideal();
  clear_stats();
endtask

// Smallest of ingress rate and egress bytes against the ideal switch
function automatic real perf_figure(bit check_ingress[MAX_PORTS], bit check_egress[MAX_PORTS]);
  real figure;
  real ingress;
  real egress;
  figure = 1000.0;
  for (int p = 0; p < P; p++) begin
    ingress = 100.0 * real'(src_window_milli[p]) / (real'(PERF_WINDOW) * real'(RATE_100G_MILLI));
    egress  = (sb.ideal_bytes[p] > 0.0) ? 100.0 * real'(mac_window_bytes[p]) / sb.ideal_bytes[p] : 100.0;
    $display("INFO port %2d ingress %7.3f%% egress %7.3f%% of ideal (%0d of %0.0f bytes)", p,
             ingress, egress, mac_window_bytes[p], sb.ideal_bytes[p]);
    if (check_ingress[p] && ingress < figure) figure = ingress;
    if (check_egress[p] && egress < figure) figure = egress;
  end
  return figure;
endfunction

task automatic perf_verdict(real figure, string extra_failure);
  $display("RESULT %s %0.2f%% target %0.0f%%", test_name, figure, PERF_TARGET);
  drain(150000, 3000);
  check_counters();
  if (extra_failure != "") fail(extra_failure);
  if (figure < PERF_TARGET - PERF_TOLERANCE) begin
    fail($sformatf("figure %0.2f%% below %0.2f%%", figure, PERF_TARGET - PERF_TOLERANCE));
  end
  test_over = 1'b1;
  $display("INFO %s: %0d frames delivered in %0d cycles", test_name, sb.delivered, tb_cycle);
  $display("TEST %s PASS", test_name);
  $finish;
endtask

task automatic test_perf(profile_e profile, bit one_class);
  round_t      rounds    [        $];
  int unsigned next_round[MAX_PORTS];
  bit          all_ports [MAX_PORTS];
  real         figure;
  string       problem;
  watchdog_limit = PERF_WARMUP + PERF_WINDOW + 200000;
  for (int p = 0; p < MAX_PORTS; p++) begin
    next_round[p] = 0;
    all_ports[p]  = (p < P);
  end
  start_window();
  while (tb_cycle < window_end) begin
    for (int p = 0; p < P; p++) begin
      while (src_queue[p].size() < 2) begin
        int unsigned k;
        int unsigned dst;
        k = next_round[p]++;
        if (k >= rounds.size()) rounds.push_back(make_round(profile));
        dst = rounds[k].dst[p];
        send(make_frame(
             p, dst, rounds[k].len, one_class ? dst % CLASSES : $urandom % CLASSES, $urandom % PGS
             ));
      end
    end
    @(posedge clk);
  end
  for (int p = 0; p < P; p++) src_queue[p].delete();
  figure  = perf_figure(all_ports, all_ports);
  problem = "";
  for (int p = 0; p < P; p++) begin
    if (src_stall_cycles[p] != 0 && problem == "") begin
      problem = $sformatf("ingress %0d held off for %0d cycles", p, src_stall_cycles[p]);
    end
  end
  drain(150000, 3000);
  if (sb.verdicts[VERDICT_DROP] != 0 || sb.either_dropped != 0) begin
    problem = $sformatf("%0d frames dropped", sb.verdicts[VERDICT_DROP] + sb.either_dropped);
  end
  if (problem != "") $display("INFO %s", problem);
  perf_verdict(figure, problem);
endtask

// 15 senders put half their frames on port 0, the rest on ports 2 and up.
// Port 1 shares the slice descriptor limit with port 0, so it gets no
// background traffic.
task automatic test_perf_incast();
  bit    ingress_ports[MAX_PORTS];
  bit    egress_ports[MAX_PORTS];
  real   figure;
  string problem;
  watchdog_limit = PERF_WARMUP + PERF_WINDOW + 300000;
  for (int p = 0; p < MAX_PORTS; p++) begin
    ingress_ports[p] = (p >= 1 && p < P);
    egress_ports[p]  = (p == 0 || (p >= 2 && p < P));
  end
  start_window();
  while (tb_cycle < window_end) begin
    for (int p = 1; p < P; p++) begin
      while (src_queue[p].size() < 2) begin
        int unsigned dst;
        dst = (($urandom % 2) == 0) ? 0 : 2 + $urandom % (P - 2);
        send(make_frame(p, dst, 64, $urandom % CLASSES, $urandom % PGS));
      end
    end
    @(posedge clk);
  end
  for (int p = 0; p < P; p++) src_queue[p].delete();
  figure  = perf_figure(ingress_ports, egress_ports);
  problem = "";
  for (int p = 1; p < P; p++) begin
    if (src_stall_cycles[p] != 0 && problem == "") begin
      problem = $sformatf("ingress %0d held off for %0d cycles", p, src_stall_cycles[p]);
    end
  end
  $display("INFO incast verdicts: %0d admit, %0d either, %0d drop", sb.verdicts[VERDICT_ADMIT],
           sb.verdicts[VERDICT_EITHER], sb.verdicts[VERDICT_DROP]);
  perf_verdict(figure, problem);
endtask

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_test(string name);
  case (name)
    "sf_directed":       test_sf_directed();
    "uc_random":         test_uc_random();
    "mac_backpressure":  test_mac_backpressure();
    "err_frames":        test_err_frames();
    "len_mismatch":      test_len_mismatch();
    "mcast_drop":        test_mcast_drop();
    "adm_drop":          test_adm_drop();
    "reset_traffic":     test_reset_traffic();
    "reset_full":        test_reset_full();
    "reset_first_cycle": test_reset_first_cycle();
    "pause":             test_pause();
    "pause_worst":       test_pause_worst();
    "regs":              test_regs();
    "perf_uniform_64":   test_perf(PROFILE_64, 1'b0);
    "perf_mixed":        test_perf(PROFILE_MIXED, 1'b0);
    "perf_one_class":    test_perf(PROFILE_64, 1'b1);
    "perf_jumbo":        test_perf(PROFILE_JUMBO, 1'b0);
    "perf_incast":       test_perf_incast();
    default:             fail($sformatf("unknown test %s", name));
  endcase
endtask
