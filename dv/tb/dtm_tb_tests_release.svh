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
                     phase, p, walker_ready_low[p], walker_first_low[p], src_stall_cycles[p]));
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

  // Phase 2: every ingress to two ports
  // One frame below the limit, so no decision lies at a threshold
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
// Test selection
// =============================================================================

task automatic run_test_release(string name, output bit found);
  found = 1'b1;
  case (name)
    "mc_spread_ready": test_mc_spread_ready();
    default:           found = 1'b0;
  endcase
endtask
