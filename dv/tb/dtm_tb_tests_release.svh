// =============================================================================
// dtm_tb_tests_release.svh : multicast write rate and lossless XON
// =============================================================================

// =============================================================================
// Deferred faults
// =============================================================================

// Each phase reports its faults and the test fails at its end, so one run
// shows every phase.
string release_faults[$];

function automatic void release_fault(string message);
  if (release_faults.size() < 20) $display("ERROR %s", message);
  release_faults.push_back(message);
endfunction

task automatic release_verdict();
  if (release_faults.size() != 0) begin
    fail($sformatf("%0d faults, the first: %s", release_faults.size(), release_faults[0]));
  end
  finish_pass();
endtask

// =============================================================================
// Multicast at one beat per cycle
// =============================================================================

// One beat offered in every cycle, the preamble and gap charge included
localparam int unsigned BACK_TO_BACK_MILLI = 2 * BEAT_MILLI;
localparam int unsigned SPREAD_LEN = 2048;

function automatic void offer_every_cycle(int unsigned p);
  src_rate_milli[p] = BACK_TO_BACK_MILLI;
endfunction

// Ready lows of one phase, over every cycle and over cycles with a beat
// offered. Any low fails, because Section 3.4 leaves none for this traffic.
task automatic check_spread_ready(string phase, logic [15:0] senders);
  int unsigned total;
  total = 0;
  for (int p = 0; p < P; p++) begin
    if (!senders[p]) continue;
    $display("INFO %s: ingress %0d s_axis_tready low %0d cycles, %0d with a beat offered", phase,
             p, walker_ready_low[p], src_stall_cycles[p]);
    total += walker_ready_low[p];
  end
  $display("RESULT %s.ready_low %0d target 0", phase, total);
  for (int p = 0; p < P; p++) begin
    if (senders[p] && walker_ready_low[p] != 0) begin
      release_fault($sformatf("%s: s_axis_tready[%0d] low for %0d cycles from cycle %0d, %0d with a beat offered",
                              phase, p, walker_ready_low[p], walker_first_low[p],
                              src_stall_cycles[p]));
    end
  end
endtask

// Largest number of 2,048-byte frames per ingress that every ingress can send
// at once, all still held, and still pass the shared, queue and descriptor
// tests of Section 6.2 at the reset values. Ingress p sends class p mod 8, so
// with P above 8 two ingresses share a class but never a target queue.
function automatic int unsigned spread_frames();
  int unsigned cells;
  int unsigned frames;
  cells  = cells_of(SPREAD_LEN);
  frames = 0;
  forever begin
    int unsigned next;
    int          held;
    next = frames + 1;
    held = int'(P * cells * next - cells);
    if (held < 0 || held > int'(RESET_VALUES.shared_size)) break;
    if (int'(cells * next) > ((int'(RESET_VALUES.shared_size) - held) >>> RESET_VALUES.pg_dt))
      break;
    if (2 * next > RESET_VALUES.port_desc_limit) break;
    if (4 * next > RESET_VALUES.slice_desc_limit) break;
    frames = next;
  end
  return frames;
endfunction

task automatic test_mc_spread_ready();
  localparam int unsigned FIRST_FRAMES = 12;
  localparam int unsigned FIRST_GROUP = 3;
  localparam int unsigned MAX_FRAMES = 12;
  int unsigned frames;
  logic [15:0] senders;
  watchdog_limit = 200000;
  drain_limit    = 100000;

  // Phase 1: ingress 1 to ports 1 and 2
  set_group(FIRST_GROUP, 16'h0006);
  clear_stats();
  offer_every_cycle(1);
  for (int n = 0; n < FIRST_FRAMES; n++) send(group_frame(1, FIRST_GROUP, SPREAD_LEN, 0, 0));
  walker_watch_start();
  while (!sources_idle()) @(posedge clk);
  walker_watch = 1'b0;
  check_spread_ready("one sender", 16'h0002);
  drain();

  // Phase 2: every ingress to two ports, one frame below the admission limit
  frames = spread_frames() - 1;
  if (frames > MAX_FRAMES) frames = MAX_FRAMES;
  if (frames < 2) fail($sformatf("only %0d frames per ingress fit the reset thresholds", frames));
  for (int p = 0; p < P; p++) begin
    set_group(16 + p, (16'(1) << ((p + 1) % P)) | (16'(1) << ((p + 2) % P)));
  end
  cycles(GROUP_WINDOW + 2);
  clear_stats();
  senders = 16'((32'd1 << P) - 1);
  for (int p = 0; p < P; p++) begin
    offer_every_cycle(p);
    for (int n = 0; n < frames; n++) send(group_frame(p, 16 + p, SPREAD_LEN, p % CLASSES, 0));
  end
  walker_watch_start();
  while (!sources_idle()) @(posedge clk);
  walker_watch = 1'b0;
  $display("INFO mc_spread_ready: %0d frames of %0d bytes per ingress in phase 2", frames,
           SPREAD_LEN);
  check_spread_ready("every sender", senders);
  drain();
  if (sb.verdicts[VERDICT_DROP] != 0 || sb.either_dropped != 0) begin
    release_fault($sformatf("%0d copies dropped", sb.verdicts[VERDICT_DROP] + sb.either_dropped));
  end
  release_verdict();
endtask

// =============================================================================
// XON of an emptied lossless group
// =============================================================================

// Every lossless group on every port is checked against the model while
// xon_watch is set. A group that the model places below its XON level must
// show xoff_tx low within XOFF_FALL_CYCLES, the 16 cycles of Section 6.3 and
// the 4-cycle lag of returns of Section 6.2.
bit              xon_watch = 1'b0;
longint unsigned xon_low_since[MAX_PORTS][PGS];
bit              xon_reported [MAX_PORTS][PGS];

always @(posedge clk) begin
  if (rst_n && xon_watch) begin
    for (int i = 0; i < P; i++) begin
      for (int g = 0; g < PGS; g++) begin
        if (!sb.act.lossless[g] || sb.xoff_expect(i, g) != XOFF_LOW) begin
          xon_low_since[i][g] = 0;
          xon_reported[i][g]  = 1'b0;
          continue;
        end
        if (xon_low_since[i][g] == 0) xon_low_since[i][g] = tb_cycle;
        if (xoff_tx[i][g] && tb_cycle > xon_low_since[i][g] + XOFF_FALL_CYCLES &&
            !xon_reported[i][g]) begin
          xon_reported[i][g] = 1'b1;
          release_fault($sformatf("xoff_tx[%0d][%0d] high %0d cycles after the model cleared the group (shared %0d, headroom %0d, XON level %0d)",
                                  i, g, tb_cycle - xon_low_since[i][g], sb.shared_used[i][g],
                                  sb.headroom_used[i][g], sb.xon_level(g)));
        end
      end
    end
  end
end

task automatic xon_watch_start();
  for (int i = 0; i < MAX_PORTS; i++) begin
    for (int g = 0; g < PGS; g++) begin
      xon_low_since[i][g] = 0;
      xon_reported[i][g]  = 1'b0;
    end
  end
  xon_watch = 1'b1;
endtask

task automatic wait_free_cells(int unsigned limit);
  logic [31:0] value;
  longint unsigned deadline;
  deadline = tb_cycle + limit;
  forever begin
    read_reg(REG_FREE_CELLS, value);
    if (value == TOTAL_CELLS) break;
    if (tb_cycle > deadline) fail($sformatf("FREE_CELLS read %0d, expected %0d", value,
                                            TOTAL_CELLS));
    cycles(16);
  end
endtask

task automatic test_xoff_release();
  localparam int unsigned SRC = 1;
  localparam int unsigned DST = 0;
  localparam int unsigned TC = 3;
  localparam int unsigned IDLE_TC = 2;
  localparam int unsigned SHARED = 42;
  localparam int unsigned FRAME_SPACING = 28;
  localparam int unsigned MAX_SENT = 200;
  localparam int unsigned HOLD_CYCLES = 3000;
  int unsigned     sent;
  int unsigned     idle_high[MAX_PORTS];
  longint unsigned emptied;
  watchdog_limit = 200000;
  drain_limit    = 60000;

  // Input A: one lossless group filled behind a pause
  set_shared_size(SHARED);
  set_class(TC, 1'b1, 1'b0, 1);
  commit();
  xon_watch_start();
  request_pause(DST, 8'hFF);
  cycles(16);
  sent = 0;
  while (!xoff_tx[SRC][TC]) begin
    if (sent == MAX_SENT) fail($sformatf("xoff_tx[%0d][%0d] still low after %0d frames", SRC, TC,
                                         sent));
    send(make_frame(SRC, DST, 64, TC, TC));
    sent++;
    cycles(FRAME_SPACING);
  end
  $display("INFO xoff_release: xoff_tx[%0d][%0d] rose after %0d frames, shared %0d, headroom %0d",
           SRC, TC, sent, sb.shared_used[SRC][TC], sb.headroom_used[SRC][TC]);
  wait_sources();
  cycles(200);
  if (sb.xoff_expect(SRC, TC) != XOFF_HIGH) begin
    fail($sformatf("model holds group %0d of ingress %0d below its XOFF point (shared %0d, point %0d)",
                   TC, SRC, sb.shared_used[SRC][TC], sb.xoff_point(TC)));
  end
  if (!xoff_tx[SRC][TC]) fail($sformatf("xoff_tx[%0d][%0d] fell while its cells were held", SRC,
                                        TC));

  // Release, and XOFF must follow the group down
  request_pause(DST, 8'h00);
  drain();
  if (sb.xoff_expect(SRC, TC) != XOFF_LOW) begin
    fail($sformatf("model still holds group %0d of ingress %0d after the drain (shared %0d, headroom %0d)",
                   TC, SRC, sb.shared_used[SRC][TC], sb.headroom_used[SRC][TC]));
  end
  wait_free_cells(2000);
  emptied = tb_cycle;
  cycles(XOFF_FALL_CYCLES);
  for (int k = 0; k < HOLD_CYCLES; k++) begin
    @(posedge clk);
    if (xoff_tx[SRC][TC]) begin
      release_fault($sformatf("xoff_tx[%0d][%0d] high %0d cycles after FREE_CELLS read %0d", SRC,
                              TC, tb_cycle - emptied, TOTAL_CELLS));
      break;
    end
  end
  no_lossless_drops(TC);

  // Input B: a lossless group whose XOFF point rounds to 0, never sent to
  set_pg(IDLE_TC, RESET_VALUES.pg_min, 6);
  set_class(IDLE_TC, 1'b1, 1'b0, 1);
  commit();
  for (int p = 0; p < P; p++) idle_high[p] = 0;
  for (int k = 0; k < HOLD_CYCLES; k++) begin
    @(posedge clk);
    for (int p = 0; p < P; p++) idle_high[p] += xoff_tx[p][IDLE_TC];
  end
  for (int p = 0; p < P; p++) begin
    if (idle_high[p] != 0) begin
      release_fault($sformatf("xoff_tx[%0d][%0d] high %0d of %0d cycles with no frame of the group sent, XOFF point %0d",
                              p, IDLE_TC, idle_high[p], HOLD_CYCLES, sb.xoff_point(IDLE_TC)));
    end
  end
  no_lossless_drops(IDLE_TC);
  xon_watch = 1'b0;
  restore_defaults();
  release_verdict();
endtask

// =============================================================================
// Test selection
// =============================================================================

task automatic run_test_release(string name, output bit found);
  found = 1'b1;
  case (name)
    "mc_spread_ready": test_mc_spread_ready();
    "xoff_release":    test_xoff_release();
    default:           run_test_lead(name, found);
  endcase
endtask
