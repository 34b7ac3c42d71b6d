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
  commit();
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
  set_pg_headroom(2, 96);
  commit();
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
  commit();
  send_spaced(0, 1, 60, 64, 0, 3);
  send_spaced(2, 1, 10, 200, 5, 4);
  settle_and_check("minimum");
  request_pause(1, 8'h00);
  drain();

  // Descriptor limit of the slice of ports 2 and 3
  request_pause(2, 8'hff);
  request_pause(3, 8'hff);
  cycles(10);
  set_shared_size(RESET_VALUES.shared_size);
  set_pg(5, 0, 1);
  set_slice_desc_limit(10);
  commit();
  send_spaced(0, 2, 8, 64, 1, 5);
  send_spaced(1, 3, 8, 64, 6, 5);
  settle_and_check("slice descriptors");
  request_pause(2, 8'h00);
  request_pause(3, 8'h00);
  drain();

  // Descriptor limit of one port, the other port of its slice unaffected
  request_pause(2, 8'hff);
  request_pause(3, 8'hff);
  cycles(10);
  set_slice_desc_limit(sb.default_slice_desc_limit());
  set_port_desc_limit(6);
  commit();
  send_spaced(0, 2, 9, 64, 1, 5);
  send_spaced(1, 3, 5, 64, 6, 5);
  settle_and_check("port descriptors");
  request_pause(2, 8'h00);
  request_pause(3, 8'h00);
  drain();

  // Defaults back, then a short burst that must all pass
  restore_defaults();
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
  // Four counter checks of the full build at up to 8 cycles a read
  watchdog_limit = 120000;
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
        if (resp != 2'b00 || value != BLOCK_ID) fail($sformatf("first read gave %h", value));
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
        if (value != sb.shadow.shared_size) begin
          fail($sformatf("first-cycle SHARED_SIZE read %0d", value));
        end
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

  // A round the build cannot hold for certain is left out
  count = pause_worst_count(len, count, (other_tc >= 0) ? 2 : 1);
  if (count == 0) begin
    $display("INFO pause_worst: %0d-byte frames do not fit for certain, round left out", len);
    return;
  end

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

// Frames per class of a round, cut to what the build admits for certain. The
// band of one busy egress port and of the frames of the last few cycles is
// charged on top, and the minimum pool is left out, so the count is safe.
function automatic int unsigned pause_worst_count(int unsigned len, int unsigned count,
                                                  int unsigned streams);
  int n;
  int band_cells;
  int band_descs;
  int pool;
  int fitted;
  int shift;
  n          = int'(cells_of(len));
  shift      = 0;
  for (int c = 0; c < CLASSES; c++) if (int'(sb.act.queue_dt[c]) > shift) shift = sb.act.queue_dt[c];
  for (int g = 0; g < PGS; g++) if (int'(sb.act.pg_dt[g]) > shift) shift = sb.act.pg_dt[g];
  band_cells = int'(EGRESS_AHEAD_CELLS) + int'(streams) * n *
               ((int'(CONCURRENT_CYCLES) * BEAT_BYTES + int'(len) - 1) / int'(len));
  band_descs = int'(EGRESS_AHEAD_DESCS + streams * CONCURRENT_CYCLES);
  fitted     = 0;
  for (int k = 1; k <= int'(count); k++) begin
    pool = int'(sb.act.shared_size) - int'(streams) * k * n - band_cells;
    if (pool < 0 || k * n + band_cells > (pool >> shift)) break;
    if (int'(streams) * k + band_descs > int'(sb.act.port_desc_limit)) break;
    fitted = k;
  end
  return fitted;
endfunction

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

// =============================================================================
// Performance tests
// =============================================================================

localparam int unsigned PERF_WARMUP = 5000;
localparam int unsigned PERF_WINDOW = 200000;
localparam real PERF_TARGET = 100.0;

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

// Longest frame of a profile, which sets the pass margin
function automatic int unsigned profile_max_len(profile_e profile);
  case (profile)
    PROFILE_64:       return 64;
    PROFILE_129:      return 129;
    PROFILE_SMALL:    return 256;
    PROFILE_STANDARD: return 1518;
    default:          return MAX_FRAME;
  endcase
endfunction

task automatic perf_verdict(real figure, string extra_failure, int unsigned max_len);
  real pass_at;
  pass_at = PERF_TARGET - perf_margin_pct(max_len, PERF_WINDOW);
  $display("RESULT %s %0.2f%% target %0.0f%%", test_name, figure, PERF_TARGET);
  $display("INFO %s: figure %0.3f%%, met at %0.3f%% with frames up to %0d bytes", test_name,
           figure, pass_at, max_len);
  drain(150000, 3000);
  check_counters();
  if (extra_failure != "") fail(extra_failure);
  if (figure < pass_at) begin
    fail($sformatf("figure %0.3f%% below %0.3f%%", figure, pass_at));
  end
  test_over = 1'b1;
  $display("INFO %s: %0d frames delivered in %0d cycles", test_name, sb.delivered, tb_cycle);
  $display("TEST %s PASS", test_name);
  $finish;
endtask

// Refused copies by reason and frames dropped at the first beat, as the
// block counts them
task automatic report_drops();
  string       names  [REASONS] = '{"SHARED", "QUEUE", "DESC", "WRED", "LOSSLESS"};
  longint unsigned value;
  logic     [31:0] word;
  longint unsigned totals [REASONS];
  for (int r = 0; r < REASONS; r++) totals[r] = 0;
  for (int p = 0; p < P; p++) begin
    string line;
    line = "";
    for (int r = 0; r < REASONS; r++) begin
      longint unsigned port_total;
      port_total = 0;
      for (int c = 0; c < CLASSES; c++) begin
        read_reg(reg_queue(CLASSES * p + c, OFS_Q_DROP_SHARED + 4 * r), word);
        port_total += word;
      end
      totals[r] += port_total;
      line = {line, $sformatf(" %s %0d", names[r], port_total)};
    end
    read_counter64(reg_stat(p, OFS_RX_DROP), value);
    $display("INFO port %2d RX_DROP %0d, refused copies toward it:%s", p, value, line);
  end
  $display("INFO refused copies: SHARED %0d QUEUE %0d DESC %0d WRED %0d LOSSLESS %0d", totals[0],
           totals[1], totals[2], totals[3], totals[4]);
endtask

// Permutation rounds, or with random_dest every frame's egress port drawn
// uniformly and on its own
task automatic test_perf(profile_e profile, bit one_class, bit ct = 1'b0, bit random_dest = 1'b0);
  round_t      rounds    [        $];
  int unsigned next_round[MAX_PORTS];
  bit          measured  [MAX_PORTS];
  real         figure;
  string       problem;
  watchdog_limit = PERF_WARMUP + PERF_WINDOW + 200000;
  for (int p = 0; p < MAX_PORTS; p++) begin
    next_round[p] = 0;
    measured[p]   = (p < P);
  end
  if (ct) begin
    for (int p = 0; p < P; p++) set_cut_through(p, 16'((32'd1 << P) - 1));
    commit();
  end
  start_window();
  while (tb_cycle < window_end) begin
    for (int p = 0; p < P; p++) begin
      while (src_queue[p].size() < 2) begin
        int unsigned k;
        int unsigned dst;
        int unsigned len;
        if (random_dest) begin
          dst = $urandom % P;
          len = pick_len(profile);
        end else begin
          k = next_round[p]++;
          if (k >= rounds.size()) rounds.push_back(make_round(profile));
          dst = rounds[k].dst[p];
          len = rounds[k].len;
        end
        send(make_frame(p, dst, len, one_class ? dst % CLASSES : $urandom % CLASSES,
                        $urandom % PGS));
      end
    end
    @(posedge clk);
  end
  for (int p = 0; p < P; p++) src_queue[p].delete();
  figure  = perf_figure(measured, measured);
  problem = "";
  for (int p = 0; p < P; p++) begin
    if (src_stall_cycles[p] != 0 && problem == "") begin
      problem = $sformatf("ingress %0d held off for %0d cycles", p, src_stall_cycles[p]);
    end
  end
  $display("INFO ideal switch held up to %0d cells, the buffer has %0d", sb.ideal_peak_cells,
           TOTAL_CELLS);
  $display("INFO ideal switch held up to %0d frames for one port, PORT_DESC_LIMIT is %0d",
           sb.ideal_peak_frames, sb.act.port_desc_limit);
  drain(150000, 3000);
  if (sb.verdicts[VERDICT_DROP] != 0 || sb.either_dropped != 0) begin
    problem = $sformatf("%0d frames dropped", sb.verdicts[VERDICT_DROP] + sb.either_dropped);
  end
  report_drops();
  if (problem != "") $display("INFO %s", problem);
  perf_verdict(figure, problem, profile_max_len(profile));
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
  perf_verdict(figure, problem, 64);
endtask

// =============================================================================
// Multicast
// =============================================================================

function automatic frame_t group_frame(int unsigned src, int unsigned group, int unsigned len,
                                       int unsigned tc, int unsigned pg);
  frame_t frame;
  frame       = make_frame(src, 0, len, tc, pg);
  frame.mcast = 1'b1;
  frame.dest  = DEST_W'(group);
  return frame;
endfunction

function automatic frame_t bitmap_frame(int unsigned src, logic [15:0] bitmap, int unsigned len,
                                        int unsigned tc, int unsigned pg);
  frame_t frame;
  frame      = make_frame(src, 0, len, tc, pg);
  frame.dest = DEST_W'(bitmap);
  return frame;
endfunction

function automatic logic [15:0] all_ports();
  return 16'((32'd1 << P) - 1);
endfunction

function automatic logic [15:0] random_bitmap();
  return 16'($urandom) & all_ports();
endfunction

task automatic wait_port_idle(int unsigned port, int unsigned limit = 100000,
                              logic [CLASSES-1:0] classes = '1);
  longint unsigned deadline;
  bit              busy;
  deadline = tb_cycle + limit;
  do begin
    busy = mac_busy[port];
    for (int c = 0; c < CLASSES; c++) if (classes[c] && sb.pending[port][c] != 0) busy = 1'b1;
    if (busy) @(posedge clk);
    if (tb_cycle > deadline) fail($sformatf("port %0d did not go idle", port));
  end while (busy);
endtask

task automatic set_all_cut_through(logic [15:0] egress_ports);
  for (int p = 0; p < P; p++) set_cut_through(p, egress_ports);
  commit();
endtask

// Groups of all ports, of the source port, empty groups and rewritten groups,
// among the first-beat drops of Section 3.3
task automatic test_mc_groups();
  int unsigned     groups[$];
  int unsigned     rewritten;
  logic     [15:0] old_set;
  logic     [15:0] new_set;
  watchdog_limit = 200000;
  drain_limit    = 100000;

  // Table
  set_group(0, all_ports());
  set_group(1, '0);
  set_group(CFG.mc_groups - 1, all_ports() & 16'h5555);
  groups = '{0, 1, CFG.mc_groups - 1};
  for (int k = 0; k < 12; k++) begin
    int unsigned m;
    m = 2 + $urandom % (CFG.mc_groups - 3);
    set_group(m, random_bitmap());
    groups.push_back(m);
  end
  for (int p = 0; p < P; p++) begin
    set_group(16 + p, 16'(1) << p);
    groups.push_back(16 + p);
  end

  // Random traffic with first-beat drops, at a quarter of the line rate
  for (int p = 0; p < P; p++) src_rate_milli[p] = RATE_100G_MILLI / 4;
  for (int n = 0; n < 40; n++) begin
    for (int p = 0; p < P; p++) begin
      frame_t frame;
      frame = random_frame(p, PROFILE_SMALL);
      case ($urandom % 10)
        0, 1, 2, 3: begin
          frame.mcast = 1'b1;
          frame.dest  = DEST_W'(groups[$urandom%groups.size()]);
          if (($urandom % 4) == 0) frame.dest = frame.dest | DEST_W'(CFG.mc_groups * ($urandom % 2));
        end
        4: frame.dest = DEST_W'(random_bitmap() | (16'(1) << p));
        5: frame.dest = (P < DEST_W) ? ~DEST_W'((1 << P) - 1) & DEST_W'($urandom) : '0;
        6: begin
          frame.len   = 0;
          frame.bytes = 1 + $urandom % 128;
        end
        7: begin
          frame.len   = MAX_FRAME + 1 + $urandom % (16383 - MAX_FRAME);
          frame.bytes = 64 + $urandom % 1000;
        end
        default: ;
      endcase
      send(frame);
    end
  end
  wait_sources();
  drain(drain_limit);

  // A group rewritten while frames of it are queued and one is arriving
  rewritten = 40;
  old_set   = all_ports() & 16'h00f0 | 16'h0003;
  new_set   = ~old_set & all_ports();
  set_group(rewritten, old_set);
  set_pause_all(8'h20);
  for (int p = 0; p < P; p++) send(group_frame(p, rewritten, 64 + $urandom % 400, 5, $urandom % PGS));
  wait_sources();
  send(group_frame(0, rewritten, MAX_FRAME, 5, 1));
  while (!src_active[0]) @(posedge clk);
  cycles(40);
  set_group(rewritten, new_set);
  for (int p = 0; p < P; p++) send(group_frame(p, rewritten, 64 + $urandom % 400, 5, $urandom % PGS));
  wait_sources();
  cycles(200);
  check_occupancy();
  set_pause_all(8'h00);
  finish_pass($sformatf("%0d copies made", sb.copies_made));
endtask

// A copy held by pause_rx at one port never holds up the copies at the others
task automatic test_mc_pause();
  int unsigned     held;
  int unsigned     tc;
  int unsigned     frames;
  longint unsigned deadline;
  watchdog_limit = 200000;
  frames = (P > 4) ? 60 : 30;
  for (int round = 0; round < 3; round++) begin
    held = $urandom % P;
    tc   = $urandom % CLASSES;
    set_group(round, all_ports());
    request_pause(held, CLASSES'(1) << tc);
    cycles(10);
    for (int n = 0; n < frames; n++) begin
      int unsigned src;
      src = $urandom % P;
      if (n % 2 == 0) send(group_frame(src, round, pick_len(PROFILE_ANY), tc, $urandom % PGS));
      else send(bitmap_frame(src, random_bitmap() | (16'(1) << held), pick_len(PROFILE_SMALL), tc,
                             $urandom % PGS));
    end
    wait_sources();

    // Every other copy must leave while one port holds its copies
    deadline = tb_cycle + 20000;
    for (int p = 0; p < P; p++) begin
      if (p == held) continue;
      while (sb.pending[p][tc] != 0 || mac_busy[p]) begin
        @(posedge clk);
        if (tb_cycle > deadline) begin
          fail($sformatf("port %0d still held %0d copies while only port %0d class %0d was paused",
                         p, sb.pending[p][tc], held, tc));
        end
      end
    end
    if (sb.pending[held][tc] < frames - PAUSE_LATE_STARTS - 1) begin
      fail($sformatf("paused port %0d holds only %0d of %0d copies", held, sb.pending[held][tc],
                     frames));
    end
    $display("INFO mc_pause round %0d: port %0d class %0d held %0d copies, the others drained",
             round, held, tc, sb.pending[held][tc]);
    request_pause(held, '0);
    drain();
  end
  finish_pass();
endtask

// Errored and short or long multicast frames, stored and cut through. Their
// charges must all return: queue and descriptor limits are then lowered so
// that a leak of one descriptor or a few cells would refuse a probe frame.
task automatic mc_err_phase(bit ct);
  set_group(7, all_ports());
  set_group(8, all_ports() & 16'h3c3c | 16'h0001);
  set_all_cut_through(ct ? all_ports() : '0);
  for (int n = 0; n < 40; n++) begin
    for (int p = 0; p < P; p++) begin
      frame_t frame;
      frame = ($urandom % 2) ? group_frame(p, 7 + $urandom % 2, pick_len(PROFILE_ANY),
                                           $urandom % CLASSES, $urandom % PGS)
                             : bitmap_frame(p, random_bitmap() | 16'h1, pick_len(PROFILE_ANY),
                                            $urandom % CLASSES, $urandom % PGS);
      case ($urandom % 4)
        0: frame.err = 1'b1;
        1: frame.bytes = (frame.len > 200) ? frame.len - 1 - $urandom % 150 : frame.len + 1;
        2: frame.bytes = frame.len + 1 + $urandom % 400;
        default: ;
      endcase
      if (frame.bytes > 16000) frame.bytes = 16000;
      frame.gap = $urandom % 20;
      send(frame);
    end
  end
  drain(100000);
  cycles(WALKER_WINDOW + 100);
  check_occupancy();
endtask

task automatic mc_leak_probe();
  int unsigned dropped;
  set_pause_all(8'h01);
  set_pg(0, 0, 1);
  set_port_desc_limit(4);
  commit();
  dropped = sb.verdicts[VERDICT_DROP];
  for (int p = 0; p < P; p++) begin
    for (int n = 0; n < 5; n++) begin
      frame_t frame;
      frame     = make_frame((p + 1) % P, p, 64, 0, 0);
      frame.gap = 10;
      send(frame);
    end
    wait_sources();
  end
  cycles(100);
  check_occupancy();
  if (sb.verdicts[VERDICT_DROP] - dropped != P) begin
    fail($sformatf("descriptor probe: %0d frames certain to be refused, expected %0d",
                   sb.verdicts[VERDICT_DROP] - dropped, P));
  end
  set_pause_all(8'h00);
  drain();
  restore_defaults();
endtask

task automatic test_mc_err();
  watchdog_limit = 400000;
  drain_limit    = 100000;
  mc_err_phase(1'b0);
  mc_leak_probe();
  mc_err_phase(1'b1);
  mc_leak_probe();
  finish_pass($sformatf("%0d copies made, %0d flagged at the egress", sb.copies_made, sb.flagged));
endtask

// Queues full of multicast copies at reset, traffic in the first cycle after
task automatic test_mc_reset();
  watchdog_limit = 200000;
  for (int round = 0; round < 2; round++) begin
    set_group(3, all_ports());
    set_group(4, random_bitmap() | 16'h2);
    set_pause_all(8'hff);
    for (int n = 0; n < 20; n++) begin
      for (int p = 0; p < P; p++) begin
        send(group_frame(p, 3 + $urandom % 2, pick_len(PROFILE_ANY), $urandom % CLASSES,
                         $urandom % PGS));
      end
    end
    wait_sources();
    cycles(200);
    check_occupancy();
    if (sb.held_cells == 0) fail("queues did not fill before reset");
    $display("INFO %0d cells of multicast copies queued before reset", sb.held_cells);
    for (int p = 0; p < P; p++) request_pause(p, '0);

    // Reset held while the frames for the first cycle wait at the sources
    #(1 + $urandom % (2 * HALF_PERIOD - 2));
    rst_n = 1'b0;
    sb.reset_state();
    cycles(3);
    for (int p = 0; p < P; p++) begin
      frame_t frame;
      frame = bitmap_frame(p, random_bitmap() | (16'(1) << ((p + 1) % P)), pick_len(PROFILE_SMALL),
                           $urandom % CLASSES, $urandom % PGS);
      send(frame);
    end
    rst_n <= 1'b1;
    wait_out_of_reset();
    if (first_cycle_beats != P) begin
      fail($sformatf("%0d ingress beats taken in the first cycle after reset, expected %0d",
                     first_cycle_beats, P));
    end
    wait_sources();
    drain();
    check_counters();
  end
  set_group(5, all_ports());
  for (int n = 0; n < 10; n++) begin
    for (int p = 0; p < P; p++) send(group_frame(p, 5, pick_len(PROFILE_SMALL), $urandom % CLASSES,
                                                 $urandom % PGS));
  end
  finish_pass();
endtask

// Every port at half load of 129-byte frames, each to two ports, so every
// egress port is offered its line rate in copies
task automatic test_mc_line_rate();
  int unsigned     next_round[MAX_PORTS];
  int unsigned     pairs     [$][MAX_PORTS];
  real             figure;
  real             egress;
  string           problem;
  watchdog_limit = PERF_WARMUP + PERF_WINDOW + 200000;
  for (int a = 0; a < P; a++) begin
    for (int b = 0; b < P; b++) begin
      if (a != b) set_group(a * P + b, (16'(1) << a) | (16'(1) << b));
    end
  end
  for (int p = 0; p < P; p++) begin
    src_load_pct[p]   = 50;
    src_rate_milli[p] = RATE_100G_MILLI / 2;
    next_round[p]     = 0;
  end
  start_window();
  while (tb_cycle < window_end) begin
    for (int p = 0; p < P; p++) begin
      while (src_queue[p].size() < 2) begin
        int unsigned k;
        k = next_round[p]++;
        if (k >= pairs.size()) begin
          int unsigned order[$];
          int unsigned shift;
          int unsigned round[MAX_PORTS];
          for (int e = 0; e < P; e++) order.push_back(e);
          order.shuffle();
          shift = 1 + $urandom % (P - 1);
          for (int e = 0; e < P; e++) round[e] = order[e] * P + order[(e+shift)%P];
          pairs.push_back(round);
        end
        send(group_frame(p, pairs[k][p], 129, $urandom % CLASSES, $urandom % PGS));
      end
    end
    @(posedge clk);
  end
  for (int p = 0; p < P; p++) src_queue[p].delete();

  figure  = 1000.0;
  problem = "";
  for (int p = 0; p < P; p++) begin
    egress = (sb.ideal_bytes[p] > 0.0) ? 100.0 * real'(mac_window_bytes[p]) / sb.ideal_bytes[p] : 0.0;
    $display("INFO port %2d egress %7.3f%% of ideal (%0d of %0.0f bytes)", p, egress,
             mac_window_bytes[p], sb.ideal_bytes[p]);
    if (egress < figure) figure = egress;
    if (src_stall_cycles[p] != 0 && problem == "") begin
      problem = $sformatf("ingress %0d held off for %0d cycles", p, src_stall_cycles[p]);
    end
  end
  drain(150000, 3000);
  if (sb.verdicts[VERDICT_DROP] != 0 || sb.either_dropped != 0) begin
    problem = $sformatf("%0d copies dropped", sb.verdicts[VERDICT_DROP] + sb.either_dropped);
  end
  perf_verdict(figure, problem, 129);
endtask

// One 72-cell multicast frame to every port after the banks were filled
// unevenly by traffic held in paused queues and then partly released
task automatic test_mc_jumbo();
  int unsigned fill;
  int unsigned admitted;
  watchdog_limit = 300000;
  drain_limit    = 100000;
  set_group(9, all_ports());
  fill = (P > 4) ? TOTAL_CELLS / 3 : TOTAL_CELLS / 6;
  set_pause_all(8'h02);
  while (sb.held_cells < fill) begin
    for (int p = 0; p < P; p++) begin
      frame_t frame;
      frame = make_frame(p, $urandom % P, 64 + $urandom % 2000, 1, $urandom % (PGS - 1));
      send(frame);
    end
    wait_sources();
  end
  for (int p = 0; p < P; p += 2) request_pause(p, '0);
  cycles(3000);
  $display("INFO mc_jumbo: %0d cells held in odd ports", sb.held_cells);
  for (int round = 0; round < 4; round++) begin
    int unsigned src;
    src = $urandom % P;
    admitted = sb.verdicts[VERDICT_ADMIT];
    send(group_frame(src, 9, MAX_FRAME, 0, PGS - 1));
    wait_sources();
    if (sb.verdicts[VERDICT_ADMIT] - admitted != P) fail("the jumbo copies were not certain of admission");
    for (int p = 0; p < P; p++) wait_port_idle(p, 20000, 8'h01);

    // The cells of the copies return through the free walker
    cycles(WALKER_WINDOW);
  end
  for (int p = 0; p < P; p++) begin
    if (mac_flagged[p] != 0) fail($sformatf("port %0d flagged %0d frames", p, mac_flagged[p]));
  end
  set_pause_all(8'h00);
  finish_pass();
endtask

// =============================================================================
// Cut-through
// =============================================================================

// First-beat latency of cut-through frames into an empty queue of an idle
// port, every other port at 90% load among themselves
task automatic test_ct_latency();
  int unsigned     probes_per_pair;
  int unsigned     probe_src;
  int unsigned     probe_dst;
  bit              background;
  bit              stop;
  longint unsigned worst;
  longint unsigned best;
  int unsigned     counted;
  watchdog_limit = 2000000;
  drain_limit    = 100000;
  probes_per_pair = 250;
  worst = 0;
  best  = '1;
  counted = 0;
  sb.record_latency = 1'b1;
  for (int p = 0; p < P; p++) src_load_pct[p] = 90;
  commit();

  for (int pair = 0; pair < 4; pair++) begin
    probe_src = (pair * P / 4 + pair) % P;
    probe_dst = (probe_src + 1 + pair) % P;
    set_all_cut_through('0);
    set_cut_through(probe_src, 16'(1) << probe_dst);
    commit();
    src_rate_milli[probe_src] = RATE_100G_MILLI;
    background = 1'b1;
    stop = 1'b0;
    fork
      // Background: a random matching of the other ingress and egress ports
      begin
        int unsigned ins [$];
        int unsigned outs[$];
        for (int p = 0; p < P; p++) begin
          if (p != probe_src) ins.push_back(p);
          if (p != probe_dst) outs.push_back(p);
        end
        while (!stop) begin
          outs.shuffle();
          foreach (ins[k]) begin
            if (src_queue[ins[k]].size() < 2) begin
              send(make_frame(ins[k], outs[k], pick_len(PROFILE_STANDARD), $urandom % CLASSES,
                              $urandom % PGS));
            end
          end
          @(posedge clk);
        end
      end
      // Probes, each into an empty queue of an idle port
      begin
        for (int k = 0; k < probes_per_pair; k++) begin
          frame_t frame;
          wait_port_idle(probe_dst);
          cycles(10 + $urandom % 40);
          frame = make_frame(probe_src, probe_dst, 256 + $urandom % 1263, $urandom % CLASSES,
                             $urandom % PGS);
          send(frame);
          wait_sources_port(probe_src);
          wait_port_idle(probe_dst);
        end
        stop = 1'b1;
      end
    join
    wait_sources();
    drain();
    foreach (sb.latencies[k]) begin
      longint unsigned latency;
      if (sb.latencies[k].src != probe_src || sb.latencies[k].port != probe_dst) continue;
      if (!sb.latencies[k].ct) fail("a probe frame was not cut through");
      latency = sb.latencies[k].present_cycle - sb.latencies[k].first_cycle;
      if (latency > worst) worst = latency;
      if (latency < best) best = latency;
      counted++;
    end
    sb.latencies.delete();
    $display("INFO ct_latency: ingress %0d to egress %0d, latency %0d to %0d cycles", probe_src,
             probe_dst, best, worst);
  end
  $display("RESULT ct_latency %0d target 48", worst);
  $display("RESULT ct_latency_spread %0d target 4", worst - best);
  if (counted < 4 * probes_per_pair) fail($sformatf("only %0d probe latencies recorded", counted));
  if (worst > 48) fail($sformatf("cut-through first-beat latency %0d cycles, above 48", worst));
  if (worst - best > 4) fail($sformatf("cut-through latency spread %0d cycles, above 4", worst - best));
  finish_pass($sformatf("%0d probes, latency %0d to %0d cycles", counted, best, worst));
endtask

task automatic wait_sources_port(int unsigned port);
  while (src_queue[port].size() != 0 || src_active[port]) @(posedge clk);
endtask

// DR-4: cut-through at equal and slower egress speeds, every port writing at
// once so that link-bank writes of last cells conflict
task automatic test_ct_link_conflict();
  watchdog_limit = 600000;
  drain_limit    = 300000;
  for (int p = 0; p < P; p++) set_speed(p, (p % 2 == 0) ? 0 : 1 + (p / 2) % 3);
  set_all_cut_through(all_ports());
  for (int round = 0; round < 3; round++) begin
    for (int n = 0; n < ((P > 4) ? 40 : 80); n++) begin
      for (int p = 0; p < P; p++) begin
        frame_t frame;
        frame = make_frame(p, $urandom % P, (round == 0) ? 129 + $urandom % 128 :
                                            pick_len(PROFILE_STANDARD), $urandom % CLASSES,
                           $urandom % PGS);
        send(frame);
      end
    end
    wait_sources();
  end
  finish_pass($sformatf("%0d cut-through copies", sb.ct_copies));
endtask

// DR-9: the egress speed rises while cut-through frames from the slower
// ingress wait in its queue, one of them still arriving
task automatic test_ct_speed_up();
  int unsigned src;
  int unsigned dst;
  watchdog_limit = 400000;
  drain_limit    = 100000;
  for (int round = 0; round < 3; round++) begin
    src = $urandom % P;
    dst = (src + 1 + $urandom % (P - 1)) % P;
    set_speed(src, 1 + round);
    set_speed(dst, 1 + round);
    set_cut_through(src, 16'(1) << dst);
    commit();
    request_pause(dst, 8'h08);
    cycles(10);
    for (int n = 0; n < 4; n++) send(make_frame(src, dst, MAX_FRAME, 3, 1));
    while (src_frames_sent[src] < 1 + round) @(posedge clk);
    cycles(200);
    set_speed(dst, 0);
    commit();
    request_pause(dst, 8'h00);
    wait_sources();
    wait_port_idle(dst);
    if (mac_flagged[dst] != 0) fail($sformatf("port %0d flagged a frame after its speed rose", dst));
    set_speed(src, 0);
    set_cut_through(src, '0);
    commit();
    clear_frames_sent();
  end
  finish_pass();
endtask

function automatic void clear_frames_sent();
  for (int p = 0; p < MAX_PORTS; p++) src_frames_sent[p] = 0;
endfunction

// DR-13: a cut-through frame declared 10 cells long ends after 5, its class
// paused while the ingress goes on sending
task automatic test_ct_short();
  int unsigned src;
  int unsigned dst;
  watchdog_limit = 200000;
  set_group(11, all_ports());
  set_all_cut_through(all_ports());
  for (int round = 0; round < 4; round++) begin
    frame_t frame;
    src = $urandom % P;
    dst = (src + 1 + $urandom % (P - 1)) % P;
    request_pause(dst, 8'h04);
    cycles(10);
    frame       = make_frame(src, dst, 10 * CELL_BYTES, 2, 0);
    frame.bytes = 5 * CELL_BYTES - 32 * (round % 2);
    if (round == 3) begin
      frame.mcast = 1'b1;
      frame.dest  = DEST_W'(11);
    end
    send(frame);
    for (int n = 0; n < 30; n++) begin
      send(make_frame(src, (n % 3 == 0) ? dst : $urandom % P, pick_len(PROFILE_ANY),
                      (n % 2 == 0) ? 2 : $urandom % CLASSES, $urandom % PGS));
    end
    wait_sources();
    cycles(500);
    request_pause(dst, 8'h00);
    drain();
  end

  // The same short frame into an idle port
  for (int round = 0; round < 4; round++) begin
    frame_t frame;
    src         = $urandom % P;
    dst         = (src + 1 + $urandom % (P - 1)) % P;
    frame       = make_frame(src, dst, 10 * CELL_BYTES, 2, 0);
    frame.bytes = 5 * CELL_BYTES;
    send(frame);
    wait_sources();
    wait_port_idle(dst);
  end
  finish_pass($sformatf("%0d frames flagged at the egress", sb.flagged));
endtask

// DR-15: a complete cut-through packet waits paused while its ingress sends
// more than 65,536 further packets to other ports
task automatic test_ct_seq_wrap();
  int unsigned     src;
  int unsigned     dst;
  int unsigned     sent;
  longint unsigned released;
  watchdog_limit = 1500000;
  src = 0;
  dst = 1;
  set_cut_through(src, all_ports());
  commit();
  request_pause(dst, 8'h40);
  cycles(10);
  send(make_frame(src, dst, 10 * CELL_BYTES, 6, 2));
  wait_sources();
  sent = 0;
  while (sent < 66000) begin
    if (src_queue[src].size() < 4) begin
      int unsigned other;
      other = (dst + 1 + sent % (P - 1)) % P;
      send(make_frame(src, other, 64, sent % 6, 0));
      sent++;
    end else begin
      @(posedge clk);
    end
  end
  wait_sources();
  cycles(500);
  if (sb.pending[dst][6] != 1) fail("the paused cut-through packet is not waiting");
  request_pause(dst, 8'h00);
  released = tb_cycle;
  while (sb.pending[dst][6] != 0 || mac_busy[dst]) begin
    @(posedge clk);
    if (tb_cycle > released + 5000) fail("paused cut-through packet not sent after its resume");
  end
  finish_pass($sformatf("%0d later packets from the ingress", sent));
endtask

// The ingress stalls inside a cut-through frame for longer than the start
// threshold covers, so the egress runs dry
task automatic test_ct_underrun();
  logic     [31:0] status;
  int unsigned     rounds;
  int unsigned     dst;
  int unsigned     src;
  watchdog_limit = 200000;
  rounds = 6;
  src = 0;
  dst = P - 1;
  set_cut_through(src, all_ports());
  commit();
  irq_allowed = 1'b1;
  u_axil.write_ok(REG_INT_ENABLE, 32'h8);
  for (int round = 0; round < rounds; round++) begin
    frame_t frame;
    frame              = make_frame(src, dst, 1500 + 100 * round, $urandom % CLASSES, 0);
    frame.stall_beat   = 12 + 5 * round;
    frame.stall_cycles = 300;
    frame.err          = (round == rounds - 1);
    send(frame);
    wait_sources();
    wait_port_idle(dst);
    send(make_frame(src, dst, 700, $urandom % CLASSES, 0));
    wait_sources();
    wait_port_idle(dst);
  end
  if (mac_flagged[dst] != rounds) begin
    fail($sformatf("%0d of %0d stalled cut-through frames ended with the error flag",
                   mac_flagged[dst], rounds));
  end
  read_reg(REG_INT_STATUS, status);
  if (!status[3]) fail("INT_STATUS underrun bit not set");
  if (irq !== 1'b1) fail("irq not raised for an enabled underrun");
  u_axil.write_ok(REG_INT_STATUS, 32'h8);
  read_reg(REG_INT_STATUS, status);
  if (status[3]) fail("INT_STATUS underrun bit not cleared by a write of one");
  cycles(8);
  if (irq !== 1'b0) fail("irq still high after the underrun bit was cleared");
  u_axil.write_ok(REG_INT_ENABLE, 32'h0);
  finish_pass();
endtask

// Cut-through and stored frames of one ingress, egress and class in order:
// stored multicast copies among cut-through unicast, a slower ingress and a
// store-and-forward ingress on the same egress port
task automatic test_ct_mixed();
  int unsigned egress;
  watchdog_limit = 400000;
  drain_limit    = 150000;
  egress = 0;
  set_group(12, 16'h0001 | 16'h0004);
  set_cut_through(1, 16'h0001);
  set_cut_through(3, all_ports());
  set_speed(3, 2);
  commit();
  src_rate_milli[2] = RATE_100G_MILLI * 25 / 100;
  for (int n = 0; n < 300; n++) begin
    frame_t frame;
    if ($urandom % 2) frame = make_frame(1, egress, pick_len(PROFILE_MIXED), n % 2, 0);
    else frame = group_frame(1, 12, pick_len(PROFILE_MIXED), n % 2, 0);

    // Ingress 1 at 45% load, each frame at the line rate so that its
    // cut-through copies keep ahead of the egress
    frame.gap = frame_cycles(frame.len) * 55 / 45;
    send(frame);
    if (n % 3 == 0) send(make_frame(2, egress, pick_len(PROFILE_ANY), $urandom % 2, 0));
    if (n % 4 == 0) send(make_frame(3, egress, pick_len(PROFILE_SMALL), $urandom % 2, 0));
  end
  finish_pass($sformatf("%0d cut-through copies", sb.ct_copies));
endtask

// =============================================================================
// Port speeds
// =============================================================================

// Every speed on some port, every pair allowed to cut through, so pairs from
// a slower ingress are stored and forwarded. Then speeds change with traffic
// queued on the port.
task automatic test_speeds();
  watchdog_limit = 1500000;
  drain_limit    = 600000;
  for (int p = 0; p < P; p++) set_speed(p, p % 4);
  set_all_cut_through(all_ports());
  send_random((P > 4) ? 25 : 60, PROFILE_ANY);
  wait_sources();
  drain(drain_limit);

  for (int round = 0; round < 4; round++) begin
    int unsigned port;
    port = (round * 5 + 3) % P;
    request_pause(port, 8'hff);
    cycles(10);
    for (int n = 0; n < 16; n++) send(make_frame((port + 1 + n) % P, port, pick_len(PROFILE_ANY),
                                                 $urandom % CLASSES, $urandom % PGS));
    wait_sources();
    set_speed(port, (sb.shadow.speed[port] + 1 + $urandom % 3) % 4);
    commit();
    request_pause(port, 8'h00);
    wait_port_idle(port, 400000);
  end
  finish_pass($sformatf("%0d cut-through copies", sb.ct_copies));
endtask

// =============================================================================
// Dispatch
// =============================================================================

// =============================================================================
// Start thresholds of 0
// =============================================================================

// First beat of a probe at its ingress and its first presentation at the
// egress, with one probe in the block at a time
int unsigned     start_probe_src;
int unsigned     start_probe_dst;
bit              start_probe_armed = 1'b0;
longint unsigned start_probe_in;
longint unsigned start_probe_out;
longint unsigned start_probe_cell_end     [$];
int unsigned     start_probe_beats;
longint unsigned start_probe_latency      [$];
int unsigned     start_probe_held         [$];
longint unsigned start_probe_lag          [$];

always @(posedge clk) begin
  if (rst_n && start_probe_armed) begin
    if (s_axis_tvalid[start_probe_src] && s_axis_tready[start_probe_src]) begin
      if (start_probe_beats == 0) start_probe_in = tb_cycle;
      start_probe_beats++;
      if (start_probe_beats % (CELL_BYTES / BEAT_BYTES) == 0 || s_axis_tlast[start_probe_src]) begin
        start_probe_cell_end.push_back(tb_cycle);
      end
    end
    if (m_axis_tvalid[start_probe_dst] && start_probe_out == 0) start_probe_out = tb_cycle;
  end
end

task automatic set_egr_start(int unsigned cells);
  cfg_write(REG_EGR_CFG, 32'((cells << 4) | 3));
  sb.shadow.egr_start = cells;
endtask

// Effective start of EGR_START and PORT_CT_START, interface specification,
// Section 4.3
function automatic int unsigned effective_start(int unsigned written);
  if (written < 2) return 2;
  if (written > 8) return 8;
  return written;
endfunction

// Probes of the given lengths into an idle block, one at a time, with the
// first-beat latency of each and the cells that had arrived by its first
// beat. The source of a probe holds for stall cycles after the cell that
// stall_cells gives for it, and a count of 0 or of all its cells leaves the
// probe without a stall.
task automatic start_probes(int unsigned src, int unsigned dst, int unsigned lengths[$],
                            int unsigned stall_cells[$], int unsigned stall);
  start_probe_latency.delete();
  start_probe_held.delete();
  start_probe_lag.delete();
  start_probe_src = src;
  start_probe_dst = dst;
  foreach (lengths[k]) begin
    frame_t      frame;
    int unsigned held;
    wait_port_idle(dst);
    cycles(20 + $urandom % 20);
    start_probe_in    = 0;
    start_probe_out   = 0;
    start_probe_beats = 0;
    start_probe_cell_end.delete();
    start_probe_armed = 1'b1;
    frame = make_frame(src, dst, lengths[k], $urandom % CLASSES, $urandom % PGS);
    frame.stall_beat = stall_cells[k] * (CELL_BYTES / BEAT_BYTES);
    frame.stall_cycles = (stall_cells[k] == 0) ? 0 : stall;
    send(frame);
    wait_sources_port(src);
    wait_port_idle(dst);
    start_probe_armed = 1'b0;
    if (start_probe_in == 0 || start_probe_out <= start_probe_in) begin
      fail("a start probe was not seen");
    end
    held = 0;
    foreach (start_probe_cell_end[c]) if (start_probe_cell_end[c] < start_probe_out) held++;
    start_probe_latency.push_back(start_probe_out - start_probe_in);
    start_probe_held.push_back(held);
    start_probe_lag.push_back((held == 0) ? 0 : start_probe_out - start_probe_cell_end[held-1]);
  end
endtask

function automatic string latency_range(longint unsigned latency[$]);
  longint unsigned low;
  longint unsigned high;
  low  = '1;
  high = 0;
  foreach (latency[k]) begin
    if (latency[k] < low) low = latency[k];
    if (latency[k] > high) high = latency[k];
  end
  return $sformatf("%0d to %0d cycles", low, high);
endfunction

function automatic real latency_mean(longint unsigned latency[$]);
  real total;
  total = 0.0;
  foreach (latency[k]) total += real'(latency[k]);
  return total / real'(latency.size());
endfunction

// EGR_START and PORT_CT_START keep the value written, and a start of 0 or 1
// counts as 2 and one above 8 as 8. First random traffic with both at 0 on every
// port, half of it cut through, must arrive intact and in order. Then
// isolated probes at each setting must start on average within a cycle of
// their start at the setting they count as.
//
// A cut-through probe still being written may start only once cell k+1 of
// its start k has arrived, or all its cells, and must not wait for more. Its
// source stalls for 60 cycles, in one pass right after that cell, so the
// first beat must come in the stall with exactly those cells arrived, and in
// the other pass one cell before it, so the first beat must wait for it.
// Stored probes are enqueued whole, so their cells at the first beat are not
// seen at the pins.
task automatic test_start_zero();
  localparam int unsigned PROBES = 24;
  localparam int unsigned STALL = 60;
  localparam int unsigned SETTINGS = 5;
  localparam int unsigned MODES = 3;
  int unsigned            stored_src;
  int unsigned            stored_dst;
  int unsigned            ct_src;
  int unsigned            ct_dst;
  int unsigned            lengths    [       $];
  int unsigned            no_stall   [       $];
  longint unsigned        latency    [   MODES] [SETTINGS][$];
  int unsigned            held       [       $];
  int unsigned            settings   [SETTINGS];
  int unsigned            same_as    [SETTINGS];
  string                  mode_name  [   MODES];
  longint unsigned        lag_high;
  string                  problem;
  logic            [31:0] word;
  watchdog_limit = 2000000;
  drain_limit    = 100000;
  problem        = "";
  lag_high       = 0;

  // Traffic with both starts at 0 on every port
  set_egr_start(0);
  for (int p = 0; p < P; p++) begin
    set_ct_start(p, 0);
    set_cut_through(p, (p % 2 == 0) ? all_ports() : '0);
    mac_stall_pct[p] = 20;
  end
  commit();
  for (int n = 0; n < 120; n++) begin
    for (int p = 0; p < P; p++) begin
      frame_t frame;
      frame = random_frame(p, PROFILE_ANY);
      if (($urandom % 100) < 10) frame.dest = DEST_W'(random_bitmap());
      send(frame);
    end
  end
  wait_sources(400000);
  drain();
  for (int p = 0; p < P; p++) begin
    set_cut_through(p, '0);
    set_ct_start(p, 2);
    mac_stall_pct[p] = 0;
  end
  set_egr_start(2);
  commit();

  // Isolated probes. Each setting is compared with the one it counts as,
  // listed before it.
  stored_src = 0;
  stored_dst = 1;
  ct_src     = P - 1;
  ct_dst     = P - 2;
  settings   = '{2, 1, 0, 8, 9};
  same_as    = '{0, 0, 0, 3, 3};
  mode_name  = '{"stored", "cut-through, late stall", "cut-through, early stall"};
  for (int k = 0; k < PROBES; k++) begin
    lengths.push_back(257 + $urandom % 1272);
    no_stall.push_back(0);
  end
  set_cut_through(ct_src, 16'(1) << ct_dst);
  commit();
  for (int mode = 0; mode < MODES; mode++) begin
    for (int s = 0; s < SETTINGS; s++) begin
      int unsigned needed     [$];
      int unsigned stall_cells[$];
      needed.delete();
      stall_cells.delete();

      // Write, read back and apply the setting
      if (mode == 0) begin
        set_egr_start(settings[s]);
        read_reg(REG_EGR_CFG, word);
        word = (word >> 4) & 32'hf;
      end else begin
        set_ct_start(ct_dst, settings[s]);
        read_reg(reg_port(ct_dst, 'h8), word);
      end
      if (word != settings[s] && problem == "") begin
        problem = $sformatf("%s start written as %0d reads back as %0d", mode_name[mode],
                            settings[s], word);
      end
      commit();

      // Cells that must have arrived at the first beat of a cut-through probe
      foreach (lengths[k]) begin
        needed.push_back(effective_start(settings[s]) + 1);
        if (needed[k] > cells_of(lengths[k])) needed[k] = cells_of(lengths[k]);
        stall_cells.push_back((mode == 1) ? needed[k] : needed[k] - 1);
      end

      if (mode == 0) start_probes(stored_src, stored_dst, lengths, no_stall, 0);
      else start_probes(ct_src, ct_dst, lengths, stall_cells, STALL);
      latency[mode][s] = start_probe_latency;
      held             = start_probe_held;
      $display("INFO start_zero: %s, start %0d, latency %s, mean %.2f", mode_name[mode],
               settings[s], latency_range(latency[mode][s]), latency_mean(latency[mode][s]));

      if (mode != 0) begin
        int extra_low;
        int extra_high;
        extra_low  = 1000;
        extra_high = -1000;
        foreach (lengths[k]) begin
          int extra;
          extra = int'(held[k]) - int'(needed[k]);
          if (extra < extra_low) extra_low = extra;
          if (extra > extra_high) extra_high = extra;
          if (mode == 1 && start_probe_lag[k] > lag_high) lag_high = start_probe_lag[k];
          if (problem != "") continue;
          if (held[k] < needed[k]) begin
            problem = $sformatf(
                "cut-through probe of %0d bytes at a start of %0d started with %0d of its cells arrived, %0d needed",
                lengths[k],
                settings[s],
                held[k],
                needed[k]
            );
          end else if (mode == 1 && held[k] > needed[k]) begin
            problem = $sformatf(
                "cut-through probe of %0d bytes at a start of %0d waited for %0d of its cells, %0d needed (source stalled %0d cycles after cell %0d)",
                lengths[k],
                settings[s],
                held[k],
                needed[k],
                STALL,
                needed[k]
            );
          end
        end
        $display("INFO start_zero: %s, start %0d, cells arrived beyond those needed: %0d to %0d",
                 mode_name[mode], settings[s], extra_low, extra_high);
      end

      // A probe's start varies by a few cycles with the choice and read
      // phase, so settings are compared by their mean over the same lengths
      if (same_as[s] != s) begin
        real mean;
        real other;
        mean  = latency_mean(latency[mode][s]);
        other = latency_mean(latency[mode][same_as[s]]);
        if ((mean > other + 1.0 || other > mean + 1.0) && problem == "") begin
          problem = $sformatf(
              "%s probes took %.2f cycles on average with a start of %0d, %.2f with %0d",
              mode_name[mode],
              mean,
              settings[s],
              other,
              settings[same_as[s]]
          );
        end
      end
    end
  end
  $display("INFO start_zero: cut-through first beat at most %0d cycles after the last cell needed",
           lag_high);
  if (problem != "") fail(problem);
  finish_pass();
endtask

// =============================================================================
// Discard jobs at line rate
// =============================================================================

// Every port sends one-beat errored frames back to back, then the same mixed
// with good frames. A stored errored frame is discarded after its cell is
// written, so each one becomes a discard job for the free walker. Back-to-back
// one-beat frames come faster than a port writes cells, so the ingress also
// holds s_axis_tready low at times.
task automatic test_err_discard();
  localparam int unsigned ERR_FRAMES = 3000;
  localparam int unsigned MIXED_FRAMES = 1500;
  longint unsigned stalls;
  watchdog_limit = 600000;
  drain_limit    = 200000;
  for (int n = 0; n < ERR_FRAMES; n++) begin
    for (int p = 0; p < P; p++) begin
      frame_t frame;
      frame     = make_frame(p, $urandom % P, 1 + $urandom % BEAT_BYTES, $urandom % CLASSES,
                             $urandom % PGS);
      frame.err = 1'b1;
      send(frame);
    end
  end
  wait_sources(400000);
  stalls = 0;
  for (int p = 0; p < P; p++) stalls += src_stall_cycles[p];
  $display("INFO err_discard: one-beat errored frames, %0d cycles of s_axis_tready low", stalls);

  for (int n = 0; n < MIXED_FRAMES; n++) begin
    for (int p = 0; p < P; p++) begin
      frame_t frame;
      if (($urandom % 100) < 75) begin
        frame     = make_frame(p, $urandom % P, 1 + $urandom % BEAT_BYTES, $urandom % CLASSES,
                               $urandom % PGS);
        frame.err = 1'b1;
      end else begin
        frame     = random_frame(p, PROFILE_ANY);
        frame.gap = 0;
      end
      send(frame);
    end
  end
  wait_sources(400000);
  stalls = 0;
  for (int p = 0; p < P; p++) stalls += src_stall_cycles[p];
  $display("INFO err_discard: after the mixed frames, %0d cycles of s_axis_tready low", stalls);
  finish_pass();
endtask

// One-beat frames on every port to random ports and classes. A port writes
// one cell every second cycle at most, so s_axis_tready must stay high while
// first beats are at least two cycles apart, which is line rate for frames of
// 27 bytes or more. Frames of 1 to 32 bytes back to back at line rate come
// faster and may be held off, but none may be lost or reordered. The errored
// phase is paced like the first.
task automatic test_one_beat_ready();
  localparam int unsigned FRAMES = 2000;
  localparam int unsigned PHASES = 3;
  longint unsigned stalls     [PHASES];
  string           phase_name [PHASES];
  bit              must_be_high[PHASES];
  watchdog_limit = 600000;
  drain_limit    = 200000;
  phase_name   = '{"paced good", "line-rate good", "paced errored"};
  must_be_high = '{1'b1, 1'b0, 1'b1};
  for (int phase = 0; phase < PHASES; phase++) begin
    for (int p = 0; p < P; p++) src_stall_cycles[p] = 0;
    for (int n = 0; n < FRAMES; n++) begin
      for (int p = 0; p < P; p++) begin
        frame_t frame;
        frame     = make_frame(p, $urandom % P, 1 + $urandom % BEAT_BYTES, $urandom % CLASSES,
                               $urandom % PGS);
        frame.err = (phase == 2);
        frame.gap = (phase == 1) ? 0 : 1;
        send(frame);
      end
    end
    wait_sources(400000);
    stalls[phase] = 0;
    for (int p = 0; p < P; p++) stalls[phase] += src_stall_cycles[p];
    $display("INFO one_beat_ready: %s one-beat frames, %0d cycles of s_axis_tready low",
             phase_name[phase], stalls[phase]);
  end
  for (int phase = 0; phase < PHASES; phase++) begin
    if (must_be_high[phase] && stalls[phase] != 0) begin
      fail($sformatf("s_axis_tready held low for %0d cycles with %s one-beat frames", stalls[phase],
                     phase_name[phase]));
    end
  end
  drain(drain_limit);
  finish_pass();
endtask

task automatic run_test(string name);
  case (name)
    "sf_directed":       test_sf_directed();
    "uc_random":         test_uc_random();
    "mac_backpressure":  test_mac_backpressure();
    "err_frames":        test_err_frames();
    "len_mismatch":      test_len_mismatch();
    "adm_drop":          test_adm_drop();
    "reset_traffic":     test_reset_traffic();
    "reset_full":        test_reset_full();
    "reset_first_cycle": test_reset_first_cycle();
    "pause":             test_pause();
    "pause_worst":       test_pause_worst();
    "perf_random_64":    test_perf(PROFILE_64, 1'b0, 1'b0, 1'b1);
    "perf_random_mixed": test_perf(PROFILE_MIXED, 1'b0, 1'b0, 1'b1);
    "perf_perm_64":      test_perf(PROFILE_64, 1'b0);
    "perf_perm_mixed":   test_perf(PROFILE_MIXED, 1'b0);
    "perf_perm_one_class": test_perf(PROFILE_64, 1'b1);
    "perf_perm_jumbo":   test_perf(PROFILE_JUMBO, 1'b0);
    "perf_incast":       test_perf_incast();
    "perf_write_sf":     test_perf(PROFILE_129, 1'b0);
    "perf_write_ct":     test_perf(PROFILE_129, 1'b0, 1'b1);
    "mc_groups":         test_mc_groups();
    "mc_pause":          test_mc_pause();
    "mc_err":            test_mc_err();
    "mc_reset":          test_mc_reset();
    "mc_line_rate":      test_mc_line_rate();
    "mc_jumbo":          test_mc_jumbo();
    "ct_latency":        test_ct_latency();
    "ct_link_conflict":  test_ct_link_conflict();
    "ct_speed_up":       test_ct_speed_up();
    "ct_short":          test_ct_short();
    "ct_seq_wrap":       test_ct_seq_wrap();
    "ct_underrun":       test_ct_underrun();
    "ct_mixed":          test_ct_mixed();
    "speeds":            test_speeds();
    "start_zero":        test_start_zero();
    "err_discard":       test_err_discard();
    "one_beat_ready":    test_one_beat_ready();
    "one_byte_same_sig": test_one_byte_same_sig();
    "desc_limit_busy":   test_desc_limit_busy();
    "adm_edge":          test_adm_edge();
    "short_twins":       test_short_twins();
    "walker_mix":        test_walker_mix();
    "urgent_read":       test_urgent_read();
    "dwrr_refill":       test_dwrr_refill();
    "dwrr_fetch":        test_dwrr_fetch();
    default: begin
      bit found;
      run_test_qos(name, found);
      if (!found) fail($sformatf("unknown test %s", name));
    end
  endcase
endtask
