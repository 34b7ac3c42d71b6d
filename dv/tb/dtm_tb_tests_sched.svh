// =============================================================================
// dtm_tb_tests_sched.svh : class scheduling and minimum shaper tests
// =============================================================================

`include "dtm_sched_model.svh"

// =============================================================================
// Class feeds
// =============================================================================

// A feed sends one class from one ingress port to one egress port and keeps
// a bounded number of frames and cells outstanding until the MAC takes them,
// so the class stays backlogged without filling the buffer. A feed with a
// rate is paced by its own byte credit, preamble and gap included.
localparam int unsigned FEEDS = 32;
localparam int unsigned FETCH_MIN_LEN = 32;
localparam int unsigned FETCH_MAX_LEN = 47;

typedef enum {
  LENGTH_MIXED,
  LENGTH_STANDARD,
  LENGTH_JUMBO,
  LENGTH_1500,
  LENGTH_SHORT,
  LENGTH_FETCH
} feed_length_e;

typedef struct {
  bit           on;
  int unsigned  src;
  int unsigned  dst;
  int unsigned  tc;
  feed_length_e lengths;
  int unsigned  frame_limit;
  int unsigned  cell_limit;
  int unsigned  rate_milli;
} feed_t;

feed_t       feeds                [    FEEDS];
int unsigned feed_count = 0;
int unsigned feed_open_frames     [    FEEDS];
int unsigned feed_open_cells      [    FEEDS];
int unsigned feed_next_len        [    FEEDS];
longint      feed_credit          [    FEEDS];
int unsigned feed_turn            [MAX_PORTS];
bit          feeds_running = 1'b0;

int unsigned short_max_len = 127;

function automatic int unsigned feed_length(feed_length_e lengths);
  int unsigned roll;
  roll = $urandom % 100;
  case (lengths)
    LENGTH_JUMBO: return MAX_FRAME;
    LENGTH_1500: return 1500;
    LENGTH_SHORT: return 64 + $urandom % (short_max_len - 63);
    LENGTH_FETCH: return FETCH_MIN_LEN + $urandom % (FETCH_MAX_LEN - FETCH_MIN_LEN + 1);
    LENGTH_STANDARD: return 64 + $urandom % 1455;
    default: begin
      if (roll < 40) return 64 + $urandom % 448;
      if (roll < 75) return 512 + $urandom % 1007;
      if (roll < 90) return 1519 + $urandom % (MAX_FRAME - 1519);
      return MAX_FRAME;
    end
  endcase
endfunction

function automatic void feeds_clear();
  feed_count = 0;
  for (int f = 0; f < FEEDS; f++) begin
    feeds[f].on         = 1'b0;
    feed_open_frames[f] = 0;
    feed_open_cells[f]  = 0;
    feed_credit[f]      = 0;
  end
  for (int p = 0; p < MAX_PORTS; p++) feed_turn[p] = 0;
endfunction

function automatic int unsigned add_feed(int unsigned src, int unsigned dst, int unsigned tc,
                                         feed_length_e lengths, int unsigned frame_limit,
                                         int unsigned cell_limit, int unsigned rate_milli = 0);
  int unsigned f;
  if (feed_count == FEEDS) fail("too many class feeds");
  f                   = feed_count++;
  feeds[f]            = '{1'b1, src, dst, tc, lengths, frame_limit, cell_limit, rate_milli};
  feed_open_frames[f] = 0;
  feed_open_cells[f]  = 0;
  feed_credit[f]      = 0;
  feed_next_len[f]    = feed_length(lengths);
  return f;
endfunction

function automatic void feeds_stop(int tc = -1);
  for (int f = 0; f < feed_count; f++) begin
    if (tc < 0 || feeds[f].tc == tc) feeds[f].on = 1'b0;
  end
endfunction

function automatic int unsigned feeds_open(int tc = -1);
  int unsigned open;
  open = 0;
  for (int f = 0; f < feed_count; f++) begin
    if (tc < 0 || feeds[f].tc == tc) open += feed_open_frames[f];
  end
  return open;
endfunction

function automatic void feed_done(int unsigned f, int unsigned len);
  if (f >= feed_count || feed_open_frames[f] == 0) return;
  feed_open_frames[f]--;
  feed_open_cells[f] -= cells_of(len);
endfunction

always @(posedge clk) begin
  for (int f = 0; f < feed_count; f++) begin
    if (feeds[f].rate_milli != 0 && feed_credit[f] < longint'(1000 * (MAX_FRAME + WIRE_OVERHEAD)))
      feed_credit[f] += feeds[f].rate_milli;
  end
end

always @(negedge clk) begin
  if (feeds_running && rst_n) begin
    for (int p = 0; p < P; p++) begin
      if (src_queue[p].size() != 0 || src_active[p]) continue;
      for (int k = 0; k < feed_count; k++) begin
        int unsigned f;
        frame_t      frame;
        f = (feed_turn[p] + k) % feed_count;
        if (!feeds[f].on || feeds[f].src != p) continue;
        if (feed_open_frames[f] >= feeds[f].frame_limit) continue;
        if (feed_open_cells[f] + cells_of(feed_next_len[f]) > feeds[f].cell_limit) continue;
        if (feeds[f].rate_milli != 0 && feed_credit[f] < 0) continue;
        frame = make_frame(p, feeds[f].dst, feed_next_len[f], feeds[f].tc, $urandom % PGS);
        track(frame, FEED_STREAM + f);
        send(frame);
        feed_open_frames[f]++;
        feed_open_cells[f] += cells_of(frame.len);
        if (feeds[f].rate_milli != 0) feed_credit[f] -= longint'(wire_milli(frame.len));
        feed_next_len[f] = feed_length(feeds[f].lengths);
        feed_turn[p]     = (f + 1) % feed_count;
        break;
      end
    end
  end
end

// Fed frames received whole and not started at the egress, per egress port
// and class. A class with none waiting cannot have been backlogged.
int unsigned            feed_waiting         [MAX_PORTS] [CLASSES];
longint unsigned        feed_empty_cycles    [MAX_PORTS] [CLASSES];
bit                     feed_counting = 1'b0;
bit                     feed_in_frame        [MAX_PORTS];
logic            [31:0] feed_key             [MAX_PORTS];
bit                     feed_out_frame       [MAX_PORTS];

function automatic void feed_counts_clear();
  for (int p = 0; p < MAX_PORTS; p++) begin
    for (int c = 0; c < CLASSES; c++) feed_empty_cycles[p][c] = 0;
  end
endfunction

// Class of a fed frame known by its first word, or -1
function automatic int fed_class(logic [31:0] key);
  if (!tracked.exists(key) || tracked[key].stream < FEED_STREAM) return -1;
  return int'(tracked[key].tc);
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    for (int p = 0; p < MAX_PORTS; p++) begin
      feed_in_frame[p]  = 1'b0;
      feed_out_frame[p] = 1'b0;
      for (int c = 0; c < CLASSES; c++) feed_waiting[p][c] = 0;
    end
  end else begin
    for (int p = 0; p < P; p++) begin
      int tc;
      if (s_axis_tvalid[p] && s_axis_tready[p]) begin
        if (!feed_in_frame[p]) feed_key[p] = s_axis_tdata[p][31:0];
        feed_in_frame[p] = !s_axis_tlast[p];
        tc = fed_class(feed_key[p]);
        if (s_axis_tlast[p] && tc >= 0) begin
          for (int e = 0; e < P; e++) begin
            if (tracked[feed_key[p]].dest[e]) feed_waiting[e][tc]++;
          end
        end
      end
      if (m_axis_tvalid[p] && m_axis_tready[p]) begin
        tc = fed_class(m_axis_tdata[p][31:0]);
        if (!feed_out_frame[p] && tc >= 0 && feed_waiting[p][tc] != 0) feed_waiting[p][tc]--;
        feed_out_frame[p] = !m_axis_tlast[p];
      end
      if (feed_counting) begin
        for (int c = 0; c < CLASSES; c++) begin
          if (feed_waiting[p][c] == 0) feed_empty_cycles[p][c]++;
        end
      end
    end
  end
end

// Window of the measurement, with the backlog counted over it
task automatic feed_window(int unsigned warmup, int unsigned window);
  cycles(warmup);
  feed_counts_clear();
  feed_counting = 1'b1;
  cycles(window);
  feed_counting = 1'b0;
endtask

task automatic wait_feeds_empty(int tc = -1, int unsigned limit = 400000);
  longint unsigned deadline;
  int unsigned     open;
  deadline = tb_cycle + limit;
  open     = feeds_open(tc);
  while (open != 0) begin
    @(posedge clk);
    open = feeds_open(tc);
    if (tb_cycle > deadline) begin
      fail($sformatf("%0d fed frames never left, so a fed class was not kept backlogged", open));
    end
  end
endtask

// Lossy thresholds that admit every fed frame. The feeds hold at most 736
// cells of the reduced buffer, its size less the guard of Section 6.2, so
// the reduced build sets a shared pool far above the buffer and lets the feeds
// bound the occupancy. Otherwise the queue test of the class with the largest
// share fails while the other classes hold their cells.
task automatic sched_admission();
`ifdef DTM_TB_REDUCED
  set_shared_size(8192);
  set_desc_reserve(0);
  set_slice_desc_limit(320);
  set_port_desc_limit(160);
`endif
endtask

task automatic set_quantum(int unsigned c, int unsigned bytes);
  cfg_write(reg_class(c, 'h4), bytes);
endtask

task automatic set_strict(int unsigned c, bit strict);
  set_class(c, 1'b0, strict, sb.shadow.queue_dt[c]);
endtask

// =============================================================================
// Measurements at the egress pins
// =============================================================================

localparam int unsigned SCHED_WINDOW = 100000;
localparam int unsigned SCHED_WARMUP = 5000;
localparam real SHARE_TOLERANCE = 0.01;
localparam real LINE_RATE_TARGET = 0.995;

// The classes stay backlogged this long after the window, so the reference
// model finds the frames a class would have sent had it been served less
localparam int unsigned SCHED_TAIL = 20000;

// Frame bytes of each class whose first beat falls in the window
function automatic void class_bytes(int unsigned port, longint unsigned from, longint unsigned to,
                                    ref longint unsigned bytes[CLASSES]);
  for (int c = 0; c < CLASSES; c++) bytes[c] = 0;
  foreach (egress_log[port][k]) begin
    egress_rec_t rec;
    rec = egress_log[port][k];
    if (rec.tc < 0 || rec.start < from || rec.start >= to) continue;
    bytes[rec.tc] += rec.bytes;
  end
endfunction

// Bytes offered by the feeds of a class to a port, by first beat at ingress
function automatic longint unsigned offered_bytes(int unsigned port, int unsigned tc,
                                                  longint unsigned from, longint unsigned to);
  longint unsigned bytes;
  bytes = 0;
  foreach (tracked[key]) begin
    tracked_t entry;
    entry = tracked[key];
    if (entry.stream < FEED_STREAM || entry.tc != tc || !entry.dest[port]) continue;
    if (entry.first_cycle < from || entry.first_cycle >= to) continue;
    bytes += entry.len;
  end
  return bytes;
endfunction

// Wire rate of a port between its first and last frame start in the window,
// as a fraction of 100 Gb/s
function automatic real wire_fraction(int unsigned port, longint unsigned from,
                                      longint unsigned to);
  start_t          starts[$];
  longint unsigned bytes;
  collect_starts(port, -1, from, to, starts);
  if (starts.size() < 3) return 0.0;
  bytes = 0;
  for (int k = 0; k < starts.size() - 1; k++) bytes += starts[k].bytes + WIRE_OVERHEAD;
  return real'(bytes) / real'(starts[$].cycle - starts[0].cycle) /
      (real'(RATE_100G_MILLI) / 1000.0);
endfunction

function automatic real abs_real(real value);
  return (value < 0.0) ? -value : value;
endfunction

// Byte shares of the round-robin members against their quanta and against the
// reference model, which serves the same frames of each class in order.
// Returns the largest deviation in share.
function automatic real check_dwrr_shares(
    string what, int unsigned port, logic [CLASSES-1:0] members, int unsigned quantum[CLASSES],
    longint unsigned from, longint unsigned to);
  longint unsigned bytes         [CLASSES];
  real             share         [CLASSES];
  real             model_share   [CLASSES];
  real             quantum_share [CLASSES];
  longint unsigned total;
  longint unsigned model_total;
  longint unsigned quantum_total;
  real             worst;
  string           problem;
  class_bytes(port, from, to, bytes);
  total         = 0;
  quantum_total = 0;
  for (int c = 0; c < CLASSES; c++) begin
    if (!members[c]) continue;
    total += bytes[c];
    quantum_total += quantum[c];
  end
  if (total == 0) fail($sformatf("%s: no round-robin bytes sent in the window", what));

  // Reference model over the frames that left from the window on
  dwrr_clear();
  foreach (egress_log[port][k]) begin
    egress_rec_t rec;
    rec = egress_log[port][k];
    if (rec.tc < 0 || rec.start < from || !members[rec.tc]) continue;
    dwrr_queue[rec.tc].push_back(rec.bytes);
  end
  dwrr_serve(members, quantum, total);
  model_total = 0;
  for (int c = 0; c < CLASSES; c++) model_total += dwrr_served[c];

  worst   = 0.0;
  problem = "";
  for (int c = 0; c < CLASSES; c++) begin
    if (!members[c]) continue;
    share[c]         = real'(bytes[c]) / real'(total);
    model_share[c]   = (model_total == 0) ? 0.0 : real'(dwrr_served[c]) / real'(model_total);
    quantum_share[c] = real'(quantum[c]) / real'(quantum_total);
    $display(
        "INFO %s: class %0d quantum %0d, %0d bytes, share %.3f%%, model %.3f%%, quantum %.3f%%, %0d cycles with no frame waiting",
        what, c, quantum[c], bytes[c], 100.0 * share[c], 100.0 * model_share[c],
        100.0 * quantum_share[c], feed_empty_cycles[port][c]);
    if (abs_real(share[c] - model_share[c]) > worst) worst = abs_real(share[c] - model_share[c]);
    if (abs_real(share[c] - quantum_share[c]) > worst)
      worst = abs_real(share[c] - quantum_share[c]);
    if (problem == "" && abs_real(share[c] - quantum_share[c]) > SHARE_TOLERANCE) begin
      problem = $sformatf(
          "%s: class %0d took %.3f%% of the round-robin bytes, its quantum share is %.3f%%",
          what,
          c,
          100.0 * share[c],
          100.0 * quantum_share[c]
      );
    end
    if (problem == "" && abs_real(share[c] - model_share[c]) > SHARE_TOLERANCE) begin
      problem = $sformatf(
          "%s: class %0d took %.3f%% of the round-robin bytes, the reference model %.3f%%",
          what,
          c,
          100.0 * share[c],
          100.0 * model_share[c]
      );
    end
  end
  if (problem != "") fail(problem);

  // The model needs more frames of a class than the port ever sent
  if (dwrr_ran_dry) begin
    fail($sformatf(
         "%s: a class ran out of frames in the reference model after %0d of %0d bytes",
         what,
         model_total,
         total
         ));
  end
  return worst;
endfunction

// Every frame that starts in the window must be of the one class allowed
function automatic void only_class_starts(string what, int unsigned port, int unsigned tc,
                                          longint unsigned from, longint unsigned to);
  int unsigned count;
  count = 0;
  foreach (egress_log[port][k]) begin
    egress_rec_t rec;
    rec = egress_log[port][k];
    if (rec.start < from || rec.start >= to) continue;
    if (rec.tc != int'(tc)) begin
      fail($sformatf(
           "%s: port %0d started a class %0d frame at cycle %0d while class %0d was backlogged",
           what,
           port,
           rec.tc,
           rec.start,
           tc
           ));
    end
    count++;
  end
  if (count < 10) fail($sformatf("%s: port %0d started only %0d frames", what, port, count));
  $display("INFO %s: port %0d started %0d frames, all of class %0d", what, port, count, tc);
endfunction

task automatic sched_setup();
  watchdog_limit = 4000000;
  clear_tracking();
  clear_streams();
  feeds_clear();
  egress_logging = 1'b1;
  feeds_running  = 1'b1;
  sched_admission();
endtask

// Port groups: egress port e is fed by ingress ports 4e to 4e+3
function automatic int unsigned sched_ports();
  return P / 4;
endfunction

// =============================================================================
// Deficit weighted round robin
// =============================================================================

// Four round-robin classes per measured port, each from its own ingress port
// at line rate, quanta 1:2:4:8 given against the class order
task automatic dwrr_weights_run(string what, feed_length_e lengths, int unsigned frame_limit[4],
                                int unsigned cell_limit[4]);
  int unsigned                   members     [      4];
  int unsigned                   quantum     [CLASSES];
  logic            [CLASSES-1:0] member_mask;
  longint unsigned               from;
  real                           worst;
  sched_setup();
  members     = '{6, 1, 4, 3};
  member_mask = '0;
  for (int c = 0; c < CLASSES; c++) quantum[c] = 2048;
  for (int k = 0; k < 4; k++) begin
    quantum[members[k]] = 512 << k;
    member_mask[members[k]] = 1'b1;
    set_quantum(members[k], quantum[members[k]]);
  end
  commit();

  for (int e = 0; e < sched_ports(); e++) begin
    for (int k = 0; k < 4; k++) begin
      void'(add_feed(4 * e + k, e, members[k], lengths, frame_limit[k], cell_limit[k]));
    end
  end
  from = tb_cycle + SCHED_WARMUP;
  feed_window(SCHED_WARMUP, SCHED_WINDOW);
  cycles(SCHED_TAIL);
  feeds_stop();
  wait_feeds_empty();

  worst = 0.0;
  for (int e = 0; e < sched_ports(); e++) begin
    real deviation;
    real line;
    deviation = check_dwrr_shares($sformatf("%s port %0d", what, e), e, member_mask, quantum,
                                  from, from + SCHED_WINDOW);
    if (deviation > worst) worst = deviation;
    line = wire_fraction(e, from, from + SCHED_WINDOW);
    $display("INFO %s: port %0d at %.3f%% of its line rate", what, e, 100.0 * line);
    if (line < LINE_RATE_TARGET) begin
      fail($sformatf(
           "port %0d ran at %.3f%% of its line rate with four classes backlogged", e, 100.0 * line
           ));
    end
  end
  $display("RESULT %s %.3f target %.3f", what, 100.0 * worst, 100.0 * SHARE_TOLERANCE);
  finish_pass();
endtask

// A class is kept backlogged for the time its frames take to arrive, so its
// outstanding frames and cells grow with its share. A 9,216-byte frame in
// progress at the egress and one arriving at the ingress hold 144 cells.
task automatic test_dwrr_weights();
  int unsigned frame_limit[4];
  int unsigned cell_limit [4];
`ifdef DTM_TB_REDUCED
  frame_limit = '{16, 24, 40, 64};
  cell_limit  = '{96, 128, 192, 320};
`else
  frame_limit = '{32, 32, 48, 64};
  cell_limit  = '{300, 400, 600, 900};
`endif
  dwrr_weights_run("dwrr_weights", LENGTH_MIXED, frame_limit, cell_limit);
endtask

// Frames of one cell, so a class sends many frames in each visit and its
// next head is fetched between them. Feeds shallower than about 14 frames
// let a queue run empty between frames, which clears a deficit by rule.
task automatic test_dwrr_weights_short();
  int unsigned frame_limit[4];
  int unsigned frames;
`ifdef DTM_TB_REDUCED
  frames = 32;
`else
  frames = 48;
`endif
  void'($value$plusargs("feed_frames=%d", frames));
  void'($value$plusargs("short_max_len=%d", short_max_len));
  frame_limit = '{frames, frames, frames, frames};
  dwrr_weights_run("dwrr_weights_short", LENGTH_SHORT, frame_limit, frame_limit);
endtask

// Strict classes 6 and 3 and round-robin classes 4 and 1 on each measured
// port. First the strict classes are offered 20% and 15% of the line and the
// round-robin classes share the rest 3:1. Then class 6 and class 3 in turn are
// backlogged, and no other class may start a frame.
task automatic test_strict_priority();
  localparam int unsigned STRICT_HIGH = 6;
  localparam int unsigned STRICT_LOW = 3;
  localparam int unsigned SHARED_HIGH = 4;
  localparam int unsigned SHARED_LOW = 1;
  localparam int unsigned ORDER_WINDOW = 20000;
  int unsigned                   quantum     [CLASSES];
  logic            [CLASSES-1:0] member_mask;
  int unsigned                   frame_limit;
  int unsigned                   cell_limit;
  longint unsigned               from;
  real                           worst;
  sched_setup();
  for (int c = 0; c < CLASSES; c++) quantum[c] = 2048;
  quantum[SHARED_HIGH] = 3072;
  quantum[SHARED_LOW]  = 1024;
  set_quantum(SHARED_HIGH, quantum[SHARED_HIGH]);
  set_quantum(SHARED_LOW, quantum[SHARED_LOW]);
  set_strict(STRICT_HIGH, 1'b1);
  set_strict(STRICT_LOW, 1'b1);
  member_mask = '0;
  member_mask[SHARED_HIGH] = 1'b1;
  member_mask[SHARED_LOW] = 1'b1;
  commit();

`ifdef DTM_TB_REDUCED
  frame_limit = 11;
  cell_limit  = 88;
`else
  frame_limit = 24;
  cell_limit  = 200;
`endif

  // Strict classes below the line rate
  for (int e = 0; e < sched_ports(); e++) begin
    void'(add_feed(
        4 * e, e, STRICT_HIGH, LENGTH_STANDARD, frame_limit, cell_limit, RATE_100G_MILLI / 5
    ));
    void'(add_feed(
        4 * e + 1, e, STRICT_LOW, LENGTH_STANDARD, frame_limit, cell_limit, RATE_100G_MILLI * 3 / 20
    ));
    void'(add_feed(4 * e + 2, e, SHARED_HIGH, LENGTH_STANDARD, frame_limit, cell_limit));
    void'(add_feed(4 * e + 3, e, SHARED_LOW, LENGTH_STANDARD, frame_limit, cell_limit));
  end
  from = tb_cycle + SCHED_WARMUP;
  feed_window(SCHED_WARMUP, SCHED_WINDOW);
  cycles(SCHED_TAIL);
  feeds_stop();
  wait_feeds_empty();

  worst = 0.0;
  for (int e = 0; e < sched_ports(); e++) begin
    longint unsigned bytes [CLASSES];
    longint unsigned total;
    real             line;
    class_bytes(e, from, from + SCHED_WINDOW, bytes);
    total = 0;
    for (int c = 0; c < CLASSES; c++) total += bytes[c];
    for (int k = 0; k < 2; k++) begin
      int unsigned     tc;
      longint unsigned offered;
      real             gap;
      tc      = (k == 0) ? STRICT_HIGH : STRICT_LOW;
      offered = offered_bytes(e, tc, from, from + SCHED_WINDOW);
      gap     = abs_real(real'(bytes[tc]) - real'(offered)) / real'(total);
      $display("INFO strict_priority port %0d: strict class %0d offered %0d bytes, sent %0d", e,
               tc, offered, bytes[tc]);
      if (gap > worst) worst = gap;
      if (gap > SHARE_TOLERANCE) begin
        fail($sformatf(
             "port %0d sent %0d bytes of strict class %0d against %0d offered",
             e,
             bytes[tc],
             tc,
             offered
             ));
      end
    end
    begin
      real deviation;
      deviation = check_dwrr_shares(
          $sformatf(
              "strict_priority port %0d remainder", e
          ),
          e,
          member_mask,
          quantum,
          from,
          from + SCHED_WINDOW
      );
      if (deviation > worst) worst = deviation;
    end
    line = wire_fraction(e, from, from + SCHED_WINDOW);
    $display("INFO strict_priority: port %0d at %.3f%% of its line rate", e, 100.0 * line);
    if (line < LINE_RATE_TARGET) begin
      fail($sformatf("port %0d ran at %.3f%% of its line rate", e, 100.0 * line));
    end
  end

  // Both strict classes backlogged, then the lower one alone
  feeds_clear();
  for (int e = 0; e < sched_ports(); e++) begin
    void'(add_feed(4 * e, e, STRICT_HIGH, LENGTH_STANDARD, frame_limit, cell_limit));
    void'(add_feed(4 * e + 1, e, STRICT_HIGH, LENGTH_STANDARD, frame_limit, cell_limit));
    void'(add_feed(4 * e + 2, e, STRICT_LOW, LENGTH_STANDARD, frame_limit, cell_limit));
    void'(add_feed(4 * e + 3, e, STRICT_LOW, LENGTH_STANDARD, frame_limit, cell_limit));
    void'(add_feed(4 * e, e, SHARED_HIGH, LENGTH_STANDARD, frame_limit, cell_limit));
    void'(add_feed(4 * e + 1, e, SHARED_LOW, LENGTH_STANDARD, frame_limit, cell_limit));
    void'(add_feed(4 * e + 2, e, SHARED_HIGH, LENGTH_STANDARD, frame_limit, cell_limit));
    void'(add_feed(4 * e + 3, e, SHARED_LOW, LENGTH_STANDARD, frame_limit, cell_limit));
  end
  cycles(3000);
  from = tb_cycle;
  cycles(ORDER_WINDOW);
  for (int e = 0; e < sched_ports(); e++) begin
    only_class_starts("strict_priority", e, STRICT_HIGH, from, from + ORDER_WINDOW);
  end
  feeds_stop(STRICT_HIGH);
  wait_feeds_empty(STRICT_HIGH);
  cycles(1000);
  from = tb_cycle;
  cycles(ORDER_WINDOW);
  for (int e = 0; e < sched_ports(); e++) begin
    only_class_starts("strict_priority", e, STRICT_LOW, from, from + ORDER_WINDOW);
  end
  feeds_stop();
  wait_feeds_empty();
  $display("RESULT strict_priority %.3f target %.3f", 100.0 * worst, 100.0 * SHARE_TOLERANCE);
  finish_pass();
endtask

// The smallest quantum with 9,216-byte frames: one class sent by two ingress
// ports, then four classes, then four classes with QUANTUM written as 1,
// which counts as the smallest quantum
task automatic test_dwrr_jumbo_quantum();
  int unsigned     classes     [4];
  int unsigned     frame_limit;
  longint unsigned from;
  real             lowest;
  string           phase_name  [3];
  sched_setup();
  classes    = '{0, 3, 5, 7};
  phase_name = '{"one class", "four classes", "four classes, QUANTUM 1"};
  lowest = 1.0;
  for (int phase = 0; phase < 3; phase++) begin
    for (int c = 0; c < CLASSES; c++) set_quantum(c, (phase == 2) ? 1 : DWRR_MIN_QUANTUM);
    commit();
    feeds_clear();
`ifdef DTM_TB_REDUCED
    frame_limit = (phase == 0) ? 3 : 2;
`else
    frame_limit = 6;
`endif
    for (int e = 0; e < sched_ports(); e++) begin
      for (int k = 0; k < 4; k++) begin
        if (phase == 0 && k >= 2) continue;
        void'(add_feed(
            4 * e + k,
            e,
            (phase == 0) ? 2 : classes[k],
            LENGTH_JUMBO,
            frame_limit,
            frame_limit * MAX_CELLS
        ));
      end
    end
    from = tb_cycle + SCHED_WARMUP;
    feed_window(SCHED_WARMUP, SCHED_WINDOW);
    feeds_stop();
    for (int e = 0; e < sched_ports(); e++) begin
      real line;
      line = wire_fraction(e, from, from + SCHED_WINDOW);
      $display("INFO dwrr_jumbo_quantum: port %0d, %s, %.3f%% of its line rate", e,
               phase_name[phase], 100.0 * line);
      if (line < lowest) lowest = line;
      if (line < LINE_RATE_TARGET) begin
        fail($sformatf(
             "port %0d ran at %.3f%% of its line rate, %s at the smallest quantum",
             e,
             100.0 * line,
             phase_name[phase]
             ));
      end
    end
    wait_feeds_empty();
  end
  $display("RESULT dwrr_jumbo_quantum %.3f target %.3f", 100.0 * lowest, 100.0 * LINE_RATE_TARGET);
  finish_pass();
endtask

// =============================================================================
// Minimum shapers with every class backlogged
// =============================================================================

// Egress port e is fed class 6 by ingress e and class 2 by ingress e + P/2.
// First class 6 holds a minimum against class 2 with a quantum 256 times its
// own. Then class 7 is strict and backlogged, and classes 6 and 2 each get
// exactly their minimum.
task automatic test_shaper_min_backlogged();
  localparam int unsigned LEN = 1500;
  real             min6        [MAX_PORTS];
  real             min2;
  real             port_rate;
  int unsigned     frame_limit;
  longint unsigned from;
  sched_setup();
  port_rate = payload_rate(0, LEN);
  min2      = real'(rate_code(0.15 * port_rate)) / 1048576.0;
  set_quantum(6, 64);
  set_quantum(2, 16384);
  for (int e = 0; e < P / 2; e++) begin
    min6[e] = real'(rate_code((0.2 + 0.05 * (e % 4)) * port_rate)) / 1048576.0;
    cfg_write(map_class_shaper(e, 6, MAP_MIN_RATE), rate_code(min6[e]));
  end
  commit();
`ifdef DTM_TB_REDUCED
  frame_limit = 7;
`else
  frame_limit = 16;
`endif

  for (int phase = 0; phase < 2; phase++) begin
    feeds_clear();
    if (phase == 1) begin
      set_strict(7, 1'b1);
      for (int e = 0; e < P / 2; e++) begin
        cfg_write(map_class_shaper(e, 2, MAP_MIN_RATE), rate_code(min2));
      end
      commit();
    end
    for (int e = 0; e < P / 2; e++) begin
      void'(add_feed(e, e, 6, LENGTH_1500, frame_limit, frame_limit * cells_of(LEN)));
      void'(add_feed(e + P / 2, e, 2, LENGTH_1500, frame_limit, frame_limit * cells_of(LEN)));
      if (phase == 1) begin
        void'(add_feed(e, e, 7, LENGTH_1500, frame_limit, frame_limit * cells_of(LEN)));
        void'(add_feed(e + P / 2, e, 7, LENGTH_1500, frame_limit, frame_limit * cells_of(LEN)));
      end
    end
    from = tb_cycle + SCHED_WARMUP;
    feed_window(SCHED_WARMUP, SCHED_WINDOW);
    feeds_stop();

    for (int e = 0; e < P / 2; e++) begin
      for (int k = 0; k < 2; k++) begin
        int unsigned tc;
        real         minimum;
        real         got;
        start_t      starts  [$];
        tc      = (k == 0) ? 6 : 2;
        minimum = (tc == 6) ? min6[e] : min2;
        if (phase == 0 && tc == 2) continue;
        collect_starts(e, tc, from, from + SCHED_WINDOW, starts);
        got = measured_rate(starts);
        $display(
            "INFO shaper_min_backlogged phase %0d: port %0d class %0d at %.4f bytes per cycle, minimum %.4f",
            phase, e, tc, got, minimum);
        if (got < minimum * 0.999) begin
          fail($sformatf(
               "port %0d class %0d ran at %.4f bytes per cycle, below its minimum %.4f",
               e,
               tc,
               got,
               minimum
               ));
        end
        if (got > minimum + 0.05 * port_rate) begin
          fail($sformatf(
               "port %0d class %0d ran at %.4f bytes per cycle, far above its minimum %.4f with %s backlogged",
               e,
               tc,
               got,
               minimum,
               (phase == 0) ? "class 2" : "strict class 7"
               ));
        end
      end
      begin
        real line;
        line = wire_fraction(e, from, from + SCHED_WINDOW);
        if (line < LINE_RATE_TARGET) begin
          fail($sformatf(
               "port %0d ran at %.3f%% of its line rate in phase %0d", e, 100.0 * line, phase));
        end
      end
    end
    wait_feeds_empty();
  end
  finish_pass();
endtask

// =============================================================================
// Minimum shaper ahead of strict and round-robin classes
// =============================================================================

// Port e has class 2 with a minimum of 15% to 30% of the port and a quantum of
// 64, strict class 6 and round-robin classes 4 and 1 with quanta of 3,072 and
// 1,024, each class from its own ingress port. First class 6 is backlogged,
// so class 2 gets its minimum and class 6 the rest. Then class 6 is offered
// 20% of the line and classes 4 and 1 share what is left 3:1.
task automatic test_shaper_min_strict();
  localparam int unsigned MINIMUM = 2;
  localparam int unsigned STRICT = 6;
  localparam int unsigned SHARED_HIGH = 4;
  localparam int unsigned SHARED_LOW = 1;
  int unsigned                   quantum     [CLASSES];
  logic            [CLASSES-1:0] member_mask;
  real                           minimum     [MAX_PORTS];
  real                           port_rate;
  int unsigned                   frame_limit;
  int unsigned                   cell_limit;
  longint unsigned               from;
  real                           worst;
  sched_setup();
  port_rate = payload_rate(0, 1500);
  for (int c = 0; c < CLASSES; c++) quantum[c] = 2048;
  quantum[MINIMUM]     = 64;
  quantum[SHARED_HIGH] = 3072;
  quantum[SHARED_LOW]  = 1024;
  set_quantum(MINIMUM, quantum[MINIMUM]);
  set_quantum(SHARED_HIGH, quantum[SHARED_HIGH]);
  set_quantum(SHARED_LOW, quantum[SHARED_LOW]);
  set_strict(STRICT, 1'b1);
  member_mask = '0;
  member_mask[SHARED_HIGH] = 1'b1;
  member_mask[SHARED_LOW] = 1'b1;
  for (int e = 0; e < sched_ports(); e++) begin
    minimum[e] = real'(rate_code((0.15 + 0.05 * (e % 4)) * port_rate)) / 1048576.0;
    cfg_write(map_class_shaper(e, MINIMUM, MAP_MIN_RATE), rate_code(minimum[e]));
  end
  commit();
`ifdef DTM_TB_REDUCED
  frame_limit = 11;
  cell_limit  = 88;
`else
  frame_limit = 24;
  cell_limit  = 200;
`endif

  worst = 0.0;
  for (int phase = 0; phase < 2; phase++) begin
    string what;
    what = (phase == 0) ? "shaper_min_strict, strict backlogged" :
        "shaper_min_strict, strict at 20%";
    feeds_clear();
    for (int e = 0; e < sched_ports(); e++) begin
      void'(add_feed(4 * e, e, MINIMUM, LENGTH_STANDARD, frame_limit, cell_limit));
      void'(add_feed(4 * e + 1, e, STRICT, LENGTH_STANDARD, frame_limit, cell_limit,
                     (phase == 0) ? 0 : RATE_100G_MILLI / 5));
      if (phase == 0) void'(add_feed(4 * e, e, STRICT, LENGTH_STANDARD, frame_limit, cell_limit));
      void'(add_feed(4 * e + 2, e, SHARED_HIGH, LENGTH_STANDARD, frame_limit, cell_limit));
      void'(add_feed(4 * e + 3, e, SHARED_LOW, LENGTH_STANDARD, frame_limit, cell_limit));
    end
    from = tb_cycle + SCHED_WARMUP;
    feed_window(SCHED_WARMUP, SCHED_WINDOW);
    cycles(SCHED_TAIL);
    feeds_stop();
    wait_feeds_empty();

    for (int e = 0; e < sched_ports(); e++) begin
      longint unsigned bytes[CLASSES];
      longint unsigned total;
      start_t          starts[$];
      real             got;
      real             line;
      class_bytes(e, from, from + SCHED_WINDOW, bytes);
      total = 0;
      for (int c = 0; c < CLASSES; c++) total += bytes[c];

      // Class with a minimum
      collect_starts(e, MINIMUM, from, from + SCHED_WINDOW, starts);
      got = measured_rate(starts);
      $display("INFO %s: port %0d class %0d at %.4f bytes per cycle, minimum %.4f", what, e,
               MINIMUM, got, minimum[e]);
      if (got < minimum[e] * 0.999) begin
        fail($sformatf("%s: port %0d class %0d ran at %.4f bytes per cycle, below its minimum %.4f",
                       what, e, MINIMUM, got, minimum[e]));
      end
      if (got > minimum[e] + 0.05 * port_rate) begin
        fail($sformatf(
             "%s: port %0d class %0d ran at %.4f bytes per cycle, far above its minimum %.4f",
             what,
             e,
             MINIMUM,
             got,
             minimum[e]
             ));
      end

      // Strict class and the round-robin classes
      if (phase == 0) begin
        if (bytes[SHARED_HIGH] + bytes[SHARED_LOW] != 0) begin
          fail($sformatf(
               "%s: port %0d sent %0d round-robin bytes while class %0d was backlogged, %0d cycles with no class %0d frame waiting",
               what,
               e,
               bytes[SHARED_HIGH] + bytes[SHARED_LOW],
               STRICT,
               feed_empty_cycles[e][STRICT],
               STRICT
               ));
        end
        $display("INFO %s: port %0d class %0d sent %0d of %0d bytes", what, e, STRICT,
                 bytes[STRICT], total);
      end else begin
        longint unsigned offered;
        real             gap;
        real             deviation;
        offered = offered_bytes(e, STRICT, from, from + SCHED_WINDOW);
        gap     = abs_real(real'(bytes[STRICT]) - real'(offered)) / real'(total);
        $display("INFO %s: port %0d class %0d offered %0d bytes, sent %0d", what, e, STRICT,
                 offered, bytes[STRICT]);
        if (gap > worst) worst = gap;
        if (gap > SHARE_TOLERANCE) begin
          fail($sformatf("%s: port %0d sent %0d bytes of strict class %0d against %0d offered",
                         what, e, bytes[STRICT], STRICT, offered));
        end
        deviation = check_dwrr_shares($sformatf("%s, port %0d remainder", what, e), e, member_mask,
                                      quantum, from, from + SCHED_WINDOW);
        if (deviation > worst) worst = deviation;
      end

      line = wire_fraction(e, from, from + SCHED_WINDOW);
      $display("INFO %s: port %0d at %.3f%% of its line rate", what, e, 100.0 * line);
      if (line < LINE_RATE_TARGET) begin
        fail($sformatf("%s: port %0d ran at %.3f%% of its line rate", what, e, 100.0 * line));
      end
    end
  end
  $display("RESULT shaper_min_strict %.3f target %.3f", 100.0 * worst, 100.0 * SHARE_TOLERANCE);
  finish_pass();
endtask

// =============================================================================
// Queues that run empty and refill
// =============================================================================

// Every ingress port sends short bursts of 64-byte frames at line rate, each
// burst of one class, to the measured port of its group. Bursts are spaced for
// 95% load at the egress, so every queue runs empty and refills many times.
// Classes 7 and 6 are strict and classes 5 to 0 share the rest by round robin.
localparam int unsigned REFILL_BURSTS = 300;
localparam int unsigned REFILL_STREAM = 200;
localparam int unsigned REFILL_LOAD_PCT = 95;

// A frame is enqueued within 8 cycles of its last beat and starts within 40
// cycles of its choice: 6 packets chosen ahead and one in progress at 3.58
// cycles each, 10 cycles from a choice to its first beat, and room for reads.
localparam int unsigned REFILL_LATENCY = 48;

longint unsigned refill_arrival[int unsigned];
bit              refill_in_open[MAX_PORTS];
logic     [31:0] refill_in_key [MAX_PORTS];

// Last beat of every refill frame at its ingress
always @(posedge clk) begin
  if (rst_n) begin
    for (int p = 0; p < P; p++) begin
      if (s_axis_tvalid[p] && s_axis_tready[p]) begin
        if (!refill_in_open[p]) refill_in_key[p] = s_axis_tdata[p][31:0];
        refill_in_open[p] = !s_axis_tlast[p];
        if (s_axis_tlast[p] && tracked.exists(refill_in_key[p]) &&
            tracked[refill_in_key[p]].stream == REFILL_STREAM) begin
          refill_arrival[tracked[refill_in_key[p]].id] = tb_cycle;
        end
      end
    end
  end else begin
    for (int p = 0; p < MAX_PORTS; p++) refill_in_open[p] = 1'b0;
  end
end

// Ingress k of a group sends classes 2k and 2k+1
task automatic refill_bursts(int unsigned src, int unsigned dst);
  real busy;
  for (int b = 0; b < REFILL_BURSTS; b++) begin
    int unsigned tc;
    int unsigned count;
    int unsigned idle;
    tc    = 2 * (src % 4) + $urandom % 2;
    count = 1 + $urandom % 6;
    busy  = real'(count) * real'(wire_milli(64)) / real'(RATE_100G_MILLI);
    idle  = int'(busy * (400.0 / real'(REFILL_LOAD_PCT) - 1.0) * (0.5 + real'($urandom % 1000) / 1000.0));
    for (int n = 0; n < count; n++) begin
      frame_t frame;
      frame = make_frame(src, dst, 64, tc, $urandom % PGS);
      if (n == 0) frame.gap = idle;
      track(frame, REFILL_STREAM);
      send(frame);
    end
  end
endtask

typedef struct {
  int unsigned     id;
  int unsigned     tc;
  longint unsigned arrival;
  longint unsigned start;
} refill_frame_t;

// Checks one port against the scheduling rules of the specification, and
// returns the largest lag of a start behind the ideal output-queued switch
function automatic longint refill_check(int unsigned port, logic [CLASSES-1:0] strict,
                                        int unsigned quantum[CLASSES], ref string problem);
  refill_frame_t   by_class [CLASSES][$];
  refill_frame_t   starts   [$];
  longint unsigned arrivals [$];
  int unsigned     next     [CLASSES];
  int unsigned     overtaken[CLASSES][CLASSES];
  real             ideal_free;
  real             frame_cycles;
  longint          worst;

  // Frames of the port in the order they started, and per class
  foreach (egress_log[port][k]) begin
    egress_rec_t   rec;
    refill_frame_t frame;
    rec = egress_log[port][k];
    if (rec.tc < 0 || !refill_arrival.exists(rec.id)) continue;
    frame = '{rec.id, rec.tc, refill_arrival[rec.id], rec.start};
    starts.push_back(frame);
    by_class[rec.tc].push_back(frame);
    arrivals.push_back(frame.arrival);
  end
  arrivals.sort();

  // The k-th start against the k-th start of the ideal switch, which starts
  // a frame at its last beat or when the wire is free. With frames of one
  // length every work-conserving order gives the same starts.
  frame_cycles = real'(wire_milli(64)) / real'(RATE_100G_MILLI);
  ideal_free   = 0.0;
  worst        = 0;
  foreach (arrivals[k]) begin
    real    ideal;
    longint lag;
    ideal      = (real'(arrivals[k]) > ideal_free) ? real'(arrivals[k]) : ideal_free;
    ideal_free = ideal + frame_cycles;
    lag        = longint'(starts[k].start) - longint'(ideal);
    if (lag > worst) worst = lag;
    if (lag > REFILL_LATENCY && problem == "") begin
      problem = $sformatf(
          "port %0d started its frame %0d at cycle %0d, %0d cycles after the ideal switch",
          port, k, starts[k].start, lag);
    end
  end

  // Start order: a frame waiting past the latency in a strict class is never
  // passed by a lower class, and one in a round-robin class sees at most two
  // visits of every other round-robin class
  for (int c = 0; c < CLASSES; c++) begin
    next[c] = 0;
    for (int d = 0; d < CLASSES; d++) overtaken[c][d] = 0;
  end
  foreach (starts[k]) begin
    int unsigned tc;
    tc = starts[k].tc;
    for (int h = 0; h < CLASSES; h++) begin
      refill_frame_t waiting;
      if (h == int'(tc) || next[h] >= by_class[h].size()) continue;
      waiting = by_class[h][next[h]];
      if (waiting.arrival + REFILL_LATENCY > starts[k].start) continue;
      if (strict[h] && (!strict[tc] || h > int'(tc))) begin
        if (problem == "") begin
          problem = $sformatf(
              "port %0d started class %0d at cycle %0d while strict class %0d had a frame waiting since cycle %0d",
              port, tc, starts[k].start, h, waiting.arrival);
        end
      end else if (!strict[h] && !strict[tc]) begin
        overtaken[h][tc]++;
        if (overtaken[h][tc] > 2 * quantum[tc] / 64 && problem == "") begin
          problem = $sformatf(
              "port %0d started %0d class %0d frames at cycles up to %0d while class %0d had a frame waiting since cycle %0d",
              port, overtaken[h][tc], tc, starts[k].start, h, waiting.arrival);
        end
      end
    end
    next[tc]++;
    for (int d = 0; d < CLASSES; d++) overtaken[tc][d] = 0;
  end
  return worst;
endfunction

task automatic test_class_refill();
  logic   [CLASSES-1:0] strict;
  int unsigned          quantum[CLASSES];
  longint               worst;
  string                problem;
  sched_setup();
  feeds_running = 1'b0;
  refill_arrival.delete();
  strict = 8'hc0;
  for (int c = 0; c < CLASSES; c++) begin
    quantum[c] = 128 * (1 + c % 3);
    if (strict[c]) set_strict(c, 1'b1);
    else set_quantum(c, quantum[c]);
  end
  commit();

  for (int e = 0; e < sched_ports(); e++) begin
    for (int k = 0; k < 4; k++) refill_bursts(4 * e + k, e);
  end
  wait_sources(400000);
  drain();

  worst   = 0;
  problem = "";
  for (int e = 0; e < sched_ports(); e++) begin
    longint      lag;
    int unsigned sent;
    int unsigned offered;
    sent    = 0;
    offered = 0;
    foreach (egress_log[e][k]) if (refill_arrival.exists(egress_log[e][k].id)) sent++;
    foreach (tracked[key]) begin
      if (tracked[key].stream == REFILL_STREAM && tracked[key].dest[e]) offered++;
    end
    if (sent != offered) fail($sformatf("port %0d sent %0d of %0d refill frames", e, sent, offered));
    lag = refill_check(e, strict, quantum, problem);
    $display("INFO class_refill: port %0d sent %0d frames, largest lag behind the ideal switch %0d cycles",
             e, sent, lag);
    if (lag > worst) worst = lag;
  end
  $display("RESULT class_refill %0d target %0d", worst, REFILL_LATENCY);
  if (problem != "") fail(problem);
  finish_pass();
endtask

// =============================================================================
// Round robin with queues that run empty
// =============================================================================

// Two round-robin classes of each measured port arrive in bursts and run
// empty between them, and two are kept backlogged by feeds. A refill class
// offered less than its quantum share of the port is served all it is offered,
// and the backlogged classes split the rest as the reference model does.
localparam int unsigned DWRR_REFILL_STREAM = 201;

// The window carries about 330 KB, so one frame of 1,518 bytes per class is
// below 0.5% of it
localparam int unsigned DWRR_REFILL_WINDOW = 14000;

// No burst arrives for this long before either end of the window, so a refill
// queue is empty at both ends. It covers a backlog of one burst plus the
// arrivals of one round at the class's quantum share, with room to spare.
localparam int unsigned DWRR_REFILL_LULL = 2000;
localparam int unsigned DWRR_REFILL_TAIL = 1500;

typedef struct {
  int unsigned tc;
  int unsigned quantum;
  int unsigned load_pct;
} dwrr_refill_class_t;

// Half the frames of a burst are short, so heads are fetched while the class
// is in its visit
function automatic int unsigned dwrr_refill_length();
  if ($urandom % 2) return 64 + $urandom % 128;
  return 192 + $urandom % 1327;
endfunction

// Bursts of 1 to 6 frames at line rate, each burst after an idle time that
// keeps its class at its load. No burst is started that would end after stop.
task automatic dwrr_refill_bursts(dwrr_refill_class_t refill[2], longint unsigned stop);
  bit done[MAX_PORTS];
  for (int p = 0; p < MAX_PORTS; p++) done[p] = 1'b0;
  forever begin
    bit running;
    @(posedge clk);
    running = 1'b0;
    for (int e = 0; e < sched_ports(); e++) begin
      for (int r = 0; r < 2; r++) begin
        int unsigned src;
        int unsigned lengths[$];
        real         busy;
        int unsigned idle;
        src = 4 * e + r;
        if (done[src]) continue;
        running = 1'b1;
        if (src_queue[src].size() != 0 || src_active[src]) continue;

        lengths.delete();
        busy = 0.0;
        repeat (1 + $urandom % 6) begin
          lengths.push_back(dwrr_refill_length());
          busy += real'(wire_milli(lengths[$])) / real'(RATE_100G_MILLI);
        end
        idle = int'(busy * (100.0 / real'(refill[r].load_pct) - 1.0));
        if (tb_cycle + idle + int'(busy) + 8 > stop) begin
          done[src] = 1'b1;
          continue;
        end

        foreach (lengths[n]) begin
          frame_t frame;
          frame = make_frame(src, e, lengths[n], refill[r].tc, $urandom % PGS);
          if (n == 0) frame.gap = idle;
          track(frame, DWRR_REFILL_STREAM);
          send(frame);
        end
      end
    end
    if (!running) break;
  end
endtask

// Bytes of the refill frames of a class to a port, by first beat at ingress
function automatic longint unsigned dwrr_refill_offered(int unsigned port, int unsigned tc,
                                                        longint unsigned from, longint unsigned to);
  longint unsigned bytes;
  bytes = 0;
  foreach (tracked[key]) begin
    tracked_t entry;
    entry = tracked[key];
    if (entry.stream != DWRR_REFILL_STREAM || entry.tc != tc || !entry.dest[port]) continue;
    if (entry.first_cycle < from || entry.first_cycle >= to) continue;
    bytes += entry.len;
  end
  return bytes;
endfunction

// Shares of one port over the bytes of its four round-robin classes. A refill
// class must send what it was offered in the window, and the backlogged
// classes the split of their bytes that the reference model gives. Returns
// the largest deviation in share.
function automatic real dwrr_refill_check(
    int unsigned port, dwrr_refill_class_t refill[2], logic [CLASSES-1:0] backlogged,
    int unsigned quantum[CLASSES], longint unsigned from, longint unsigned to, ref string problem);
  longint unsigned               bytes   [CLASSES];
  real                           expected[CLASSES];
  longint unsigned               total;
  longint unsigned               rest;
  longint unsigned               latency;
  real                           worst;
  logic            [CLASSES-1:0] members;
  class_bytes(port, from, to, bytes);
  members = backlogged;
  for (int r = 0; r < 2; r++) members[refill[r].tc] = 1'b1;
  total = 0;
  rest  = 0;
  for (int c = 0; c < CLASSES; c++) begin
    if (members[c]) total += bytes[c];
    if (backlogged[c]) rest += bytes[c];
  end
  if (total == 0) fail($sformatf("dwrr_refill port %0d: no round-robin bytes in the window", port));

  // Expected bytes: offered for a refill class, the model's split otherwise
  for (int c = 0; c < CLASSES; c++) expected[c] = 0.0;
  for (int r = 0; r < 2; r++) begin
    expected[refill[r].tc] = real'(dwrr_refill_offered(port, refill[r].tc, from, to));
  end
  dwrr_clear();
  foreach (egress_log[port][k]) begin
    egress_rec_t rec;
    rec = egress_log[port][k];
    if (rec.tc < 0 || rec.start < from || !backlogged[rec.tc]) continue;
    dwrr_queue[rec.tc].push_back(rec.bytes);
  end
  dwrr_serve(backlogged, quantum, rest);
  if (dwrr_ran_dry && problem == "") begin
    problem =
        $sformatf("dwrr_refill port %0d: a backlogged class ran out of frames in the model", port);
  end
  for (int c = 0; c < CLASSES; c++) begin
    if (backlogged[c]) expected[c] = real'(dwrr_served[c]);
  end

  // Longest time a refill frame took from its first beat in to its first
  // beat out, against the lull before each end of the window
  latency = 0;
  foreach (egress_log[port][k]) begin
    egress_rec_t rec;
    tracked_t    entry;
    rec = egress_log[port][k];
    if (rec.tc < 0 || !tracked.exists(key_of(rec.id))) continue;
    entry = tracked[key_of(rec.id)];
    if (entry.stream != DWRR_REFILL_STREAM) continue;
    if (rec.start - entry.first_cycle > latency) latency = rec.start - entry.first_cycle;
  end
  $display(
      "INFO dwrr_refill port %0d: refill frames left at most %0d cycles after their first beat",
      port, latency);

  worst = 0.0;
  for (int c = 0; c < CLASSES; c++) begin
    real share;
    real model;
    if (!members[c]) continue;
    share = real'(bytes[c]) / real'(total);
    model = expected[c] / real'(total);
    $display(
        "INFO dwrr_refill port %0d: class %0d quantum %0d %s, %0d bytes, share %.3f%%, expected %.3f%%, %0d cycles with no frame waiting",
        port, c, quantum[c], backlogged[c] ? "backlogged" : "refilled", bytes[c], 100.0 * share,
        100.0 * model, feed_empty_cycles[port][c]);
    if (abs_real(share - model) > worst) worst = abs_real(share - model);
    if (abs_real(share - model) > SHARE_TOLERANCE && problem == "") begin
      problem = $sformatf(
          "dwrr_refill port %0d: class %0d took %.3f%% of the round-robin bytes, %.3f%% expected",
          port,
          c,
          100.0 * share,
          100.0 * model
      );
    end
  end
  return worst;
endfunction

// Refill classes 6 and 2 with quanta of 4,096 and 2,048 bytes are offered 40%
// and 18% of the line, below their quantum shares of 53% and 27%. Classes 4
// and 1 with quanta of 1,024 and 512 bytes are backlogged.
task automatic test_dwrr_refill();
  dwrr_refill_class_t               refill     [      2];
  int unsigned                      quantum    [CLASSES];
  logic               [CLASSES-1:0] backlogged;
  longint unsigned                  from;
  longint unsigned                  to;
  real                              worst;
  string                            problem;
  sched_setup();
  refill     = '{'{6, 4096, 40}, '{2, 2048, 18}};
  backlogged = '0;
  for (int c = 0; c < CLASSES; c++) quantum[c] = 2048;
  quantum[4]    = 1024;
  quantum[1]    = 512;
  backlogged[4] = 1'b1;
  backlogged[1] = 1'b1;
  for (int r = 0; r < 2; r++) quantum[refill[r].tc] = refill[r].quantum;
  for (int c = 0; c < CLASSES; c++) set_quantum(c, quantum[c]);
  commit();

  for (int e = 0; e < sched_ports(); e++) begin
    void'(add_feed(4 * e + 2, e, 4, LENGTH_STANDARD, 20, 160));
    void'(add_feed(4 * e + 3, e, 1, LENGTH_STANDARD, 20, 160));
  end

  // Warm-up and window, each ending with a lull of the refill classes
  from = tb_cycle + 2 * DWRR_REFILL_LULL;
  to   = from + DWRR_REFILL_WINDOW;
  dwrr_refill_bursts(refill, from - DWRR_REFILL_LULL);
  while (tb_cycle < from) @(posedge clk);
  feed_counts_clear();
  feed_counting = 1'b1;
  dwrr_refill_bursts(refill, to - DWRR_REFILL_LULL);
  while (tb_cycle < to) @(posedge clk);
  feed_counting = 1'b0;
  cycles(DWRR_REFILL_TAIL);
  feeds_stop();
  wait_feeds_empty();
  wait_sources();
  drain();

  worst   = 0.0;
  problem = "";
  for (int e = 0; e < sched_ports(); e++) begin
    real deviation;
    real line;
    deviation = dwrr_refill_check(e, refill, backlogged, quantum, from, to, problem);
    if (deviation > worst) worst = deviation;
    line = wire_fraction(e, from, to);
    $display("INFO dwrr_refill: port %0d at %.3f%% of its line rate", e, 100.0 * line);
    if (line < LINE_RATE_TARGET && problem == "") begin
      problem = $sformatf("port %0d ran at %.3f%% of its line rate with two classes backlogged", e,
                          100.0 * line);
    end
  end
  $display("RESULT dwrr_refill %.3f target %.3f", 100.0 * worst, 100.0 * SHARE_TOLERANCE);
  if (problem != "") fail(problem);
  finish_pass();
endtask

// =============================================================================
// Deficit kept while a head is fetched
// =============================================================================

// Class 1 of each measured port has a quantum far above the other members and
// is paced at 80% of the line with frames of 32 to 47 bytes. Its frames arrive
// at most 4 cycles apart, less than the 5 cycles a placed packet takes to be
// shown, so its queue never runs empty. Each visit first sends what arrived
// during the other visits and then sends every frame as it is shown, so most
// dequeues leave the next head still being fetched while much of the quantum
// is unspent. Classes 4 and 6 are kept backlogged by deep feeds.
localparam int unsigned FETCH_CLASS = 1;
localparam int unsigned FETCH_RATE_PCT = 80;
localparam int unsigned FETCH_WINDOW = 40000;
localparam int unsigned FETCH_TAIL = 10000;

// A visit of class 1 starts within one round, about 1,000 cycles
localparam int unsigned FETCH_ROUND_SLACK = 2000;
localparam int unsigned FETCH_PROMPT = 40;

// First frame start of a class 1 visit at or after a cycle
function automatic longint unsigned fetch_visit_start(int unsigned port, longint unsigned after);
  int previous;
  previous = -1;
  foreach (egress_log[port][k]) begin
    egress_rec_t rec;
    rec = egress_log[port][k];
    if (rec.start >= after && rec.tc == int'(FETCH_CLASS) && previous >= 0 &&
        previous != int'(FETCH_CLASS)) begin
      return rec.start;
    end
    previous = rec.tc;
  end
  fail($sformatf(
       "dwrr_fetch port %0d: no visit of class %0d after cycle %0d", port, FETCH_CLASS, after));
  return 0;
endfunction

// Class 1 visits in the window and frames that left soon after arriving
function automatic void fetch_visits(int unsigned port, longint unsigned from, longint unsigned to,
                                     output int unsigned visits, output int unsigned frames,
                                     output int unsigned prompt_frames);
  int previous;
  previous      = -1;
  visits        = 0;
  frames        = 0;
  prompt_frames = 0;
  foreach (egress_log[port][k]) begin
    egress_rec_t rec;
    rec = egress_log[port][k];
    if (rec.start < from || rec.start >= to) continue;
    if (rec.tc == int'(FETCH_CLASS)) begin
      if (previous != int'(FETCH_CLASS)) visits++;
      frames++;
      if (rec.start - tracked[key_of(rec.id)].first_cycle <= FETCH_PROMPT) prompt_frames++;
    end
    previous = rec.tc;
  end
endfunction

// The window opens at a class 1 visit, where the reference model also starts
task automatic test_dwrr_fetch();
  int unsigned                   quantum [CLASSES];
  logic            [CLASSES-1:0] members;
  longint unsigned               nominal;
  real                           worst;
  sched_setup();
  for (int c = 0; c < CLASSES; c++) quantum[c] = 2048;
  quantum[FETCH_CLASS] = 8192;
  quantum[4]           = 256;
  quantum[6]           = 512;
  members              = '0;
  members[FETCH_CLASS] = 1'b1;
  members[4]           = 1'b1;
  members[6]           = 1'b1;
  for (int c = 0; c < CLASSES; c++) set_quantum(c, quantum[c]);
  commit();

  for (int e = 0; e < sched_ports(); e++) begin
    void'(add_feed(
        4 * e, e, FETCH_CLASS, LENGTH_FETCH, 64, 64, FETCH_RATE_PCT * RATE_100G_MILLI / 100
    ));
    void'(add_feed(4 * e + 1, e, 4, LENGTH_SHORT, 24, 24));
    void'(add_feed(4 * e + 2, e, 6, LENGTH_SHORT, 24, 24));
  end
  nominal = tb_cycle + SCHED_WARMUP;
  feed_window(SCHED_WARMUP, FETCH_WINDOW + FETCH_ROUND_SLACK);
  cycles(FETCH_TAIL);
  feeds_stop();
  wait_feeds_empty();

  worst = 0.0;
  for (int e = 0; e < sched_ports(); e++) begin
    longint unsigned from;
    real             deviation;
    int unsigned     visits;
    int unsigned     frames;
    int unsigned     prompt_frames;
    from = fetch_visit_start(e, nominal);
    fetch_visits(e, from, from + FETCH_WINDOW, visits, frames, prompt_frames);
    $display(
        "INFO dwrr_fetch port %0d: window from cycle %0d, %0d visits of class %0d, %.1f frames each, %0d of %0d frames left within %0d cycles of arriving, port at %.3f%% of its line rate",
        e, from, visits, FETCH_CLASS, real'(frames) / real'(visits), prompt_frames, frames,
        FETCH_PROMPT, 100.0 * wire_fraction(e, from, from + FETCH_WINDOW));
    deviation = check_dwrr_shares($sformatf("dwrr_fetch port %0d", e), e, members, quantum, from,
                                  from + FETCH_WINDOW);
    if (deviation > worst) worst = deviation;
  end
  $display("RESULT dwrr_fetch %.3f target %.3f", 100.0 * worst, 100.0 * SHARE_TOLERANCE);
  finish_pass();
endtask
