// =============================================================================
// dtm_tb_tests_qos.svh : flow control, shaping, register and ECC tests
// =============================================================================

// =============================================================================
// Register map additions
// =============================================================================

localparam logic [15:0] MAP_ECC_LOG_STATUS   = 16'h0020;
localparam logic [15:0] MAP_ECC_LOG_ENTRY    = 16'h0024;
localparam logic [15:0] MAP_ECC_LOG_POP      = 16'h0028;
localparam logic [15:0] MAP_SHARED_WATERMARK = 16'h0030;

localparam int unsigned MAP_Q_DROP_QUEUE    = 'h2C;
localparam int unsigned MAP_Q_DROP_DESC     = 'h30;
localparam int unsigned MAP_Q_DROP_WRED     = 'h34;
localparam int unsigned MAP_Q_DROP_LOSSLESS = 'h38;

localparam int unsigned MAP_PG_XOFF = 'h8;

localparam int unsigned MAP_MAX_RATE  = 'h0;
localparam int unsigned MAP_MAX_BURST = 'h4;
localparam int unsigned MAP_MIN_RATE  = 'h8;
localparam int unsigned MAP_MIN_BURST = 'hC;

localparam int unsigned INT_SBE          = 0;
localparam int unsigned INT_DBE          = 1;
localparam int unsigned INT_LOSSLESS     = 2;
localparam int unsigned INT_LOG_OVERFLOW = 4;

function automatic logic [15:0] map_class_shaper(int unsigned p, int unsigned c,
                                                 int unsigned offset);
  return 16'(32'hC000 + 32'h100 * p + 32'h10 * c + offset);
endfunction

function automatic logic [15:0] map_port_shaper(int unsigned p, int unsigned offset);
  return 16'(32'hC080 + 32'h100 * p + offset);
endfunction

task automatic cfg_write(logic [15:0] addr, logic [31:0] value);
  u_axil.write_ok(addr, value);
endtask

task automatic set_pg_xoff(int unsigned g, int unsigned cells);
  cfg_write(reg_pg(g, MAP_PG_XOFF), cells);
  sb.shadow.pg_xoff[g] = cells;
endtask

task automatic set_xon_hyst(int unsigned cells);
  cfg_write(REG_XON_HYST, cells);
  sb.shadow.xon_hyst = cells;
endtask

function automatic int unsigned rate_code(real bytes_per_cycle);
  return int'(bytes_per_cycle * 1048576.0 + 0.5);
endfunction

// Frame bytes per cycle at a port speed, preamble and gap excluded
function automatic real payload_rate(int unsigned speed, int unsigned len);
  return real'(SPEED_MILLI[speed]) / 1000.0 * real'(len) / real'(len + WIRE_OVERHEAD);
endfunction

// =============================================================================
// Frame tracking at the pins
// =============================================================================

// Frames built here are known by the first word of their payload, which the
// payload hash makes unique per frame number.
typedef struct {
  int unsigned     id;
  int unsigned     src;
  int unsigned     tc;
  int unsigned     pg;
  int unsigned     len;
  int unsigned     stream;
  logic [15:0]     dest;
  longint unsigned first_cycle;
} tracked_t;

typedef struct {
  int              src;
  int              tc;
  int unsigned     id;
  int unsigned     bytes;
  bit              ecn;
  bit              err;
  longint unsigned start;
} egress_rec_t;

tracked_t        tracked[logic [31:0]];
egress_rec_t     egress_log[MAX_PORTS][$];
bit              egress_logging = 1'b0;
bit              ingress_open[MAX_PORTS];
bit              egress_open[MAX_PORTS];
logic     [31:0] egress_key[MAX_PORTS];
longint unsigned egress_start[MAX_PORTS];
bit              egress_ecn[MAX_PORTS];
int unsigned     egress_beat[MAX_PORTS];
int unsigned     egress_bytes[MAX_PORTS];
longint unsigned delivered_pc[MAX_PORTS][CLASSES];
longint unsigned flagged_pc[MAX_PORTS][CLASSES];
longint unsigned marked_pc[MAX_PORTS][CLASSES];
longint unsigned sent_to[MAX_PORTS][CLASSES];

function automatic logic [31:0] key_of(int unsigned id);
  return mix32(id * 32'h9e3779b1);
endfunction

function automatic void clear_tracking();
  tracked.delete();
  for (int p = 0; p < MAX_PORTS; p++) begin
    egress_log[p].delete();
    for (int c = 0; c < CLASSES; c++) begin
      delivered_pc[p][c] = 0;
      flagged_pc[p][c]   = 0;
      marked_pc[p][c]    = 0;
      sent_to[p][c]      = 0;
    end
  end
endfunction

function automatic void track(frame_t frame, int unsigned stream);
  tracked_t entry;
  entry.id          = frame.id;
  entry.src         = frame.src;
  entry.tc          = frame.tc;
  entry.pg          = frame.pg;
  entry.len         = frame.len;
  entry.stream      = stream;
  entry.dest        = 16'(frame.dest);
  entry.first_cycle = 0;
  tracked[key_of(frame.id)] = entry;
  for (int p = 0; p < P; p++) begin
    if (entry.dest[p]) sent_to[p][frame.tc]++;
  end
endfunction

// Ingress first beats
always @(posedge clk) begin
  if (rst_n) begin
    for (int p = 0; p < P; p++) begin
      if (s_axis_tvalid[p] && s_axis_tready[p]) begin
        if (!ingress_open[p]) begin
          logic [31:0] key;
          key = s_axis_tdata[p][31:0];
          if (tracked.exists(key)) begin
            tracked[key].first_cycle = tb_cycle;
            admission_event(tracked[key]);
          end
        end
        ingress_open[p] = !s_axis_tlast[p];
      end
    end
  end else begin
    for (int p = 0; p < MAX_PORTS; p++) ingress_open[p] = 1'b0;
  end
end

// Egress beats: ECN on every beat, error flag on the last, cells read
always @(posedge clk) begin
  if (rst_n) begin
    for (int p = 0; p < P; p++) begin
      if (m_axis_tvalid[p] && m_axis_tready[p]) begin
        if (!egress_open[p]) begin
          egress_open[p]  = 1'b1;
          egress_key[p]   = m_axis_tdata[p][31:0];
          egress_start[p] = tb_cycle;
          egress_ecn[p]   = m_axis_tuser[p].ecn;
          egress_beat[p]  = 0;
          egress_bytes[p] = 0;
        end
        if (m_axis_tuser[p].ecn !== egress_ecn[p]) begin
          fail($sformatf("egress %0d: ECN mark not constant over a frame", p));
        end
        if (egress_beat[p] % (CELL_BYTES / BEAT_BYTES) == 0 && tracked.exists(egress_key[p])) begin
          cell_read_event(tracked[egress_key[p]]);
        end
        egress_beat[p]++;
        egress_bytes[p] += $countones(m_axis_tkeep[p]);
        if (m_axis_tlast[p]) begin
          egress_rec_t rec;
          rec.src   = -1;
          rec.tc    = -1;
          rec.id    = 0;
          rec.bytes = egress_bytes[p];
          rec.ecn   = egress_ecn[p];
          rec.err   = m_axis_tuser[p].err;
          rec.start = egress_start[p];
          if (tracked.exists(egress_key[p])) begin
            tracked_t entry;
            entry   = tracked[egress_key[p]];
            rec.src = int'(entry.src);
            rec.tc  = int'(entry.tc);
            rec.id  = entry.id;
            if (rec.err) flagged_pc[p][entry.tc]++;
            else delivered_pc[p][entry.tc]++;
            if (rec.ecn) marked_pc[p][entry.tc]++;
            frame_done_event(entry, p);
          end
          if (egress_logging) egress_log[p].push_back(rec);
          egress_open[p] = 1'b0;
        end
      end
    end
  end else begin
    for (int p = 0; p < MAX_PORTS; p++) egress_open[p] = 1'b0;
  end
end

// Head word of the frame presented on each egress port for the scoreboard. It
// is taken at the falling edge, so it is in place when the MAC sink reports
// the last beat at the next rising edge, also for a frame of one beat.
bit egress_head_open[MAX_PORTS];

always @(negedge clk) begin
  for (int p = 0; p < P; p++) begin
    if (!rst_n) begin
      egress_head_open[p] = 1'b0;
    end else if (m_axis_tvalid[p]) begin
      if (!egress_head_open[p]) egress_head_word[p] = m_axis_tdata[p][31:0];
      egress_head_open[p] = !(m_axis_tready[p] && m_axis_tlast[p]);
    end
  end
end

// =============================================================================
// Traffic streams and the upstream MAC
// =============================================================================

// Each ingress port has up to three streams. The upstream MAC honors
// xoff_tx[p][g] a fixed number of cycles after it changes, and only at frame
// boundaries, as an Ethernet MAC does for priority pause.
localparam int unsigned STREAMS = 3;

// Class feeds of the scheduling tests are tracked as streams from here on
localparam int unsigned FEED_STREAM = 100;

localparam int unsigned XOFF_RING = 4096;

typedef struct {
  bit          on;
  int unsigned tc;
  int unsigned len;
  logic [15:0] dests;
  int unsigned multi_pct;
  int unsigned window;
} stream_t;

stream_t            streams[MAX_PORTS][STREAMS];
int unsigned        stream_open[MAX_PORTS][STREAMS];
longint unsigned    stream_sent[MAX_PORTS][STREAMS];
int unsigned        stream_next[MAX_PORTS];
bit                 feeder_on = 1'b0;
bit                 honor_xoff = 1'b0;
int unsigned        pause_response = 1024;
logic [CLASSES-1:0] xoff_ring[MAX_PORTS][XOFF_RING];
longint unsigned    xoff_high_cycles[MAX_PORTS][CLASSES];

function automatic void clear_streams();
  for (int p = 0; p < MAX_PORTS; p++) begin
    stream_next[p] = 0;
    for (int s = 0; s < STREAMS; s++) begin
      streams[p][s]     = '{1'b0, 0, 64, 16'h0, 0, 0};
      stream_open[p][s] = 0;
      stream_sent[p][s] = 0;
    end
    for (int c = 0; c < CLASSES; c++) xoff_high_cycles[p][c] = 0;
  end
endfunction

function automatic void set_stream(int unsigned p, int unsigned s, int unsigned tc,
                                   int unsigned len, logic [15:0] dests,
                                   int unsigned multi_pct = 0, int unsigned window = 0);
  streams[p][s] = '{1'b1, tc, len, dests & 16'((32'd1 << P) - 1), multi_pct, window};
endfunction

function automatic void streams_off();
  for (int p = 0; p < MAX_PORTS; p++) begin
    for (int s = 0; s < STREAMS; s++) streams[p][s].on = 1'b0;
  end
endfunction

function automatic bit upstream_paused(int unsigned p, int unsigned g);
  if (!honor_xoff || tb_cycle < pause_response) return 1'b0;
  return xoff_ring[p][(tb_cycle-pause_response)%XOFF_RING][g];
endfunction

function automatic frame_t stream_frame(int unsigned p, int unsigned s);
  frame_t      frame;
  stream_t     st;
  int unsigned picks[$];
  st = streams[p][s];
  for (int e = 0; e < P; e++) begin
    if (st.dests[e]) picks.push_back(e);
  end
  frame = make_frame(p, picks[$urandom%picks.size()], st.len, st.tc, st.tc);
  if (picks.size() > 1 && ($urandom % 100) < st.multi_pct) frame.dest = DEST_W'(st.dests);
  return frame;
endfunction

always @(posedge clk) begin
  for (int p = 0; p < P; p++) begin
    xoff_ring[p][tb_cycle%XOFF_RING] = rst_n ? xoff_tx[p] : '0;
    for (int c = 0; c < CLASSES; c++) begin
      if (rst_n && xoff_tx[p][c]) xoff_high_cycles[p][c]++;
    end
  end
end

// A frame is handed to the source only when it is idle, so the pause is seen
// at the next frame boundary.
always @(negedge clk) begin
  if (feeder_on && rst_n) begin
    for (int p = 0; p < P; p++) begin
      if (src_queue[p].size() != 0 || src_active[p]) continue;
      for (int k = 0; k < STREAMS; k++) begin
        int unsigned s;
        stream_t     st;
        frame_t      frame;
        s  = (stream_next[p] + k) % STREAMS;
        st = streams[p][s];
        if (!st.on || st.dests == '0) continue;
        if (st.window != 0 && stream_open[p][s] >= st.window) continue;
        if (upstream_paused(p, st.tc)) continue;
        frame = stream_frame(p, s);
        track(frame, s);
        send(frame);
        stream_open[p][s] += $countones(16'(frame.dest));
        stream_sent[p][s]++;
        stream_next[p] = (s + 1) % STREAMS;
        break;
      end
    end
  end
end

task automatic wait_idle(int unsigned limit = 400000);
  longint unsigned deadline;
  deadline = tb_cycle + limit;
  while (!sources_idle()) begin
    @(posedge clk);
    if (tb_cycle > deadline) fail("sources did not finish");
  end
endtask

// =============================================================================
// XOFF timing against the admitted cells
// =============================================================================

// The test keeps its own count of the cells admitted per ingress port and
// group (Section 6.1 rules) and returns them as the egress takes their beats.
// The block may have read up to EGRESS_AHEAD_CELLS cells per busy egress port
// before their beats appear, so a crossing is only claimed with that margin.

bit              xoff_watch = 1'b0;
int              watch_min     [MAX_PORTS][PGS];
int              watch_shared  [MAX_PORTS][PGS];
int              watch_headroom[MAX_PORTS][PGS];
int              watch_total;
int unsigned     watch_size;
int unsigned     watch_pg_min  [PGS];
int unsigned     watch_pg_dt   [PGS];
int unsigned     watch_xoff    [PGS];
bit              watch_lossless[PGS];
int unsigned     watch_margin;
longint unsigned xoff_due      [MAX_PORTS][PGS];
int unsigned     xoff_events;
longint unsigned xoff_worst;
int unsigned     watch_headroom_frames;

function automatic void watch_reset();
  for (int i = 0; i < MAX_PORTS; i++) begin
    for (int g = 0; g < PGS; g++) begin
      watch_min[i][g]      = 0;
      watch_shared[i][g]   = 0;
      watch_headroom[i][g] = 0;
      xoff_due[i][g]       = 0;
    end
  end
  watch_total           = 0;
  xoff_events           = 0;
  xoff_worst            = 0;
  watch_headroom_frames = 0;
endfunction

function automatic void xoff_required(int unsigned i, int unsigned g, longint unsigned cycle);
  if (xoff_due[i][g] == 0) begin
    xoff_due[i][g] = cycle;
    xoff_events++;
  end
endfunction

function automatic void admission_event(tracked_t entry);
  int          n;
  int          free_cells;
  int unsigned i;
  int unsigned g;
  longint unsigned decision;
  if (!xoff_watch) return;
  i        = entry.src;
  g        = entry.pg;
  n        = int'(cells_of(entry.len));
  decision = tb_cycle + 7;
  free_cells = int'(watch_size) - watch_total;
  if (watch_min[i][g] + n <= int'(watch_pg_min[g])) begin
    watch_min[i][g] += n;
  end else if (watch_shared[i][g] + n <= (free_cells >>> watch_pg_dt[g])) begin
    watch_shared[i][g] += n;
    watch_total += n;
  end else if (!watch_lossless[g]) begin
    return;
  end else begin
    watch_headroom[i][g] += n;
    watch_headroom_frames++;
    if (watch_shared[i][g] - int'(watch_margin) + n >
        ((free_cells + int'(watch_margin)) >>> watch_pg_dt[g])) begin
      xoff_required(i, g, decision);
    end
  end

  // Crossings of the XOFF point, which falls for every group as free falls.
  // Cells in headroom hold XOFF just as shared use at the point does, so the
  // use above the minimum is compared. Shared use alone never passes the point
  // by the margin here, because the count itself stops at the point.
  for (int k = 0; k < P; k++) begin
    for (int h = 0; h < PGS; h++) begin
      int point;
      int above_min;
      if (!watch_lossless[h]) continue;
      point = (int'(watch_size) - watch_total + int'(watch_margin)) >>> watch_pg_dt[h];
      if (point > int'(watch_xoff[h])) point = int'(watch_xoff[h]);
      above_min = watch_shared[k][h] + watch_headroom[k][h];
      if (above_min - int'(watch_margin) >= point && above_min > 0) begin
        xoff_required(k, h, decision);
      end
    end
  end
endfunction

function automatic void cell_read_event(tracked_t entry);
  int unsigned i;
  int unsigned g;
  if (!xoff_watch) return;
  i = entry.src;
  g = entry.pg;
  if (watch_headroom[i][g] > 0) begin
    watch_headroom[i][g]--;
  end else if (watch_shared[i][g] > 0) begin
    watch_shared[i][g]--;
    watch_total--;
  end else if (watch_min[i][g] > 0) begin
    watch_min[i][g]--;
  end
endfunction

function automatic void frame_done_event(tracked_t entry, int unsigned port);
  if (entry.stream >= FEED_STREAM) feed_done(entry.stream - FEED_STREAM, entry.len);
  if (entry.stream < STREAMS && stream_open[entry.src][entry.stream] > 0) begin
    stream_open[entry.src][entry.stream]--;
  end
endfunction

always @(posedge clk) begin
  if (xoff_watch && rst_n) begin
    for (int i = 0; i < P; i++) begin
      for (int g = 0; g < PGS; g++) begin
        if (xoff_due[i][g] == 0) continue;
        if (xoff_tx[i][g]) begin
          longint unsigned delay;
          delay = (tb_cycle > xoff_due[i][g]) ? tb_cycle - xoff_due[i][g] : 0;
          if (delay > xoff_worst) xoff_worst = delay;
          xoff_due[i][g] = 0;
        end else if (tb_cycle > xoff_due[i][g] + 16) begin
          fail($sformatf(
               "xoff_tx[%0d][%0d] still low 16 cycles after the crossing decided at cycle %0d",
               i, g, xoff_due[i][g]));
        end
      end
    end
  end
end

// Model mirror of the watched configuration
function automatic void watch_config(int unsigned shared_size);
  watch_size = shared_size;
  for (int g = 0; g < PGS; g++) begin
    watch_pg_min[g]   = sb.act.pg_min[g];
    watch_pg_dt[g]    = sb.act.pg_dt[g];
    watch_lossless[g] = sb.act.lossless[g];
  end
endfunction

// =============================================================================
// Common checks
// =============================================================================

task automatic expect_counter(logic [15:0] addr, longint unsigned lo, longint unsigned hi,
                              string what);
  longint unsigned value;
  read_counter64(addr, value);
  if (value < lo || value > hi) begin
    if (lo == hi) fail($sformatf("%s read %0d, expected %0d", what, value, lo));
    fail($sformatf("%s read %0d, expected %0d to %0d", what, value, lo, hi));
  end
endtask

task automatic no_lossless_drops(int unsigned tc);
  for (int p = 0; p < P; p++) begin
    for (int g = 0; g < PGS; g++) begin
      expect_reg(reg_pg_port(REG_PG_LOSSLESS_DROP, p, g), 0, 0,
                 $sformatf("PG_LOSSLESS_DROP[%0d][%0d]", p, g));
    end
    for (int r = 0; r < 5; r++) begin
      expect_reg(reg_queue(CLASSES * p + tc, 'h28 + 4 * r), 0, 0,
                 $sformatf("Q_DROP register %0d of queue %0d", r, CLASSES * p + tc));
    end
  end
endtask

task automatic headroom_peak(int unsigned g, output int unsigned peak);
  logic [31:0] value;
  peak = 0;
  for (int p = 0; p < P; p++) begin
    read_reg(reg_pg_port(REG_PG_HR_WATERMARK, p, g), value);
    if (value > peak) peak = value;
  end
endtask

task automatic no_source_stalls(string where);
  for (int p = 0; p < P; p++) begin
    if (src_stall_cycles[p] != 0) begin
      fail($sformatf("%s: ingress %0d held off by s_axis_tready for %0d cycles", where, p,
                     src_stall_cycles[p]));
    end
  end
endtask

task automatic expect_irq(bit level, string what);
  cycles(8);
  if (irq !== level) fail($sformatf("irq is %b %s", irq, what));
endtask

// =============================================================================
// Lossless incast (DR-2, DR-3)
// =============================================================================

// Senders 1 to P-1 send one lossless class to port 0 while port 0 sends lossy
// traffic to port 1. The dynamic threshold lies below PG_XOFF, so frames go to
// headroom and the group enters XOFF in the same decision. SHARED_SIZE is
// also kept low enough that the senders meet the threshold while slice 0 still
// has half of its descriptors above DESC_RESERVE. Otherwise short frames raise
// XOFF through the reserve alone and never reach headroom.
task automatic test_pfc_incast(int unsigned len);
  localparam int unsigned TC = 3;
  localparam int unsigned PG_MIN = RESET_VALUES.pg_min;
  int unsigned     run_cycles;
  int unsigned     headroom;
  int unsigned     xoff_point;
  int unsigned     dt_shift;
  int unsigned     desc_room;
  int unsigned     fitted;
  int unsigned     shared_size;
  int unsigned     peak;
  longint unsigned other_start;
  longint unsigned other_bytes;
  real             other_rate;
  watchdog_limit = 3000000;

`ifdef DTM_TB_REDUCED
  // A jumbo sender must put two frames into headroom before the test can
  // claim a crossing against its margin, so its pause takes effect one frame
  // later. Two frames still fit the headroom of 200 cells.
  pause_response = (len > 1500) ? 600 : 256;
  headroom       = (len > 1500) ? 200 : 150;
  xoff_point     = 200;
  dt_shift       = 1;
  run_cycles     = 20000;
`else
  pause_response = 1024;
  headroom       = 420;
  xoff_point     = 1024;
  dt_shift       = 4;
  run_cycles     = (len > 1500) ? 60000 : 30000;
`endif
  set_pg(TC, PG_MIN, dt_shift);
  set_pg_xoff(TC, xoff_point);

  // The lossy stream of port 0 keeps the full build's minimum, so its frames
  // stay admitted while the incast holds the shared pool
  set_pg(0, FULL_RESET.pg_min, RESET_VALUES.pg_dt);
  shared_size = TOTAL_CELLS - (P - 1) * headroom - P * PG_MIN - 2 * MAX_CELLS;
  desc_room   = slice_descs(CFG) - sb.default_desc_reserve();
  fitted      = ((1 << dt_shift) + P - 1) *
                (cells_of(len) * desc_room / (2 * (P - 1)) - PG_MIN);
  if (fitted < shared_size) shared_size = fitted;
  set_shared_size(shared_size);
  set_pg_headroom(TC, headroom);
  set_class(TC, 1'b1, 1'b0, 1);
  commit();

  clear_tracking();
  clear_streams();
  watch_reset();
  watch_config(shared_size);
  watch_xoff[TC] = xoff_point;
  watch_margin   = EGRESS_AHEAD_CELLS + cells_of(len);
  xoff_watch     = 1'b1;
  honor_xoff     = 1'b1;
  egress_logging = 1'b1;

  for (int p = 1; p < P; p++) set_stream(p, 0, TC, len, 16'h0001);
  set_stream(0, 0, 0, 64, 16'h0002);
  feeder_on = 1'b1;
  cycles(run_cycles);
  streams_off();
  wait_idle();
  other_start = 5000;
  other_bytes = 0;
  foreach (egress_log[1][k]) begin
    if (egress_log[1][k].start >= other_start) other_bytes += egress_log[1][k].bytes;
  end
  other_rate = real'(other_bytes) / real'(tb_cycle - other_start) / payload_rate(0, 64);
  drain(400000);

  if (xoff_events == 0) fail("no XOFF threshold was crossed, so the incast tested nothing");
  no_lossless_drops(TC);
  for (int p = 1; p < P; p++) begin
    if (xoff_high_cycles[p][TC] == 0) fail($sformatf("xoff_tx[%0d][%0d] never rose", p, TC));
  end
  if (delivered_pc[1][0] != sent_to[1][0]) begin
    fail($sformatf("port 1 delivered %0d of %0d lossy frames from port 0", delivered_pc[1][0],
                   sent_to[1][0]));
  end
  if (other_rate < 0.99) fail($sformatf("port 1 ran at %.2f%% of its offered load", 100.0 *
                                        other_rate));
  headroom_peak(TC, peak);
  xoff_watch = 1'b0;
  $display("INFO %s: %0d XOFF crossings, %0d frames into headroom by the test count, port 1 at %.2f%%",
           test_name, xoff_events, watch_headroom_frames, 100.0 * other_rate);
  $display("RESULT %s.xoff_delay %0d target 16", test_name, xoff_worst);
  $display("RESULT %s.headroom_peak %0d target %0d", test_name, peak, headroom);
  if (peak > headroom) fail($sformatf("headroom peak %0d above PG_HEADROOM %0d", peak, headroom));
  finish_pass();
endtask

// =============================================================================
// Lossless incast into a paused slice (DR-5, DR-17)
// =============================================================================

// Both ports of slice 0 are paused for the lossless class. Every other port
// sends it unicast and bitmap multicast into the slice and also sends a lossy
// class to the ports outside the slice, which must go on untouched.
task automatic test_pfc_slice_incast();
  localparam int unsigned TC = 3;
  logic [15:0] others;
  int unsigned senders;
  watchdog_limit = 3000000;
`ifdef DTM_TB_REDUCED
  pause_response = 100;
`else
  pause_response = 1024;
`endif
  set_class(TC, 1'b1, 1'b0, 1);
  commit();
  request_pause(0, 8'(1 << TC));
  request_pause(1, 8'(1 << TC));
  cycles(10);

  clear_tracking();
  clear_streams();
  honor_xoff = 1'b1;
  others     = 16'((32'd1 << P) - 1) & ~16'h0003;
  senders    = P - 2;
  for (int p = 2; p < P; p++) begin
    set_stream(p, 0, TC, 64, 16'h0003, 50);
    set_stream(p, 1, 0, 64, others);
  end
  feeder_on = 1'b1;
  cycles(8000);
  streams_off();
  wait_idle();
  cycles(3000);

  // Paused slice still full: nothing of the lossy class may be missing
  no_source_stalls("paused slice");
  for (int p = 2; p < P; p++) begin
    if (delivered_pc[p][0] != sent_to[p][0]) begin
      fail($sformatf("port %0d delivered %0d of %0d lossy frames while slice 0 was paused", p,
                     delivered_pc[p][0], sent_to[p][0]));
    end
  end
  for (int p = 2; p < P; p++) begin
    if (xoff_high_cycles[p][TC] == 0) begin
      fail($sformatf("xoff_tx[%0d][%0d] never rose, although slice 0 took %0d senders", p, TC,
                     senders));
    end
  end
  no_lossless_drops(TC);

  request_pause(0, 8'h00);
  request_pause(1, 8'h00);
  drain(400000);
  no_lossless_drops(TC);
  $display("INFO %s: %0d senders, %0d lossless copies to port 0 and %0d to port 1", test_name,
           senders, delivered_pc[0][TC], delivered_pc[1][TC]);
  finish_pass();
endtask

// =============================================================================
// XOFF hysteresis with headroom in use (DR-14)
// =============================================================================

// One group holds 100 cells of shared use (ten 10-cell frames) in a paused
// queue, then takes a 72-cell frame into headroom. With SHARED_SIZE 260 and
// PG_DT 0 the frame fails the shared test (172 > 160), and the XOFF point is
// min(150, 160) = 150. Returns go to headroom first, so headroom is empty once
// 72 cells have left. Shared use is then 100, below the clear level of 130 for
// a hysteresis of 20 but not below 90 for a hysteresis of 60, where XOFF also
// waits for 11 more cells (frame 9).
task automatic pfc_hysteresis_round(int unsigned hysteresis, int unsigned clear_frame);
  localparam int unsigned SRC = 1;
  localparam int unsigned DST = 3;
  localparam int unsigned TC = 5;
  frame_t          frame;
  longint unsigned decision;
  longint unsigned started_cells;
  int unsigned     frames_done;
  int unsigned     peak;
  logic [31:0]     value;

  set_xon_hyst(hysteresis);
  commit();
  request_pause(DST, 8'(1 << TC));
  cycles(10);
  for (int k = 0; k < 10; k++) begin
    frame     = make_frame(SRC, DST, 1280, TC, TC);
    frame.gap = 40;
    track(frame, STREAMS);
    send(frame);
  end
  wait_idle();
  cycles(100);
  if (xoff_tx[SRC][TC]) fail("XOFF set with 100 cells of shared use and an XOFF point of 150");

  frame     = make_frame(SRC, DST, MAX_FRAME, TC, TC);
  frame.gap = 10;
  track(frame, STREAMS);
  send(frame);
  while (tracked[key_of(frame.id)].first_cycle == 0) @(posedge clk);
  decision = tracked[key_of(frame.id)].first_cycle + 7;
  while (!xoff_tx[SRC][TC]) begin
    @(posedge clk);
    if (tb_cycle > decision + 16) fail("XOFF not set within 16 cycles of a headroom admission");
  end
  wait_idle();

  // Held: headroom stays at 72 cells
  for (int k = 0; k < 2000; k++) begin
    @(posedge clk);
    if (!xoff_tx[SRC][TC]) fail("XOFF fell while the paused group held 72 cells of headroom");
  end
  read_reg(reg_pg_port(REG_PG_HR_WATERMARK, SRC, TC), value);
  if (value != 72) fail($sformatf("PG_HR_WATERMARK[%0d][%0d] read %0d, expected 72", SRC, TC,
                                  value));

  // Release: the frames leave in order, 10 cells each
  frames_done = egress_log[DST].size();
  request_pause(DST, 8'h00);
  forever begin
    int unsigned left;
    @(posedge clk);
    left = egress_log[DST].size() - frames_done;
    started_cells = 10 * (left + (egress_open[DST] ? 1 : 0));
    if (!xoff_tx[SRC][TC] && started_cells + EGRESS_AHEAD_CELLS < 72 + 10 * (clear_frame - 8)) begin
      fail($sformatf("XOFF fell with only %0d cells started at the egress (hysteresis %0d)",
                     started_cells, hysteresis));
    end
    if (left >= clear_frame) break;
  end
  for (int k = 0; k < 40 && xoff_tx[SRC][TC]; k++) @(posedge clk);
  if (xoff_tx[SRC][TC]) begin
    fail($sformatf("XOFF still set 40 cycles after frame %0d left (hysteresis %0d)", clear_frame,
                   hysteresis));
  end
  drain(100000);
  cfg_write(reg_pg_port(REG_PG_HR_WATERMARK, SRC, TC), 0);
  expect_reg(reg_pg_port(REG_PG_HR_WATERMARK, SRC, TC), 0, 0, "PG_HR_WATERMARK after clear");
endtask

task automatic test_pfc_hysteresis();
  localparam int unsigned TC = 5;
  watchdog_limit = 1000000;
  clear_tracking();
  egress_logging = 1'b1;
  set_shared_size(260);
  set_pg(TC, 0, 0);
  set_pg_xoff(TC, 150);
  set_pg_headroom(TC, 100);
  set_class(TC, 1'b1, 1'b0, 0);
  pfc_hysteresis_round(20, 8);
  pfc_hysteresis_round(60, 9);
  finish_pass();
endtask

// =============================================================================
// Lossless and lossy classes mixed, with mode changes under traffic
// =============================================================================

// Classes 5 and 3 lossless, class 1 lossy, all from every other port into
// port 0. Class 3 is switched to lossy and back, and the XOFF point is changed,
// with the streams of class 3 stopped around each commit so that every frame
// is decided under a known mode.
task automatic switch_class(int unsigned tc, bit lossless);
  longint unsigned effective;
  for (int p = 1; p < P; p++) streams[p][1].on = 1'b0;
  cycles(200);
  set_class(tc, lossless, 1'b0, 1);
  commit();
  effective = tb_cycle + 20;
  if (!lossless) begin
    while (tb_cycle <= effective) @(posedge clk);
    for (int p = 0; p < P; p++) begin
      if (xoff_tx[p][tc]) fail($sformatf("xoff_tx[%0d][%0d] still high after class %0d turned lossy",
                                         p, tc, tc));
    end
  end
  cycles(200);
  for (int p = 1; p < P; p++) streams[p][1].on = 1'b1;
endtask

task automatic test_pfc_mixed();
  watchdog_limit = 3000000;
`ifdef DTM_TB_REDUCED
  pause_response = 200;
  set_shared_size(200);
  for (int g = 0; g < PGS; g++) set_pg_headroom(g, 80);
`else
  pause_response = 1024;
  set_shared_size(TOTAL_CELLS - 2 * (P - 1) * 420 - 2 * 16 * P - 2 * MAX_CELLS);
`endif
  set_class(5, 1'b1, 1'b0, 1);
  set_class(3, 1'b1, 1'b0, 1);
  commit();

  clear_tracking();
  clear_streams();
  honor_xoff = 1'b1;
  for (int p = 1; p < P; p++) begin
    set_stream(p, 0, 5, 129, 16'h0001);
    set_stream(p, 1, 3, 64 + 64 * (p % 3), 16'h0001);
    set_stream(p, 2, 1, 64 + 200 * (p % 4), 16'h0001);
  end
  feeder_on = 1'b1;
  cycles(8000);
  switch_class(3, 1'b0);
  cycles(4000);
  switch_class(3, 1'b1);
  cycles(3000);
  set_pg_xoff(3, (P == 4) ? 60 : 300);
  set_pg_xoff(5, (P == 4) ? 40 : 200);
  commit();
  cycles(4000);
  streams_off();
  wait_idle();
  drain(600000);

  // Class 5 was lossless throughout, class 3 only while lossless
  for (int p = 0; p < P; p++) begin
    for (int r = 0; r < 5; r++) begin
      expect_reg(reg_queue(CLASSES * p + 5, 'h28 + 4 * r), 0, 0,
                 $sformatf("Q_DROP register %0d of lossless queue %0d", r, CLASSES * p + 5));
    end
    for (int g = 0; g < PGS; g++) begin
      expect_reg(reg_pg_port(REG_PG_LOSSLESS_DROP, p, g), 0, 0,
                 $sformatf("PG_LOSSLESS_DROP[%0d][%0d]", p, g));
    end
  end
  cycles(40);
  if (xoff_tx !== '0) fail("xoff_tx still set after every queue drained");
  $display("INFO %s: port 0 took %0d, %0d and %0d frames of classes 5, 3 and 1, of %0d, %0d, %0d sent",
           test_name, delivered_pc[0][5], delivered_pc[0][3], delivered_pc[0][1], sent_to[0][5],
           sent_to[0][3], sent_to[0][1]);
  if (delivered_pc[0][1] == sent_to[0][1]) begin
    fail("no lossy frame of the incast was dropped, so the test did not load the buffer");
  end
  finish_pass();
endtask

// =============================================================================
// Lossy incast beside a busy slice partner
// =============================================================================

task automatic test_lossy_incast_partner();
  logic [31:0] value;
  watchdog_limit = 2000000;
  clear_tracking();
  clear_streams();
  for (int p = 2; p < P; p++) set_stream(p, 0, 0, 64, 16'h0001);
  set_stream(0, 0, 2, 64, 16'h0002);
  feeder_on = 1'b1;
  cycles(20000);
  streams_off();
  wait_idle();
  drain(400000);
  if (delivered_pc[1][2] != sent_to[1][2]) begin
    fail($sformatf("slice partner port 1 delivered %0d of %0d frames", delivered_pc[1][2],
                   sent_to[1][2]));
  end
  for (int r = 0; r < 5; r++) begin
    expect_reg(reg_queue(CLASSES * 1 + 2, 'h28 + 4 * r), 0, 0,
               $sformatf("Q_DROP register %0d of partner queue", r));
  end
  no_source_stalls("lossy incast");
  read_reg(reg_queue(0, MAP_Q_DROP_DESC), value);
`ifndef DTM_TB_REDUCED
  // PORT_DESC_LIMIT (3,216) is reached before the queue threshold in the full build
  if (value == 0) fail("port 0 never reached its descriptor limit");
`endif
  $display("INFO %s: port 0 took %0d of %0d frames, %0d refused by a descriptor limit", test_name,
           delivered_pc[0][0], sent_to[0][0], value);
  finish_pass();
endtask

// =============================================================================
// WRED and ECN
// =============================================================================

// A paused queue holds a fixed depth, and errored 64-byte frames probe it.
// Every probe is discarded at its last beat whether admitted or not, so the
// depth and its average stay put and only the first-beat decision is counted.
localparam int unsigned WRED_SRC = 1;
localparam int unsigned WRED_DST = 2;
localparam int unsigned WRED_TC = 4;
localparam int unsigned WRED_PROBES = 4000;

task automatic wred_probe(int unsigned wred_min, int unsigned wred_max, int unsigned slope,
                          bit ecn, int unsigned depth, string label);
  int unsigned     q;
  longint unsigned drops_before;
  longint unsigned marks_before;
  logic     [31:0] value;
  int unsigned     drops;
  int unsigned     marks;
  real             p_lo;
  real             p_hi;
  real             sd;
  real             lo;
  real             hi;
  int unsigned     measured;

  q = CLASSES * WRED_DST + WRED_TC;
  set_class(WRED_TC, 1'b0, 1'b0, 0, ecn);
  set_wred(WRED_TC, wred_min, wred_max, slope);
  commit();
  read_reg(reg_queue(q, MAP_Q_DROP_WRED), value);
  drops_before = value;
  read_reg(reg_queue(q, 'h3C), value);
  marks_before = value;

  for (int k = 0; k < WRED_PROBES; k++) begin
    frame_t frame;
    frame     = make_frame(WRED_SRC + (k % 2) * 2, WRED_DST, 64, WRED_TC, WRED_TC);
    frame.err = 1'b1;
    frame.gap = 4;
    send(frame);
  end
  wait_idle();
  cycles(50);
  read_reg(reg_queue(q, MAP_Q_DROP_WRED), value);
  drops = value - drops_before;
  read_reg(reg_queue(q, 'h3C), value);
  marks = value - marks_before;

  // Section 6.4 with the integer part of the average one cell either side of
  // the held depth: it settles just below the depth and a probe adds a cell.
  p_lo = real'((depth > wred_min + 1) ? (depth - 1 - wred_min) * slope : 0) / 65536.0;
  p_hi = real'((depth + 1 > wred_min) ? (depth + 1 - wred_min) * slope : 0) / 65536.0;
  if (p_lo > 65535.0 / 65536.0) p_lo = 65535.0 / 65536.0;
  if (p_hi > 65535.0 / 65536.0) p_hi = 65535.0 / 65536.0;
  if (depth >= wred_max) begin
    p_lo = 1.0;
    p_hi = 1.0;
  end
  if (depth + 1 < wred_min) begin
    p_lo = 0.0;
    p_hi = 0.0;
  end
  sd = $sqrt(real'(WRED_PROBES) * 0.25);
  lo = real'(WRED_PROBES) * p_lo - 4.5 * sd;
  hi = real'(WRED_PROBES) * p_hi + 4.5 * sd;
  if (p_hi == 0.0) hi = 0.0;
  if (p_lo == 1.0) lo = real'(WRED_PROBES);

  measured = (ecn && depth < wred_max) ? marks : drops;
  $display("INFO %s %s: depth %0d, %0d of %0d probes %s, expected %.0f to %.0f", test_name, label,
           depth, measured, WRED_PROBES, (ecn && depth < wred_max) ? "marked" : "dropped", lo, hi);
  if (real'(measured) < lo || real'(measured) > hi) begin
    fail($sformatf("%s: %0d of %0d probes %s at depth %0d, expected %.0f to %.0f", label, measured,
                   WRED_PROBES, (ecn && depth < wred_max) ? "marked" : "dropped", depth, lo, hi));
  end
  if (ecn && depth < wred_max && drops != 0) begin
    fail($sformatf("%s: %0d probes dropped by WRED with ECN enabled below WRED_MAX", label, drops));
  end
  if (!ecn && marks != 0) fail($sformatf("%s: %0d probes marked with ECN disabled", label, marks));
endtask

task automatic test_wred_ecn();
  localparam int unsigned DEPTH = 60;
  int unsigned q;
  int unsigned marked_expected;
  watchdog_limit = 2000000;
  q = CLASSES * WRED_DST + WRED_TC;
  clear_tracking();
  egress_logging = 1'b1;
  set_pg(WRED_TC, 0, 1);
  set_class(WRED_TC, 1'b0, 1'b0, 0);
  commit();
  request_pause(WRED_DST, 8'(1 << WRED_TC));
  cycles(10);

  // Hold DEPTH cells in the queue and let the average settle
  for (int k = 0; k < DEPTH / 10; k++) begin
    frame_t frame;
    frame     = make_frame(0, WRED_DST, 1280, WRED_TC, WRED_TC);
    frame.gap = 20;
    track(frame, STREAMS);
    send(frame);
  end
  wait_idle();
  cycles(200 * 8 * P);
  expect_reg(reg_queue(q, OFS_Q_DEPTH), DEPTH, DEPTH, "Q_DEPTH of the WRED queue");

  // The probe group has no minimum, so every probe meets the shared rule and
  // WRED. Probability 40 x 410 / 65536 = 0.25 between the thresholds.
  wred_probe(20, 200, 410, 1'b0, DEPTH, "drop");
  wred_probe(20, 200, 410, 1'b1, DEPTH, "mark");
  wred_probe(100, 200, 410, 1'b1, DEPTH, "below WRED_MIN");
  wred_probe(20, 50, 410, 1'b1, DEPTH, "above WRED_MAX");
  wred_probe(20, 200, 3000, 1'b0, DEPTH, "clipped probability");

  // Marked frames that are delivered carry ECN on every beat of every copy
  set_class(WRED_TC, 1'b0, 1'b0, 0, 1'b1);
  set_wred(WRED_TC, 20, 200, 3000);
  commit();
  for (int k = 0; k < 10; k++) begin
    frame_t frame;
    frame      = make_frame(3, WRED_DST, 64 + 19 * k, WRED_TC, WRED_TC);
    if (k % 3 == 0) frame.dest = frame.dest | DEST_W'(1 << WRED_SRC);
    frame.gap  = 30;
    track(frame, STREAMS);
    send(frame);
  end
  wait_idle();
  request_pause(WRED_DST, 8'h00);
  drain(100000);

  // Refused with probability 65535/65536 each, so all ten are marked but for
  // a chance of 1.5e-4. The copies on the idle port carry the same mark.
  marked_expected = 10;
  if (marked_pc[WRED_DST][WRED_TC] < marked_expected) begin
    fail($sformatf("%0d of %0d frames admitted above the clipped probability carried ECN",
                   marked_pc[WRED_DST][WRED_TC], marked_expected));
  end
  if (marked_pc[WRED_SRC][WRED_TC] != 4) begin
    fail($sformatf("%0d of 4 copies on port %0d of marked frames carried ECN",
                   marked_pc[WRED_SRC][WRED_TC], WRED_SRC));
  end
  finish_pass($sformatf("%0d marked frames delivered on port %0d", marked_pc[WRED_DST][WRED_TC],
                        WRED_DST));
endtask

// =============================================================================
// Shapers
// =============================================================================

typedef struct {
  longint unsigned cycle;
  int unsigned     bytes;
} start_t;

// Starts of the frames of one egress port, optionally of one class only
function automatic void collect_starts(int unsigned port, int tc, longint unsigned from,
                                       longint unsigned to, ref start_t starts[$]);
  starts.delete();
  foreach (egress_log[port][k]) begin
    if (tc >= 0 && egress_log[port][k].tc != tc) continue;
    if (egress_log[port][k].start < from || egress_log[port][k].start >= to) continue;
    starts.push_back('{egress_log[port][k].start, egress_log[port][k].bytes});
  end
endfunction

// Rate from the first start in the window to the last, in bytes per cycle
function automatic real measured_rate(start_t starts[$]);
  longint unsigned bytes;
  if (starts.size() < 3) return 0.0;
  bytes = 0;
  for (int k = 0; k < starts.size() - 1; k++) bytes += starts[k].bytes;
  return real'(bytes) / real'(starts[$].cycle - starts[0].cycle);
endfunction

// Section 5.2: bytes in any interval at most rate x T + burst + one frame.
// A frame is counted whole at its first beat, which is the strict reading.
function automatic real worst_excess(start_t starts[$], real rate);
  real lowest;
  real worst;
  real total;
  lowest = 0.0;
  worst  = -1.0e30;
  total  = 0.0;
  foreach (starts[k]) begin
    real prior;
    prior = total - rate * real'(starts[k].cycle);
    if (k == 0 || prior < lowest) lowest = prior;
    total += real'(starts[k].bytes);
    if (total - rate * real'(starts[k].cycle) - lowest > worst) begin
      worst = total - rate * real'(starts[k].cycle) - lowest;
    end
  end
  return worst;
endfunction

task automatic check_shaped(string what, int unsigned port, int tc, real rate, int unsigned burst,
                            int unsigned max_frame, longint unsigned from, longint unsigned to,
                            bit check_rate);
  start_t starts[$];
  real    got;
  real    excess;
  collect_starts(port, tc, 0, to, starts);
  excess = worst_excess(starts, rate);
  if (excess > real'(burst + max_frame)) begin
    fail($sformatf("%s: %.0f bytes above rate x T in one interval, bound %0d", what, excess,
                   burst + max_frame));
  end
  if (!check_rate) return;
  collect_starts(port, tc, from, to, starts);
  got = measured_rate(starts);
  $display("INFO %s: %.5f bytes per cycle against %.5f (%.3f%%), excess %.0f of %0d", what, got,
           rate, 100.0 * (got - rate) / rate, excess, burst + max_frame);
  if (got < rate * 0.999 || got > rate * 1.001) begin
    fail($sformatf("%s: %.5f bytes per cycle, configured %.5f", what, got, rate));
  end
endtask

// Every port sends to itself through one or two classes, paced to its own
// speed, with a bounded number of frames outstanding so that the shaped
// class stays backlogged without filling the buffer.
localparam int unsigned SHAPE_WINDOW = 100000;
localparam int unsigned SHAPE_WARMUP = 5000;

task automatic test_shaper_max();
  int unsigned speed[MAX_PORTS];
  int unsigned len[MAX_PORTS];
  int unsigned tc[MAX_PORTS];
  real         rate[MAX_PORTS];
  int unsigned burst[MAX_PORTS];
  int unsigned outstanding;
  int unsigned lengths[4];
  real         fractions[3];
  watchdog_limit = 3000000;
  lengths   = '{64, 256, 1500, 9216};
  fractions = '{0.31, 0.57, 0.83};
  clear_tracking();
  clear_streams();
  egress_logging = 1'b1;

  for (int p = 0; p < P; p++) begin
    speed[p] = p % 4;
    len[p]   = lengths[(p / 4 + p) % ((P == 4) ? 3 : 4)];
    tc[p]    = (3 * p + 1) % CLASSES;
    rate[p]  = fractions[p%3] * payload_rate(speed[p], len[p]);
    rate[p]  = real'(rate_code(rate[p])) / 1048576.0;
    burst[p] = (p % 3 == 0) ? 16384 : 2000 + 1000 * (p % 5);
    set_speed(p, speed[p]);
    if (p % 2 == 0) begin
      cfg_write(map_class_shaper(p, tc[p], MAP_MAX_RATE), rate_code(rate[p]));
      cfg_write(map_class_shaper(p, tc[p], MAP_MAX_BURST), burst[p]);
    end else begin
      cfg_write(map_port_shaper(p, MAP_MAX_RATE), rate_code(rate[p]));
      cfg_write(map_port_shaper(p, MAP_MAX_BURST), burst[p]);
    end
  end
  commit();

  for (int p = 0; p < P; p++) begin
`ifdef DTM_TB_REDUCED
    outstanding = 2048 / len[p] + 2;
`else
    outstanding = 8192 / len[p] + 2;
`endif
    set_stream(p, 0, tc[p], len[p], 16'(1 << p), 0, outstanding);
    if (p % 2 == 1) set_stream(p, 1, (tc[p] + 4) % CLASSES, len[p], 16'(1 << p), 0, outstanding);
  end
  feeder_on = 1'b1;
  cycles(SHAPE_WARMUP + SHAPE_WINDOW + 2000);
  streams_off();

  for (int p = 0; p < P; p++) begin
    string what;
    what = $sformatf("port %0d at speed %0d, %0d-byte frames, %s shaper", p, speed[p], len[p],
                     (p % 2 == 0) ? $sformatf("class %0d", tc[p]) : "port");
    check_shaped(what, p, (p % 2 == 0) ? int'(tc[p]) : -1, rate[p], burst[p], len[p],
                 SHAPE_WARMUP, SHAPE_WARMUP + SHAPE_WINDOW, 1'b1);
  end
  wait_idle();
  drain(400000);
  finish_pass();
endtask

// Minimum shapers on a loaded port: class 6 has a tiny quantum and a minimum
// rate, class 2 a large quantum, so class 6 gets its minimum only through the
// shaper. Class 2 is not kept backlogged here, and a class above its minimum
// may then take what class 2 leaves, so only the minimum is a bound. Port 0
// also has a port minimum while every port reads 64-byte frames from the
// banks at line rate.
task automatic test_shaper_min();
  real         min_rate[MAX_PORTS];
  real         got;
  start_t      starts[$];
  int unsigned len;
  watchdog_limit = 3000000;
  clear_tracking();
  clear_streams();
  egress_logging = 1'b1;
  len = 1500;
  cfg_write(reg_class(6, 'h4), 64);
  cfg_write(reg_class(2, 'h4), 16384);
  for (int p = 0; p < P; p++) begin
    min_rate[p] = (0.2 + 0.05 * (p % 4)) * payload_rate(0, len);
    min_rate[p] = real'(rate_code(min_rate[p])) / 1048576.0;
    cfg_write(map_class_shaper(p, 6, MAP_MIN_RATE), rate_code(min_rate[p]));
  end
  cfg_write(map_port_shaper(0, MAP_MIN_RATE), rate_code(0.95 * payload_rate(0, 64)));
  commit();

  // Port p is fed by port p and the next port, so every egress is oversubscribed
  for (int p = 0; p < P; p++) begin
    set_stream(p, 0, 6, len, 16'(1 << p), 0, 12);
    set_stream(p, 1, 2, len, 16'(1 << p) | 16'(1 << ((p + P - 1) % P)), 0, 12);
  end
  feeder_on = 1'b1;
  cycles(SHAPE_WARMUP + SHAPE_WINDOW);
  streams_off();
  for (int p = 0; p < P; p++) begin
    collect_starts(p, 6, SHAPE_WARMUP, SHAPE_WARMUP + SHAPE_WINDOW, starts);
    got = measured_rate(starts);
    $display("INFO %s: port %0d class 6 at %.4f bytes per cycle, minimum %.4f", test_name, p, got,
             min_rate[p]);
    if (got < min_rate[p] * 0.999) begin
      fail($sformatf("port %0d class 6 ran at %.4f bytes per cycle, below its minimum %.4f", p, got,
                     min_rate[p]));
    end
  end
  wait_idle();
  drain(400000);

  // Port minimum under bank contention, 64-byte frames on every port
  clear_streams();
  for (int p = 0; p < P; p++) begin
    cfg_write(map_class_shaper(p, 6, MAP_MIN_RATE), 0);
    set_stream(p, 0, 1, 64, 16'(1 << p), 0, 64);
    set_stream(p, 1, 2, 64, 16'(1 << ((p + 1) % P)), 0, 64);
  end
  commit();
  begin
    longint unsigned from;
    from = tb_cycle + SHAPE_WARMUP;
    cycles(SHAPE_WARMUP + SHAPE_WINDOW);
    collect_starts(0, -1, from, from + SHAPE_WINDOW, starts);
    got = measured_rate(starts);
    $display("INFO %s: port 0 at %.4f bytes per cycle, minimum %.4f", test_name, got,
             0.95 * payload_rate(0, 64));
    if (got < 0.95 * payload_rate(0, 64) * 0.999) begin
      fail($sformatf("port 0 ran at %.4f bytes per cycle under bank contention, below its minimum",
                     got));
    end
  end
  streams_off();
  wait_idle();
  drain(400000);
  finish_pass();
endtask

// A rate change on a backlogged class, then a burst change while the class is
// paused with a full bucket: the new burst must bound what leaves after the
// pause, because the bucket is clipped at the commit.
task automatic test_shaper_change();
  localparam int unsigned PORT = 1;
  localparam int unsigned TC = 2;
  real             rate1;
  real             rate2;
  longint unsigned change;
  longint unsigned resume;
  start_t          starts[$];
  watchdog_limit = 3000000;
  clear_tracking();
  clear_streams();
  egress_logging = 1'b1;
  rate1 = real'(rate_code(4.0)) / 1048576.0;
  rate2 = real'(rate_code(9.5)) / 1048576.0;
  cfg_write(map_class_shaper(PORT, TC, MAP_MAX_RATE), rate_code(4.0));
  commit();
  set_stream(0, 0, TC, 700, 16'(1 << PORT), 0, 24);
  feeder_on = 1'b1;
  cycles(60000);
  change = tb_cycle;
  cfg_write(map_class_shaper(PORT, TC, MAP_MAX_RATE), rate_code(9.5));
  commit();
  cycles(64000);
  check_shaped("before the change", PORT, TC, rate1, 16384, 700, 2000, change, 1'b1);
  check_shaped("after the change", PORT, TC, rate2, 16384, 700, change + 2000, change + 62000, 1'b1);

  // Bucket full at 16,384 bytes while paused, clipped to 1,000 at the commit
  request_pause(PORT, 8'(1 << TC));
  cycles(6000);
  cfg_write(map_class_shaper(PORT, TC, MAP_MAX_BURST), 1000);
  commit();
  resume = tb_cycle;
  request_pause(PORT, 8'h00);
  cycles(20000);
  collect_starts(PORT, TC, resume, tb_cycle, starts);
  if (worst_excess(starts, rate2) > real'(1000 + 700)) begin
    fail($sformatf("after the burst was cut to 1,000 bytes, %.0f bytes left above rate x T",
                   worst_excess(starts, rate2)));
  end
  streams_off();
  wait_idle();
  drain(400000);
  finish_pass();
endtask

// Every port runs at line rate with classes 5, 6 and 7 backlogged. Each commit
// swaps which of 5 and 6 is strict, together with the quanta. Under either
// configuration only the strict class may start a frame, so a start of class 7
// or a return to the old class after the switch shows a decision taken under
// a half-applied configuration. Every frame is copied to its own port and the
// next, so each egress is offered twice its line rate and the windows, not
// the egress, hold the queues.
//
// Lengths alternate between even and odd ports, so every egress takes one
// short and one long source and each window stays split evenly between its
// two ports. With lengths repeating every three ports, the windows collect at
// the slower neighbours and the strict class of some ports runs empty.
task automatic test_commit_line_rate();
  localparam int unsigned COMMITS = 24;
  longint unsigned commit_cycle[$];
  int unsigned     late_limit;
  watchdog_limit = 3000000;
  clear_tracking();
  clear_streams();
  egress_logging = 1'b1;
  set_class(5, 1'b0, 1'b1, 1);
  set_class(6, 1'b0, 1'b0, 1);
  cfg_write(reg_class(5, 'h4), 256);
  cfg_write(reg_class(6, 'h4), 4096);
`ifdef DTM_TB_REDUCED
  // The windows of classes 5 and 6 hold 32 frames, each copied to two ports,
  // so that the strict class never runs empty at either port while the other
  // port of its frames lags. That needs more descriptors and shared cells than
  // the reduced defaults. No class is lossless.
  set_shared_size(900);
  set_desc_reserve(0);
  set_slice_desc_limit(320);
  set_port_desc_limit(160);
`endif
  commit();
  for (int p = 0; p < P; p++) begin
    logic [15:0] pair;
    pair = 16'(1 << p) | 16'(1 << ((p + 1) % P));
    set_stream(p, 0, 5, 64 + 128 * (p % 2), pair, 100, 64);
    set_stream(p, 1, 6, 64 + 128 * (p % 2), pair, 100, 64);
    set_stream(p, 2, 7, 64, pair, 100, 8);
  end
  feeder_on = 1'b1;
  cycles(4000);
  for (int k = 0; k < COMMITS; k++) begin
    bit six;
    six = (k % 2 == 0);
    set_class(5, 1'b0, !six, 1);
    set_class(6, 1'b0, six, 1);
    cfg_write(reg_class(5, 'h4), six ? 4096 : 256);
    cfg_write(reg_class(6, 'h4), six ? 256 : 4096);
    commit();
    commit_cycle.push_back(u_axil.write_accept_cycle);
    cycles(1500 + $urandom % 500);
  end
  streams_off();

  // Section 10.3 lets up to 8 frames chosen under the old copy start from the
  // edge at which the commit write is accepted: the 6 chosen and not started,
  // one starting at the edge of the copy and up to 2 more between acceptance
  // and copy. All must start within 200 cycles of the acceptance.
  late_limit = PAUSE_LATE_STARTS + 2;
  for (int p = 0; p < P; p++) begin
    int unsigned     phase;
    int unsigned     late;
    int              strict_tc;
    foreach (egress_log[p][k]) begin
      egress_rec_t rec;
      rec = egress_log[p][k];
      if (rec.start < 3000 || rec.tc < 0) continue;
      phase = 0;
      while (phase < commit_cycle.size() && commit_cycle[phase] <= rec.start) phase++;
      strict_tc = (phase % 2 == 0) ? 5 : 6;
      if (rec.tc == 7) fail($sformatf("port %0d started a class 7 frame at cycle %0d", p, rec.start));
      if (rec.tc != strict_tc) begin
        late = 0;
        if (phase > 0) begin
          for (int j = k; j >= 0 && egress_log[p][j].start >= commit_cycle[phase-1]; j--) begin
            if (egress_log[p][j].tc == rec.tc) late++;
          end
        end
        if (phase == 0 || late > late_limit || rec.start > commit_cycle[phase-1] + 200) begin
          fail($sformatf("port %0d started class %0d at cycle %0d, %0d frames after commit %0d made class %0d strict",
                         p, rec.tc, rec.start, late, phase, strict_tc));
        end
      end
    end
  end
  wait_idle();
  drain(400000);
  finish_pass($sformatf("%0d commits under line-rate traffic on %0d ports", COMMITS, P));
endtask

// =============================================================================
// ECC
// =============================================================================

// The testbench flips bits of the buffer RAM model of every bank while the
// frames sit in paused queues. Bank b uses its own word and bit, so the log
// entries can be told apart. A flipped check bit j gives syndrome 2**j.
int unsigned ecc_request = 0;
int unsigned ecc_applied[64] = '{default: 0};
int unsigned ecc_word[64];
int          ecc_bit_a[64];
int          ecc_bit_b[64];

// The netlist has no RAM model to reach, so the flips and the test that
// needs them are left out of the gate-level build.
`ifndef DTM_TB_GATE
for (genvar b = 0; b < CFG.banks; b++) begin : g_ecc_bank
  always @(negedge clk) begin
    if (ecc_request != ecc_applied[b]) begin
      for (int r = 0; r < CFG.bank_rows; r++) begin
        u_dut.u_buffer.g_bank[b].u_bank.u_ram.mem[r][72*ecc_word[b]+ecc_bit_a[b]] =
            ~u_dut.u_buffer.g_bank[b].u_bank.u_ram.mem[r][72*ecc_word[b]+ecc_bit_a[b]];
        if (ecc_bit_b[b] >= 0) begin
          u_dut.u_buffer.g_bank[b].u_bank.u_ram.mem[r][72*ecc_word[b]+ecc_bit_b[b]] =
              ~u_dut.u_buffer.g_bank[b].u_bank.u_ram.mem[r][72*ecc_word[b]+ecc_bit_b[b]];
        end
      end
      ecc_applied[b] = ecc_request;
    end
  end
end
`endif

task automatic flip_every_row(bit double);
  for (int b = 0; b < CFG.banks; b++) begin
    ecc_word[b] = 1 + (b * 7 + ecc_request) % 15;
    if (double) begin
      ecc_bit_a[b] = (b * 5 + 1) % 64;
      ecc_bit_b[b] = (b * 5 + 33) % 64;
    end else if (b % 2 == 0) begin
      ecc_bit_a[b] = 64 + (b / 2) % 8;
      ecc_bit_b[b] = -1;
    end else begin
      ecc_bit_a[b] = (b * 9 + 2) % 64;
      ecc_bit_b[b] = -1;
    end
  end
  ecc_request++;
  cycles(4);
endtask

// Pop and check the log: count entries, all single or all double, fields
// agreeing with the bits flipped in the bank named
task automatic check_ecc_log(int unsigned entries, int unsigned lost, bit double);
  logic [31:0] status;
  logic [31:0] entry;
  bit          seen[int unsigned];
  read_reg(MAP_ECC_LOG_STATUS, status);
  if (status[4:0] != entries || status[31:16] != lost) begin
    fail($sformatf("ECC_LOG_STATUS holds %0d entries and %0d lost, expected %0d and %0d",
                   status[4:0], status[31:16], entries, lost));
  end
  for (int k = 0; k < entries; k++) begin
    int unsigned bank;
    int unsigned row;
    int unsigned word;
    int unsigned syndrome;
    read_reg(MAP_ECC_LOG_ENTRY, entry);
    bank     = entry[17:14];
    row      = entry[31:18];
    word     = entry[5:1];
    syndrome = entry[13:6];
    if (entry[0] != double) fail($sformatf("ECC log entry %0d has double %b", k, entry[0]));
    if (bank >= CFG.banks || row >= CFG.bank_rows) begin
      fail($sformatf("ECC log entry %0d names bank %0d row %0d", k, bank, row));
    end
    if (word != ecc_word[bank]) begin
      fail($sformatf("ECC log entry %0d of bank %0d names word %0d, the error is in word %0d", k,
                     bank, word, ecc_word[bank]));
    end
    if (!double && ecc_bit_a[bank] >= 64 && syndrome != (1 << (ecc_bit_a[bank] - 64))) begin
      fail($sformatf("ECC log entry %0d has syndrome %02h for check bit %0d", k, syndrome,
                     ecc_bit_a[bank] - 64));
    end
    if (!double && ecc_bit_a[bank] < 64 && ($countones(syndrome) % 2 != 1 ||
                                             $countones(syndrome) < 3)) begin
      fail($sformatf("ECC log entry %0d has syndrome %02h for a data bit", k, syndrome));
    end
    if (double && (syndrome == 0 || $countones(syndrome) % 2 != 0)) begin
      fail($sformatf("ECC log entry %0d has syndrome %02h for a double error", k, syndrome));
    end
    if (!double && seen.exists(bank * 65536 + row)) begin
      fail($sformatf("ECC log names bank %0d row %0d twice for unicast reads", bank, row));
    end
    seen[bank*65536+row] = 1'b1;
    cfg_write(MAP_ECC_LOG_POP, 0);
    if (k == 0 && lost != 0) begin
      read_reg(MAP_ECC_LOG_STATUS, status);
      if (status[31:16] != 0) fail("ECC log lost count not cleared by a pop from a full log");
    end
  end
  expect_reg(MAP_ECC_LOG_ENTRY, 0, 0, "ECC_LOG_ENTRY of an empty log");
endtask

task automatic hold_frames(int unsigned dst, int unsigned tc, int unsigned count,
                           int unsigned len, logic [15:0] extra_dest = '0);
  for (int k = 0; k < count; k++) begin
    frame_t frame;
    frame      = make_frame((dst + 1 + k) % P, dst, len, tc, tc);
    frame.dest = frame.dest | DEST_W'(extra_dest);
    frame.gap  = 20;
    track(frame, STREAMS);
    send(frame);
  end
  wait_idle();
  cycles(300);
endtask

task automatic interrupt_round(int unsigned bit_index);
  logic [31:0] status;
  read_reg(REG_INT_STATUS, status);
  if (!status[bit_index]) fail($sformatf("INT_STATUS bit %0d not set", bit_index));
  expect_irq(1'b0, "with INT_ENABLE clear");
  irq_allowed = 1'b1;
  cfg_write(REG_INT_ENABLE, 32'(1 << bit_index));
  expect_irq(1'b1, $sformatf("with INT_STATUS bit %0d set and enabled", bit_index));
  cfg_write(REG_INT_STATUS, 32'(1 << bit_index));
  read_reg(REG_INT_STATUS, status);
  if (status[bit_index]) fail($sformatf("INT_STATUS bit %0d not cleared by a write of one",
                                        bit_index));
  expect_irq(1'b0, "after the status bit was cleared");
  cfg_write(REG_INT_ENABLE, 0);
  cycles(8);
  irq_allowed = 1'b0;
endtask

task automatic test_ecc();
  localparam int unsigned TC = 2;
  int unsigned     sbe;
  int unsigned     dbe;
  int unsigned     copies;
  logic     [15:0] group;
  longint unsigned flagged_before;
  longint unsigned flagged_mc[MAX_PORTS];
`ifdef DTM_TB_GATE
  fail("ecc flips RAM bits by name and cannot run on a netlist");
`endif
  watchdog_limit = 2000000;
  clear_tracking();
  egress_logging = 1'b1;
  sbe = 0;
  dbe = 0;
  cfg_write(REG_INT_ENABLE, 0);

  // Single errors, 12 cells, corrected and logged
  request_pause(1, 8'(1 << TC));
  cycles(10);
  hold_frames(1, TC, 6, 256);
  flip_every_row(1'b0);
  expect_reg(REG_ECC_SBE_COUNT, 0, 0, "ECC_SBE_COUNT before the reads");
  request_pause(1, 8'h00);
  drain(100000);
  sbe += 12;
  expect_reg(REG_ECC_SBE_COUNT, sbe, sbe, "ECC_SBE_COUNT");
  expect_reg(REG_ECC_DBE_COUNT, 0, 0, "ECC_DBE_COUNT after single errors");
  check_ecc_log(12, 0, 1'b0);
  interrupt_round(INT_SBE);

  // Log overflow, 20 cells against 16 entries
  request_pause(1, 8'(1 << TC));
  cycles(10);
  hold_frames(1, TC, 10, 256);
  flip_every_row(1'b0);
  request_pause(1, 8'h00);
  drain(100000);
  sbe += 20;
  expect_reg(REG_ECC_SBE_COUNT, sbe, sbe, "ECC_SBE_COUNT after the overflow");
  check_ecc_log(16, 4, 1'b0);
  interrupt_round(INT_LOG_OVERFLOW);
  cfg_write(REG_INT_STATUS, 32'h1F);

  // Double errors in unicast frames, 4 frames of 3 cells
  sb.ecc_flags_allowed = 1'b1;
  request_pause(2, 8'(1 << TC));
  cycles(10);
  hold_frames(2, TC, 4, 384);
  flip_every_row(1'b1);
  flagged_before = flagged_pc[2][TC];
  request_pause(2, 8'h00);
  drain(100000);
  dbe += 12;
  if (flagged_pc[2][TC] - flagged_before != 4) begin
    fail($sformatf("%0d of 4 frames with double errors ended with the error flag",
                   flagged_pc[2][TC] - flagged_before));
  end
  expect_reg(REG_ECC_DBE_COUNT, dbe, dbe, "ECC_DBE_COUNT");
  expect_reg(reg_stat(2, OFS_TX_ERR), 4, 4, "TX_ERR[2]");
  check_ecc_log(12, 0, 1'b1);
  interrupt_round(INT_DBE);

  // Double error in a one-cell multicast frame: every copy flagged, one read
  // counted per copy, the cell freed once
  group  = 16'((32'd1 << P) - 1) & ~16'h0001;
  copies = $countones(group);
  for (int p = 0; p < P; p++) begin
    request_pause(p, 8'(1 << TC));
    flagged_mc[p] = flagged_pc[p][TC];
  end
  cycles(10);
  begin
    frame_t frame;
    frame      = make_frame(0, 1, 128, TC, TC);
    frame.dest = DEST_W'(group);
    track(frame, STREAMS);
    send(frame);
  end
  wait_idle();
  cycles(300);
  expect_reg(REG_FREE_CELLS, TOTAL_CELLS - 1, TOTAL_CELLS - 1, "FREE_CELLS with the multicast held");
  flip_every_row(1'b1);
  for (int p = 0; p < P; p++) request_pause(p, 8'h00);
  drain(100000);
  dbe += copies;
  for (int p = 1; p < P; p++) begin
    if (flagged_pc[p][TC] != flagged_mc[p] + 1) begin
      fail($sformatf("multicast copy on port %0d not flagged", p));
    end
  end
  expect_reg(REG_ECC_DBE_COUNT, dbe, dbe, "ECC_DBE_COUNT after the multicast reads");
  check_ecc_log(copies, 0, 1'b1);
  expect_reg(REG_FREE_CELLS, TOTAL_CELLS, TOTAL_CELLS, "FREE_CELLS after the multicast copies");
  cfg_write(REG_INT_STATUS, 32'h1F);
  expect_reg(REG_INT_STATUS, 0, 0, "INT_STATUS after clearing");
  finish_pass($sformatf("%0d single and %0d double errors counted and logged", sbe, dbe));
endtask

// =============================================================================
// Counters and watermarks
// =============================================================================

// Spaced frames into paused queues make every count exact: queue depths,
// the per-group use and the shared total are taken from the model and their
// watermarks must equal them. Then a random phase checks the counters against
// the model, and watermark writes are checked while traffic has drained.
task automatic test_counters();
  logic [31:0] value;
  int          shared_peak;
  int          pg_peak[MAX_PORTS][PGS];
  int          held[MAX_QUEUES];
  watchdog_limit = 3000000;
  clear_tracking();
  set_pause_all(8'hff);

  for (int k = 0; k < 8 * P; k++) begin
    frame_t frame;
    frame     = make_frame($urandom % P, $urandom % P, 64 + $urandom % 900, $urandom % CLASSES,
                           $urandom % PGS);
    frame.gap = 30;
    send(frame);
  end
  wait_idle();
  cycles(300);
  check_occupancy();
  shared_peak = sb.shared_total;
  for (int q = 0; q < Q; q++) begin
    held[q] = sb.queue_cells[q];
    expect_reg(reg_queue(q, OFS_Q_WATERMARK), sb.queue_cells[q], sb.queue_cells[q],
               $sformatf("Q_WATERMARK[%0d]", q));
  end
  for (int p = 0; p < P; p++) begin
    for (int g = 0; g < PGS; g++) begin
      pg_peak[p][g] = sb.min_used[p][g] + sb.shared_used[p][g] + sb.headroom_used[p][g];
      expect_reg(reg_pg_port(REG_PG_WATERMARK, p, g), pg_peak[p][g], pg_peak[p][g],
                 $sformatf("PG_WATERMARK[%0d][%0d]", p, g));
      expect_reg(reg_pg_port(REG_PG_HR_WATERMARK, p, g), 0, 0,
                 $sformatf("PG_HR_WATERMARK[%0d][%0d] of a lossy group", p, g));
    end
  end
  expect_reg(MAP_SHARED_WATERMARK, shared_peak, shared_peak, "SHARED_WATERMARK");

  // Counters before anything left
  for (int p = 0; p < P; p++) begin
    expect_counter(reg_stat(p, OFS_RX_PKTS), sb.rx_pkts[p], sb.rx_pkts[p],
                   $sformatf("RX_PKTS[%0d]", p));
    expect_counter(reg_stat(p, OFS_RX_BYTES), sb.rx_bytes[p], sb.rx_bytes[p],
                   $sformatf("RX_BYTES[%0d]", p));
    expect_counter(reg_stat(p, OFS_TX_PKTS), 0, 0, $sformatf("TX_PKTS[%0d]", p));
  end

  // A watermark write sets it to the present value
  cfg_write(reg_queue(0, OFS_Q_WATERMARK), 32'hffff_ffff);
  expect_reg(reg_queue(0, OFS_Q_WATERMARK), sb.queue_cells[0], sb.queue_cells[0],
             "Q_WATERMARK[0] after a write while held");

  // Release, drain, then the peaks remain until written
  set_pause_all(8'h00);
  drain();
  for (int q = 0; q < Q; q++) begin
    expect_reg(reg_queue(q, OFS_Q_DEPTH), 0, 0, $sformatf("Q_DEPTH[%0d] after draining", q));
    expect_reg(reg_queue(q, OFS_Q_WATERMARK), held[q], held[q],
               $sformatf("Q_WATERMARK[%0d] after draining", q));
  end
  expect_reg(MAP_SHARED_WATERMARK, shared_peak, shared_peak, "SHARED_WATERMARK after draining");
  cfg_write(MAP_SHARED_WATERMARK, 0);
  expect_reg(MAP_SHARED_WATERMARK, 0, 0, "SHARED_WATERMARK after a write");
  for (int p = 0; p < P; p++) begin
    for (int g = 0; g < PGS; g++) begin
      expect_reg(reg_pg_port(REG_PG_WATERMARK, p, g), pg_peak[p][g], pg_peak[p][g],
                 $sformatf("PG_WATERMARK[%0d][%0d] after draining", p, g));
      cfg_write(reg_pg_port(REG_PG_WATERMARK, p, g), 0);
      expect_reg(reg_pg_port(REG_PG_WATERMARK, p, g), 0, 0,
                 $sformatf("PG_WATERMARK[%0d][%0d] after a write", p, g));
    end
  end
  for (int q = 0; q < Q; q++) begin
    cfg_write(reg_queue(q, OFS_Q_WATERMARK), 0);
    expect_reg(reg_queue(q, OFS_Q_WATERMARK), 0, 0, $sformatf("Q_WATERMARK[%0d] after a write", q));
  end

  // Random traffic, counters compared with the model at the end
  for (int k = 0; k < 60; k++) begin
    for (int p = 0; p < P; p++) begin
      frame_t frame;
      frame     = make_frame(p, $urandom % P, 1 + $urandom % 2000, $urandom % CLASSES,
                             $urandom % PGS);
      frame.gap = $urandom % 30;
      frame.err = ($urandom % 100) < 5;
      send(frame);
    end
  end
  finish_pass();
endtask

// =============================================================================
// Lossless drop with the headroom exhausted
// =============================================================================

// One lossless group, PG_MIN 16, SHARED_SIZE 64 with PG_DT 0 and PG_HEADROOM
// 8, one-cell frames into a paused queue and the upstream ignoring XOFF. The
// shared test s + 1 <= 64 - s admits 32 cells, so 16 + 32 + 8 = 56 frames are
// admitted and the rest dropped as lossless drops.
task automatic test_lossless_drop();
  localparam int unsigned SRC = 1;
  localparam int unsigned DST = 2;
  localparam int unsigned TC = 4;
  localparam int unsigned FRAMES = 100;
  localparam int unsigned ADMITTED = 56;
  watchdog_limit = 1000000;
  clear_tracking();
  set_shared_size(64);
  set_pg(TC, 16, 0);
  set_pg_headroom(TC, 8);
  set_class(TC, 1'b1, 1'b0, 1);
  commit();
  request_pause(DST, 8'(1 << TC));
  cycles(10);
  for (int k = 0; k < FRAMES; k++) begin
    frame_t frame;
    frame     = make_frame(SRC, DST, 128, TC, TC);
    frame.gap = 24;
    track(frame, STREAMS);
    send(frame);
  end
  wait_idle();
  cycles(100);
  if (!xoff_tx[SRC][TC]) fail("XOFF not set with the headroom in use");
  expect_reg(reg_pg_port(REG_PG_LOSSLESS_DROP, SRC, TC), FRAMES - ADMITTED, FRAMES - ADMITTED,
             "PG_LOSSLESS_DROP");
  expect_reg(reg_queue(CLASSES * DST + TC, MAP_Q_DROP_LOSSLESS), FRAMES - ADMITTED,
             FRAMES - ADMITTED, "Q_DROP_LOSSLESS");
  expect_reg(reg_pg_port(REG_PG_HR_WATERMARK, SRC, TC), 8, 8, "PG_HR_WATERMARK");
  expect_reg(reg_pg_port(REG_PG_WATERMARK, SRC, TC), ADMITTED, ADMITTED, "PG_WATERMARK");
  expect_reg(reg_queue(CLASSES * DST + TC, OFS_Q_DEPTH), ADMITTED, ADMITTED, "Q_DEPTH");
  interrupt_round(INT_LOSSLESS);
  request_pause(DST, 8'h00);
  drain(100000);
  cycles(40);
  if (xoff_tx[SRC][TC]) fail("XOFF still set after the group drained");
  if (delivered_pc[DST][TC] != ADMITTED) begin
    fail($sformatf("%0d lossless frames delivered, expected %0d", delivered_pc[DST][TC], ADMITTED));
  end
  finish_pass();
endtask

// =============================================================================
// Register map (Section 10.4) and the software header
// =============================================================================

typedef enum int {
  KIND_RO,
  KIND_RO64,
  KIND_RW,
  KIND_TABLE,
  KIND_W1C,
  KIND_WO,
  KIND_WM,
  KIND_COMMIT
} kind_e;

typedef struct {
  string       name;
  logic [15:0] addr;
  kind_e       kind;
  logic [31:0] reset;
  logic [31:0] mask;
  bit          known;
} map_entry_t;

map_entry_t map_table[$];

function automatic void map_add(string name, logic [15:0] addr, kind_e kind, logic [31:0] reset,
                                logic [31:0] mask, bit known = 1'b1);
  map_table.push_back('{name, addr, kind, reset, mask, known});
endfunction

function automatic void map_add64(string name, logic [15:0] addr);
  map_add(name, addr, KIND_RO64, 0, '0);
  map_add({name, ".HI"}, 16'(addr + 4), KIND_RO, 0, '0);
endfunction

function automatic void map_build();
  logic [31:0] port_bits;
  int unsigned shared_reset;
  int unsigned reserve_reset;
  int unsigned slice_reset;
  int unsigned port_reset;
  int unsigned port_cells;
  int unsigned pg_min_reset;
  int unsigned pg_xoff_reset;

  // Buffer shares scale with the cells per port, rounded down. The headroom
  // follows the link, not the buffer, and keeps 420 on both builds.
  port_cells    = TOTAL_CELLS / P;
  pg_min_reset  = 16 * port_cells / 2048;
  pg_xoff_reset = 1024 * port_cells / 2048;
  shared_reset  = TOTAL_CELLS - MAX_CELLS * P - PGS * P * pg_min_reset;
`ifdef DTM_TB_REDUCED
  reserve_reset = 288;
  slice_reset   = 96;
  port_reset    = 48;
`else
  reserve_reset = 9824;
  slice_reset   = 6432;
  port_reset    = 3216;
`endif
  port_bits = 32'((64'd1 << P) - 1);
  map_table.delete();
  map_add("ID", REG_ID, KIND_RO, 32'h44544D02, '0);
  map_add("BUILD", REG_BUILD, KIND_RO, {16'(CFG.bank_rows), 8'(CFG.banks), 8'(CFG.ports)}, '0);
  map_add("COMMIT", REG_COMMIT, KIND_COMMIT, 0, 32'h1);
  map_add("INT_STATUS", REG_INT_STATUS, KIND_W1C, 0, 32'h1f);
  map_add("INT_ENABLE", REG_INT_ENABLE, KIND_RW, 0, 32'h1f);
  map_add("FREE_CELLS", REG_FREE_CELLS, KIND_RO, TOTAL_CELLS, '0);
  map_add("ECC_SBE_COUNT", REG_ECC_SBE_COUNT, KIND_RO, 0, '0);
  map_add("ECC_DBE_COUNT", REG_ECC_DBE_COUNT, KIND_RO, 0, '0);
  map_add("ECC_LOG_STATUS", MAP_ECC_LOG_STATUS, KIND_RO, 0, '0);
  map_add("ECC_LOG_ENTRY", MAP_ECC_LOG_ENTRY, KIND_RO, 0, '0);
  map_add("ECC_LOG_POP", MAP_ECC_LOG_POP, KIND_WO, 0, '0);
  map_add("SHARED_WATERMARK", MAP_SHARED_WATERMARK, KIND_WM, 0, '0);
  map_add("SHARED_SIZE", REG_SHARED_SIZE, KIND_RW, shared_reset, 32'h1ffff);
  map_add("SLICE_DESC_LIMIT", REG_SLICE_DESC_LIMIT, KIND_RW, slice_reset, 32'hffff);
  map_add("XON_HYST", REG_XON_HYST, KIND_RW, 32, 32'hffff);
  map_add("EGR_CFG", REG_EGR_CFG, KIND_RW, 32'h33, 32'hff);
  map_add("WRED_WEIGHT", REG_WRED_WEIGHT, KIND_RW, 4, 32'hf);
  map_add("DESC_RESERVE", REG_DESC_RESERVE, KIND_RW, reserve_reset, 32'hffff);
  map_add("PORT_DESC_LIMIT", REG_PORT_DESC_LIMIT, KIND_RW, port_reset, 32'hffff);
  for (int c = 0; c < CLASSES; c++) begin
    map_add($sformatf("CLASS_CFG[%0d]", c), reg_class(c, 'h0), KIND_RW, 0, 32'h7);
    map_add($sformatf("QUANTUM[%0d]", c), reg_class(c, 'h4), KIND_RW, 2048, 32'hffff);
    map_add($sformatf("QUEUE_DT[%0d]", c), reg_class(c, 'h8), KIND_RW, 1, 32'h7);
  end
  for (int g = 0; g < PGS; g++) begin
    map_add($sformatf("PG_MIN[%0d]", g), reg_pg(g, 'h0), KIND_RW, pg_min_reset, 32'hffff);
    map_add($sformatf("PG_DT[%0d]", g), reg_pg(g, 'h4), KIND_RW, 1, 32'h7);
    map_add($sformatf("PG_XOFF[%0d]", g), reg_pg(g, 'h8), KIND_RW, pg_xoff_reset, 32'hffff);
    map_add($sformatf("PG_HEADROOM[%0d]", g), reg_pg(g, 'hC), KIND_RW, 420, 32'hffff);
  end
  for (int p = 0; p < P; p++) begin
    map_add($sformatf("PORT_CFG[%0d]", p), reg_port(p, 'h0), KIND_RW, 0, 32'h3);
    map_add($sformatf("PORT_CT[%0d]", p), reg_port(p, 'h4), KIND_RW, 0, port_bits);
    map_add($sformatf("PORT_CT_START[%0d]", p), reg_port(p, 'h8), KIND_RW, 2, 32'h7f);
  end
  for (int c = 0; c < CLASSES; c++) begin
    map_add($sformatf("WRED_MIN[%0d]", c), reg_wred(c, 'h0), KIND_RW, 0, 32'hffff);
    map_add($sformatf("WRED_MAX[%0d]", c), reg_wred(c, 'h4), KIND_RW, 0, 32'hffff);
    map_add($sformatf("WRED_SLOPE[%0d]", c), reg_wred(c, 'h8), KIND_RW, 0, 32'hffff);
  end
  for (int p = 0; p < P; p++) begin
    map_add64($sformatf("RX_PKTS[%0d]", p), reg_stat(p, OFS_RX_PKTS));
    map_add64($sformatf("RX_BYTES[%0d]", p), reg_stat(p, OFS_RX_BYTES));
    map_add64($sformatf("RX_DROP[%0d]", p), reg_stat(p, OFS_RX_DROP));
    map_add64($sformatf("RX_ERR[%0d]", p), reg_stat(p, OFS_RX_ERR));
    map_add64($sformatf("TX_PKTS[%0d]", p), reg_stat(p, OFS_TX_PKTS));
    map_add64($sformatf("TX_BYTES[%0d]", p), reg_stat(p, OFS_TX_BYTES));
    map_add($sformatf("TX_ERR[%0d]", p), reg_stat(p, OFS_TX_ERR), KIND_RO, 0, '0);
    map_add($sformatf("TX_UNDERRUN[%0d]", p), reg_stat(p, OFS_TX_UNDERRUN), KIND_RO, 0, '0);
    map_add($sformatf("TX_DISCARD[%0d]", p), reg_stat(p, OFS_TX_DISCARD), KIND_RO, 0, '0);
  end
  for (int q = 0; q < Q; q++) begin
    map_add($sformatf("Q_DEPTH[%0d]", q), reg_queue(q, 'h00), KIND_RO, 0, '0);
    map_add($sformatf("Q_WATERMARK[%0d]", q), reg_queue(q, 'h04), KIND_WM, 0, '0);
    map_add64($sformatf("Q_ENQ_PKTS[%0d]", q), reg_queue(q, 'h08));
    map_add64($sformatf("Q_ENQ_BYTES[%0d]", q), reg_queue(q, 'h10));
    map_add64($sformatf("Q_DEQ_PKTS[%0d]", q), reg_queue(q, 'h18));
    map_add64($sformatf("Q_DEQ_BYTES[%0d]", q), reg_queue(q, 'h20));
    map_add($sformatf("Q_DROP_SHARED[%0d]", q), reg_queue(q, 'h28), KIND_RO, 0, '0);
    map_add($sformatf("Q_DROP_QUEUE[%0d]", q), reg_queue(q, 'h2C), KIND_RO, 0, '0);
    map_add($sformatf("Q_DROP_DESC[%0d]", q), reg_queue(q, 'h30), KIND_RO, 0, '0);
    map_add($sformatf("Q_DROP_WRED[%0d]", q), reg_queue(q, 'h34), KIND_RO, 0, '0);
    map_add($sformatf("Q_DROP_LOSSLESS[%0d]", q), reg_queue(q, 'h38), KIND_RO, 0, '0);
    map_add($sformatf("Q_ECN_MARKED[%0d]", q), reg_queue(q, 'h3C), KIND_RO, 0, '0);
  end
  for (int p = 0; p < P; p++) begin
    for (int g = 0; g < PGS; g++) begin
      map_add($sformatf("PG_WATERMARK[%0d][%0d]", p, g), reg_pg_port('h4000, p, g), KIND_WM, 0,
              '0);
      map_add($sformatf("PG_HR_WATERMARK[%0d][%0d]", p, g), reg_pg_port('h4200, p, g), KIND_WM, 0,
              '0);
      map_add($sformatf("PG_LOSSLESS_DROP[%0d][%0d]", p, g), reg_pg_port('h4400, p, g), KIND_RO, 0,
              '0);
    end
  end

  // Group table: not reset, so only its writable bits are walked
  for (int m = 0; m < CFG.mc_groups; m += (m < 4) ? 1 : CFG.mc_groups - 5) begin
    map_add($sformatf("MC_GROUP[%0d]", m), reg_group(m), KIND_TABLE, 0, port_bits, 1'b0);
  end
  for (int p = 0; p < P; p++) begin
    for (int c = 0; c < CLASSES; c++) begin
      map_add($sformatf("CLASS_MAX_RATE[%0d][%0d]", p, c), map_class_shaper(p, c, 'h0), KIND_RW, 0,
              32'hffff_ffff);
      map_add($sformatf("CLASS_MAX_BURST[%0d][%0d]", p, c), map_class_shaper(p, c, 'h4), KIND_RW,
              16384, 32'hffff);
      map_add($sformatf("CLASS_MIN_RATE[%0d][%0d]", p, c), map_class_shaper(p, c, 'h8), KIND_RW, 0,
              32'hffff_ffff);
      map_add($sformatf("CLASS_MIN_BURST[%0d][%0d]", p, c), map_class_shaper(p, c, 'hC), KIND_RW,
              16384, 32'hffff);
    end
    map_add($sformatf("PORT_MAX_RATE[%0d]", p), map_port_shaper(p, 'h0), KIND_RW, 0,
            32'hffff_ffff);
    map_add($sformatf("PORT_MAX_BURST[%0d]", p), map_port_shaper(p, 'h4), KIND_RW, 16384,
            32'hffff);
    map_add($sformatf("PORT_MIN_RATE[%0d]", p), map_port_shaper(p, 'h8), KIND_RW, 0,
            32'hffff_ffff);
    map_add($sformatf("PORT_MIN_BURST[%0d]", p), map_port_shaper(p, 'hC), KIND_RW, 16384,
            32'hffff);
  end
endfunction

function automatic logic [31:0] lane_mask(logic [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction

import "DPI-C" function int dtm_header_count();
import "DPI-C" function string dtm_header_name(input int index);
import "DPI-C" function int unsigned dtm_header_offset(input int index);
import "DPI-C" function int dtm_header_access(input int index);
import "DPI-C" function int unsigned dtm_header_reset(input int index);
import "DPI-C" function int unsigned dtm_header_mask(input int index);
import "DPI-C" function int dtm_header_access_code(input string kind);
// Returns 0 for a register that does not depend on the build, 1 with the
// value of the build asked for, 2 when the header gives no such value
import "DPI-C" function int dtm_header_build_value(input string name, input int reduced,
                                                   output int value);

task automatic map_expect(map_entry_t entry, logic [31:0] expected, string when);
  logic [31:0] value;
  logic [ 1:0] resp;
  u_axil.read(entry.addr, value, resp);
  if (resp != 2'b00) fail($sformatf("%s read answered %0d %s", entry.name, resp, when));
  if (value != expected) begin
    fail($sformatf("%s read %h, expected %h %s", entry.name, value, expected, when));
  end
endtask

task automatic map_slverr(logic [15:0] addr);
  logic [31:0] value;
  logic [ 1:0] resp;
  u_axil.read(addr, value, resp);
  if (resp != 2'b10 || value != 0) begin
    fail($sformatf("read of 0x%04h answered %0d with %h, expected SLVERR and zero", addr, resp,
                   value));
  end
  u_axil.write(addr, 32'hffff_ffff, 4'hf, resp);
  if (resp != 2'b10) fail($sformatf("write of 0x%04h answered %0d, expected SLVERR", addr, resp));
endtask

function automatic int kind_code(kind_e kind);
  int code;
  case (kind)
    KIND_RO:  code = dtm_header_access_code("RO");
    KIND_RO64: begin
      code = dtm_header_access_code("RO64");
      if (code < 0) code = dtm_header_access_code("RO");
    end
    KIND_TABLE: begin
      code = dtm_header_access_code("RW_TABLE");
      if (code < 0) code = dtm_header_access_code("RW");
    end
    KIND_RW, KIND_COMMIT: code = dtm_header_access_code("RW");
    KIND_W1C: code = dtm_header_access_code("RW1C");
    KIND_WO: begin
      code = dtm_header_access_code("WO");
      if (code < 0) code = dtm_header_access_code("RW");
    end
    default: begin
      code = dtm_header_access_code("WM");
      if (code < 0) code = dtm_header_access_code("RO");
    end
  endcase
  return code;
endfunction

task automatic test_map();
  logic        [31:0] value;
  logic        [31:0] pattern;
  logic        [31:0] expected;
  logic        [ 3:0] strb;
  logic        [ 1:0] resp;
  int                 header_count;
  int unsigned        matched;
  watchdog_limit = 2000000;
  map_build();

  // Reset values
  foreach (map_table[k]) begin
    if (map_table[k].known) map_expect(map_table[k], map_table[k].reset, "after reset");
  end

  // Access types and byte strobes, one register at a time, reset value back
  foreach (map_table[k]) begin
    map_entry_t entry;
    entry   = map_table[k];
    pattern = $urandom;
    case (entry.kind)
      KIND_RW, KIND_TABLE: begin
        u_axil.write_ok(entry.addr, pattern);
        map_expect(entry, pattern & entry.mask, "after a full write");
        strb     = 4'($urandom);
        value    = $urandom;
        expected = ((pattern & ~lane_mask(strb)) | (value & lane_mask(strb))) & entry.mask;
        u_axil.write(entry.addr, value, strb, resp);
        if (resp != 2'b00) fail($sformatf("%s strobed write answered %0d", entry.name, resp));
        map_expect(entry, expected, $sformatf("after a write with strobes %b", strb));
        u_axil.write_ok(entry.addr, entry.reset);
      end
      KIND_W1C: begin
        u_axil.write_ok(entry.addr, 32'hffff_ffff);
        map_expect(entry, 0, "after writing ones");
      end
      KIND_COMMIT: begin
        map_expect(entry, 0, "before a commit");
      end
      KIND_WO: begin
        u_axil.write_ok(entry.addr, pattern);
        map_expect(entry, 0, "after a write");
      end
      default: begin
        u_axil.write_ok(entry.addr, ~entry.reset);
        map_expect(entry, entry.reset, (entry.kind == KIND_WM) ? "after a watermark write" :
                                       "after a write to a read-only register");
      end
    endcase
  end

  // Commit of the restored values: reads as 0, and nothing changes
  u_axil.write_ok(REG_COMMIT, 1);
  expect_reg(REG_COMMIT, 0, 0, "COMMIT after a commit");

  // Unmapped and misaligned addresses
  begin
    logic [15:0] unmapped[$];
    unmapped = '{16'h002C, 16'h0034, 16'h003C, 16'h005C, 16'h00FC, 16'h010C,
                 16'(16'h0100 + 16'h10 * CLASSES), 16'(16'h0200 + 16'h10 * PGS), 16'h040C,
                 16'(16'h0400 + 16'h10 * P), 16'h060C, 16'h0680, 16'h103C,
                 16'(16'h1000 + 16'h40 * P), 16'h4600, 16'hC090, 16'hC0FC,
                 16'(32'hC000 + 32'h100 * P), 16'hFFFC};
    if (32'h8000 + 4 * CFG.mc_groups < 32'hC000) unmapped.push_back(16'(32'h8000 + 4 * CFG.mc_groups));
`ifdef DTM_TB_REDUCED
    unmapped.push_back(16'(16'h2000 + 16'h40 * Q));
    unmapped.push_back(16'(16'h4000 + 16'h20 * P));
    unmapped.push_back(16'(16'h4200 + 16'h20 * P));
    unmapped.push_back(16'(16'h4400 + 16'h20 * P));
`endif
    foreach (unmapped[k]) map_slverr(unmapped[k]);
    for (int k = 0; k < 12; k++) begin
      map_entry_t entry;
      entry = map_table[$urandom%map_table.size()];
      map_slverr(entry.addr | 16'(1 + $urandom % 3));
    end
    foreach (map_table[k]) begin
      if (map_table[k].known) map_expect(map_table[k], map_table[k].reset, "after SLVERR writes");
    end
  end

  // Read and write of one address accepted in the same cycle
  u_axil.random_order = 1'b0;
  u_axil.write_order  = 0;
  for (int k = 0; k < 8; k++) begin
    logic [31:0] previous;
    pattern = $urandom & 32'hffff;
    read_reg(REG_XON_HYST, previous);
    fork
      u_axil.read(REG_XON_HYST, value, resp);
      u_axil.write_ok(REG_XON_HYST, pattern);
    join
    if (u_axil.read_accept_cycle == u_axil.write_accept_cycle && value != previous) begin
      fail($sformatf("read in the cycle of a write returned %h, expected the old %h", value,
                     previous));
    end
  end
  u_axil.write_ok(REG_XON_HYST, 32);
  u_axil.random_order = 1'b1;

  // Software header through DPI-C. Its reset values are those of the full
  // build, and the reduced build is compared with its own values where the
  // header gives them.
  header_count = dtm_header_count();
  matched = 0;
  for (int i = 0; i < header_count; i++) begin
    int          index;
    string       name;
    int          build_value;
    int          build;
    logic [31:0] reset;
    logic [31:0] mask;
    name  = dtm_header_name(i);
    index = -1;
    foreach (map_table[k]) begin
      if (map_table[k].addr == 16'(dtm_header_offset(i))) index = k;
    end
    if (index < 0) fail($sformatf("header entry %s at 0x%04h is not in the register map", name,
                                  dtm_header_offset(i)));
    if (kind_code(map_table[index].kind) != dtm_header_access(i)) begin
      fail($sformatf("header entry %s has access code %0d, the map says %s", name,
                     dtm_header_access(i), map_table[index].kind.name()));
    end
    reset = dtm_header_reset(i);
    mask  = dtm_header_mask(i);
    build = dtm_header_build_value(name, (P != 16) ? 1 : 0, build_value);
    if (P != 16 && build == 1) reset = build_value;
    if (P != 16 && name inside {"PORT_CT[0]", "MC_GROUP[0]"}) mask = mask & 32'((64'd1 << P) - 1);
    if (map_table[index].known && !(P != 16 && build == 2) && reset != map_table[index].reset) begin
      fail($sformatf("header entry %s resets to %h, the map says %h", name, reset,
                     map_table[index].reset));
    end
    if (map_table[index].kind inside {KIND_RW, KIND_TABLE, KIND_W1C} &&
        mask != map_table[index].mask) begin
      fail($sformatf("header entry %s has writable mask %h, the map says %h", name, mask,
                     map_table[index].mask));
    end
    matched++;
  end
  if (header_count == 0) fail("register header table is empty");
  test_over = 1'b1;
  $display("INFO %s: %0d registers walked, %0d header entries matched", test_name,
           map_table.size(), matched);
  $display("TEST %s PASS", test_name);
  $finish;
endtask

// =============================================================================
// Multicast group frames back to back
// =============================================================================

// Both ports of every pair send bursts of one-beat and two-beat group frames
// with no idle cycle between them, mixed with unicast, so a group frame of one
// beat is directly followed by another group frame on the same pair. Every
// copy is decided by the reference model. The bursts are spaced so that
// nearly every copy is certain of admission, which lets a dropped group frame
// fail the test.
task automatic test_mc_group_b2b();
  localparam int unsigned GROUPS = 8;
  localparam int unsigned BURSTS = 60;
  int unsigned burst_gap;
  int unsigned certain;
  int unsigned either;
  watchdog_limit = 400000;
  drain_limit    = 100000;
`ifdef DTM_TB_REDUCED
  // The cells of every group frame stay in the band of the model until the
  // free walker may have returned them, which takes most of the reduced
  // shared pool at the thresholds' default shifts
  set_shared_size(900);
  set_desc_reserve(0);
  set_slice_desc_limit(400);
  set_port_desc_limit(200);
  for (int c = 0; c < CLASSES; c++) set_class(c, 1'b0, 1'b0, 0);
  for (int g = 0; g < PGS; g++) set_pg(g, 16, 0);
  burst_gap = 100;
`else
  burst_gap = 160;
`endif
  commit();

  // Pairs, single ports, random sets and all ports
  for (int m = 0; m < GROUPS; m++) begin
    logic [15:0] bitmap;
    case (m % 4)
      0: bitmap = 16'(3) << (2 * ($urandom % (P / 2)));
      1: bitmap = 16'(1) << ($urandom % P);
      2: bitmap = random_bitmap() | (16'(1) << ($urandom % P));
      default: bitmap = all_ports();
    endcase
    set_group(m, bitmap);
  end
  cycles(20);

  for (int burst = 0; burst < BURSTS; burst++) begin
    int unsigned length;
    length = 2 + $urandom % 5;
    for (int p = 0; p < P; p++) begin
      for (int k = 0; k < length; k++) begin
        frame_t frame;
        int unsigned roll;
        roll = $urandom % 8;
        if (k == 0 || roll < 4) begin
          frame = group_frame(p, $urandom % GROUPS, 1 + $urandom % BEAT_BYTES, $urandom % CLASSES,
                              $urandom % PGS);
        end else if (roll < 6) begin
          frame = group_frame(p, $urandom % GROUPS, BEAT_BYTES + 1 + $urandom % BEAT_BYTES,
                              $urandom % CLASSES, $urandom % PGS);
        end else begin
          frame = make_frame(p, $urandom % P, 1 + $urandom % 256, $urandom % CLASSES,
                             $urandom % PGS);
        end
        frame.gap = (k == 0) ? burst_gap : 0;
        send(frame);
      end
    end
  end
  wait_sources();

  certain = sb.verdicts[VERDICT_ADMIT];
  either  = sb.verdicts[VERDICT_EITHER];
  $display("INFO mc_group_b2b: %0d copies made, %0d certain of admission, %0d either way",
           sb.copies_made, certain, either);
  if (certain < sb.copies_made * 95 / 100) begin
    fail($sformatf("only %0d of %0d copies were certain of admission, too few to show a drop",
                   certain, sb.copies_made));
  end
  finish_pass($sformatf("%0d copies made", sb.copies_made));
endtask

`include "dtm_tb_tests_sched.svh"

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_test_qos(string name, output bit found);
  found = 1'b1;
  case (name)
    "regs":                test_map();
    "pfc_incast_64":       test_pfc_incast(64);
    "pfc_incast_129":      test_pfc_incast(129);
    "pfc_incast_jumbo":    test_pfc_incast(MAX_FRAME);
    "pfc_slice_incast":    test_pfc_slice_incast();
    "pfc_hysteresis":      test_pfc_hysteresis();
    "pfc_mixed":           test_pfc_mixed();
    "lossy_incast_partner": test_lossy_incast_partner();
    "lossless_drop":       test_lossless_drop();
    "wred_ecn":            test_wred_ecn();
    "shaper_max":          test_shaper_max();
    "shaper_min":          test_shaper_min();
    "shaper_change":       test_shaper_change();
    "commit_line_rate":    test_commit_line_rate();
    "dwrr_weights":        test_dwrr_weights();
    "strict_priority":     test_strict_priority();
    "dwrr_jumbo_quantum":  test_dwrr_jumbo_quantum();
    "shaper_min_backlogged": test_shaper_min_backlogged();
    "shaper_min_strict":   test_shaper_min_strict();
    "dwrr_weights_short":  test_dwrr_weights_short();
    "class_refill":        test_class_refill();
    "mc_group_b2b":        test_mc_group_b2b();
    "ecc":                 test_ecc();
    "counters":            test_counters();
    default:               run_test_mutant(name, found);
  endcase
endtask
