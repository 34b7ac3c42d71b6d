// =============================================================================
// dtm_tb_pkg.sv : testbench types, payload, reference model, scoreboard
// =============================================================================

package dtm_tb_pkg;

  import dtm_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned MAX_PORTS = 16;
  localparam int unsigned MAX_QUEUES = MAX_PORTS * CLASSES;
  localparam int unsigned WIRE_OVERHEAD = 20;
  localparam int unsigned RATE_100G_MILLI = 23452;
  localparam int unsigned BEAT_MILLI = 1000 * BEAT_BYTES;

  // Frames whose first beats fall within this many cycles may not see each
  // other's charges, because the admission counters lag by up to two cycles.
  localparam int unsigned CONCURRENT_CYCLES = 4;

  // Cells a busy egress port may have read ahead of the beats it has sent, so
  // their charges are already returned in the design but not in the model.
  localparam int unsigned EGRESS_AHEAD_CELLS = EGR_FIFO_CELLS + 8;
  localparam int unsigned EGRESS_AHEAD_DESCS = 4;

  // Discarded frames return their buffer cells through the free walker, at a
  // time the testbench cannot see. Their cells stay in the band this long.
  localparam int unsigned WALKER_WINDOW = 2048;

  // Frames of a class that may still start after its pause_rx bit rises.
  // A port holds up to six packets chosen and not yet started, and the frame
  // already in progress at the rise is not counted.
  localparam int unsigned PAUSE_LATE_STARTS = 6;

  // ---------------------------------------------------------------------------
  // Shared state
  // ---------------------------------------------------------------------------

  longint unsigned tb_cycle;
  string test_name = "none";
  bit test_over;

  // Per-port knobs and statistics of the stream models
  int unsigned src_rate_milli[MAX_PORTS];
  int unsigned src_inner_idle_pct[MAX_PORTS];
  bit src_junk_user[MAX_PORTS];
  bit src_active[MAX_PORTS];
  longint unsigned src_stall_cycles[MAX_PORTS];
  longint unsigned src_frames_sent[MAX_PORTS];
  longint unsigned src_window_milli[MAX_PORTS];
  int unsigned mac_rate_milli[MAX_PORTS];
  int unsigned mac_stall_pct[MAX_PORTS];
  int unsigned mac_pause_delay[MAX_PORTS];
  bit mac_hold[MAX_PORTS];
  bit mac_busy[MAX_PORTS];
  longint unsigned mac_frames[MAX_PORTS];
  longint unsigned mac_window_bytes[MAX_PORTS];
  longint unsigned window_start;
  longint unsigned window_end;

  function automatic void fail(string reason);
    if (!test_over) begin
      test_over = 1'b1;
      $display("TEST %s FAIL: %s", test_name, reason);
    end
    $fatal(1, "%s", reason);
  endfunction

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned       id;
    int unsigned       src;
    int unsigned       len;
    int unsigned       bytes;
    int unsigned       tc;
    int unsigned       pg;
    logic [DEST_W-1:0] dest;
    bit                mcast;
    bit                err;
    int unsigned       gap;
  } frame_t;

  typedef enum {
    VERDICT_ADMIT,
    VERDICT_EITHER,
    VERDICT_DROP,
    VERDICT_FIXED_DROP
  } verdict_e;

  int unsigned next_frame_id = 1;

  frame_t src_queue[MAX_PORTS][$];

  typedef struct {
    longint unsigned    cycle;
    logic [CLASSES-1:0] value;
  } pause_change_t;

  pause_change_t pause_plan[MAX_PORTS][$];

  // One interval in which a pause_rx bit was high at the MAC pin. The bit
  // rose after the edge of cycle rise and fell after the edge of cycle fall.
  typedef struct {
    longint unsigned rise;
    longint unsigned fall;
    bit              open;
    int unsigned     starts;
    string           start_cycles;
  } pause_span_t;

  function automatic void request_pause(int unsigned port, logic [CLASSES-1:0] value);
    pause_plan[port].push_back('{tb_cycle + mac_pause_delay[port], value});
  endfunction

  function automatic void default_knobs();
    for (int p = 0; p < MAX_PORTS; p++) begin
      src_rate_milli[p]     = RATE_100G_MILLI;
      src_inner_idle_pct[p] = 0;
      src_junk_user[p]      = 1'b0;
      mac_rate_milli[p]     = RATE_100G_MILLI;
      mac_stall_pct[p]      = 0;
      mac_pause_delay[p]    = 0;
      mac_hold[p]           = 1'b0;
    end
  endfunction

  function automatic void clear_stats();
    for (int p = 0; p < MAX_PORTS; p++) begin
      src_stall_cycles[p] = 0;
      src_frames_sent[p]  = 0;
      src_window_milli[p] = 0;
      mac_frames[p]       = 0;
      mac_window_bytes[p] = 0;
    end
  endfunction

  function automatic int unsigned cells_of(int unsigned len);
    return (len + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  function automatic int unsigned wire_milli(int unsigned bytes);
    return 1000 * (bytes + WIRE_OVERHEAD);
  endfunction

  // ---------------------------------------------------------------------------
  // Payload and signature
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] mix32(logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic logic [BEAT_W-1:0] payload_beat(int unsigned id, int unsigned beat);
    logic [BEAT_W-1:0] data;
    for (int w = 0; w < BEAT_W / 32; w++) begin
      data[32*w+:32] = mix32(id * 32'h9e3779b1 + beat * 8 + w);
    end
    return data;
  endfunction

  function automatic logic [BEAT_W-1:0] keep_mask(logic [KEEP_W-1:0] keep);
    logic [BEAT_W-1:0] mask;
    for (int b = 0; b < KEEP_W; b++) begin
      mask[8*b+:8] = {8{keep[b]}};
    end
    return mask;
  endfunction

  function automatic logic [63:0] fold_beat(logic [63:0] sig, logic [BEAT_W-1:0] data,
                                            logic [KEEP_W-1:0] keep);
    logic [BEAT_W-1:0] masked;
    masked = data & keep_mask(keep);
    for (int w = 0; w < BEAT_W / 64; w++) begin
      sig = (sig ^ masked[64*w+:64]) * 64'h0000_0100_0000_01b3;
      sig = sig ^ (sig >> 29);
    end
    return sig;
  endfunction

  localparam logic [63:0] SIG_SEED = 64'hcbf2_9ce4_8422_2325;

  function automatic logic [KEEP_W-1:0] last_keep(int unsigned bytes);
    int unsigned tail;
    tail = bytes % BEAT_BYTES;
    if (tail == 0) return '1;
    return KEEP_W'((64'd1 << tail) - 1);
  endfunction

  // ===========================================================================
  // Scoreboard and reference model
  // ===========================================================================

  typedef struct {
    frame_t          frame;
    logic [63:0]     sig;
    verdict_e        verdict;
    bit              charged;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
  } expect_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned     cells;
  } recent_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } range_t;

  class dtm_scoreboard;

    int unsigned            ports;
    int unsigned            banks;
    int unsigned            rows;
    int unsigned            lanes;
    int unsigned            lane_descs;

    // Configuration mirror
    int unsigned            shared_size;
    int unsigned            slice_desc_limit;
    int unsigned            pg_min              [        PGS];
    int unsigned            pg_dt               [        PGS];
    int unsigned            queue_dt            [    CLASSES];
    bit                     lossless            [    CLASSES];

    // Nominal admission counters
    int                     min_used            [  MAX_PORTS]          [      PGS];
    int                     shared_used         [  MAX_PORTS]          [      PGS];
    int                     shared_total;
    int                     queue_cells         [ MAX_QUEUES];
    int                     slice_descs         [MAX_PORTS/2];
    int                     held_cells;

    recent_t                recent              [          $];
    recent_t                walker              [          $];

    // Expected deliveries per ingress, egress and class
    expect_t                expected            [  MAX_PORTS]          [MAX_PORTS] [CLASSES] [$];
    int unsigned            pending             [  MAX_PORTS]          [  CLASSES];
    int unsigned            must_pending;
    int unsigned            either_pending;

    // Expected register counters
    longint unsigned        rx_pkts             [  MAX_PORTS];
    longint unsigned        rx_bytes            [  MAX_PORTS];
    range_t                 rx_drop             [  MAX_PORTS];
    range_t                 rx_err              [  MAX_PORTS];
    longint unsigned        drop_or_err         [  MAX_PORTS];
    longint unsigned        tx_pkts             [  MAX_PORTS];
    longint unsigned        tx_bytes            [  MAX_PORTS];
    range_t                 q_drop              [ MAX_QUEUES];

    // Pause state seen at pause_rx, kept through block resets
    bit                     paused              [  MAX_PORTS]          [  CLASSES];
    pause_span_t            pause_spans         [  MAX_PORTS]          [  CLASSES] [      $];

    // Statistics
    int unsigned            delivered;
    int unsigned            either_admitted;
    int unsigned            either_dropped;
    int unsigned            verdicts            [  verdict_e];
    logic            [63:0] seen_sigs[logic                    [63:0]];
    expect_t                stash[int unsigned];
    int unsigned            sig_where[logic                    [63:0]] [        $];

    // Ideal output-queued switch and measurement window
    real                    ideal_free_at       [  MAX_PORTS];
    real                    ideal_bytes         [  MAX_PORTS];
    real                    rate_milli;

    function new(int unsigned ports, int unsigned banks, int unsigned rows, int unsigned lanes,
                 int unsigned lane_descs);
      this.ports      = ports;
      this.banks      = banks;
      this.rows       = rows;
      this.lanes      = lanes;
      this.lane_descs = lane_descs;
      rate_milli      = real'(RATE_100G_MILLI);
      reset_config();
      reset_state();
    endfunction

    // -------------------------------------------------------------------------
    // Reset
    // -------------------------------------------------------------------------

    function void reset_config();
      shared_size      = banks * rows - ports * MAX_CELLS - PGS * 16 * ports;
      slice_desc_limit = lanes * (lane_descs - 16);
      for (int g = 0; g < PGS; g++) begin
        pg_min[g] = 16;
        pg_dt[g]  = 1;
      end
      for (int c = 0; c < CLASSES; c++) begin
        queue_dt[c] = 1;
        lossless[c] = 1'b0;
      end
    endfunction

    function void reset_state();
      for (int i = 0; i < MAX_PORTS; i++) begin
        for (int g = 0; g < PGS; g++) begin
          min_used[i][g]    = 0;
          shared_used[i][g] = 0;
        end
        for (int e = 0; e < MAX_PORTS; e++) begin
          for (int c = 0; c < CLASSES; c++) expected[i][e][c].delete();
        end
        for (int c = 0; c < CLASSES; c++) pending[i][c] = 0;
        rx_pkts[i]     = 0;
        rx_bytes[i]    = 0;
        rx_drop[i]     = '{0, 0};
        rx_err[i]      = '{0, 0};
        drop_or_err[i] = 0;
        tx_pkts[i]     = 0;
        tx_bytes[i]    = 0;
      end
      for (int q = 0; q < MAX_QUEUES; q++) begin
        queue_cells[q] = 0;
        q_drop[q]      = '{0, 0};
      end
      for (int s = 0; s < MAX_PORTS / 2; s++) slice_descs[s] = 0;
      shared_total   = 0;
      held_cells     = 0;
      must_pending   = 0;
      either_pending = 0;
      recent.delete();
      walker.delete();
      stash.delete();
      sig_where.delete();
    endfunction

    // -------------------------------------------------------------------------
    // Admission rules
    // -------------------------------------------------------------------------

    function int unsigned port_of(logic [DEST_W-1:0] dest);
      for (int p = 0; p < ports; p++) begin
        if (dest[p]) return p;
      end
      return 0;
    endfunction

    function int unsigned active_egress_ports();
      int unsigned count = 0;
      for (int p = 0; p < ports; p++) begin
        for (int c = 0; c < CLASSES; c++) begin
          if (pending[p][c] != 0 && !paused[p][c]) begin
            count++;
            break;
          end
        end
      end
      return count;
    endfunction

    function void age_bands();
      while (recent.size() != 0 && recent[0].cycle + CONCURRENT_CYCLES <= tb_cycle) begin
        void'(recent.pop_front());
      end
      while (walker.size() != 0 && walker[0].cycle + WALKER_WINDOW <= tb_cycle) begin
        void'(walker.pop_front());
      end
    endfunction

    static function int clip(int value);
      return (value < 0) ? 0 : value;
    endfunction

    // Section 6 rules with every counter moved by delta cells (descriptors by
    // desc_delta). A positive delta gives the strictest view, a negative one
    // the most lenient.
    function bit fits(frame_t frame, int delta, int desc_delta, output bit by_min);
      int unsigned n;
      int unsigned dst;
      int          free_cells;
      int unsigned q;
      n      = cells_of(frame.len);
      dst    = port_of(frame.dest);
      q      = CLASSES * dst + frame.tc;
      by_min = 1'b0;
      if (clip(min_used[frame.src][frame.pg] + delta) + n <= pg_min[frame.pg]) begin
        by_min = 1'b1;
        return 1'b1;
      end
      free_cells = int'(shared_size) - clip(shared_total + delta);
      if (free_cells < 0) return 1'b0;
      if (clip(
              shared_used[frame.src][frame.pg] + delta
          ) + n > (free_cells >> pg_dt[frame.pg])) begin
        return 1'b0;
      end
      if (!lossless[frame.tc]) begin
        if (clip(queue_cells[q] + delta) + n > (free_cells >> queue_dt[frame.tc])) return 1'b0;
        if (clip(slice_descs[dst/2] + desc_delta) + 1 > slice_desc_limit) return 1'b0;
      end
      return 1'b1;
    endfunction

    function void charge(frame_t frame, bit by_min);
      int unsigned n;
      int unsigned dst;
      n   = cells_of(frame.len);
      dst = port_of(frame.dest);
      if (by_min) begin
        min_used[frame.src][frame.pg] += n;
      end else begin
        shared_used[frame.src][frame.pg] += n;
        shared_total += n;
      end
      queue_cells[CLASSES*dst+frame.tc] += n;
      slice_descs[dst/2] += 1;
      held_cells += n;
    endfunction

    function void release_group(int unsigned src, int unsigned pg, int unsigned n);
      int unsigned from_shared;
      from_shared = (shared_used[src][pg] < n) ? shared_used[src][pg] : n;
      shared_used[src][pg] -= from_shared;
      shared_total -= from_shared;
      min_used[src][pg] -= n - from_shared;
      if (min_used[src][pg] < 0) fail($sformatf("model min_used[%0d][%0d] negative", src, pg));
    endfunction

    function void release_frame(frame_t frame);
      int unsigned n;
      int unsigned dst;
      n   = cells_of(frame.len);
      dst = port_of(frame.dest);
      release_group(frame.src, frame.pg, n);
      queue_cells[CLASSES*dst+frame.tc] -= n;
      slice_descs[dst/2] -= 1;
      held_cells -= n;
    endfunction

    // Verdict at the first beat, before the frame is charged
    function verdict_e decide(frame_t frame, output bit nominal, output bit by_min);
      logic        [DEST_W-1:0] targets;
      int                       band;
      int                       desc_band;
      int unsigned              active;
      bit                       unused_min;
      targets = frame.dest & DEST_W'((64'd1 << ports) - 1);
      nominal = 1'b0;
      by_min  = 1'b0;
      if (frame.len == 0 || frame.len > MAX_FRAME) return VERDICT_FIXED_DROP;
      if (frame.mcast || $countones(targets) > 1) return VERDICT_FIXED_DROP;
      if (targets == '0) return VERDICT_FIXED_DROP;

      age_bands();
      active    = active_egress_ports();
      band      = int'(active * EGRESS_AHEAD_CELLS);
      desc_band = int'(active * EGRESS_AHEAD_DESCS + recent.size());
      foreach (recent[k]) band += int'(recent[k].cells);
      foreach (walker[k]) band += int'(walker[k].cells);

      nominal = fits(frame, 0, 0, by_min);
      if (fits(frame, band, desc_band, unused_min)) return VERDICT_ADMIT;
      if (!fits(frame, -band, -desc_band, unused_min)) return VERDICT_DROP;
      return VERDICT_EITHER;
    endfunction

    // -------------------------------------------------------------------------
    // Events from the source models
    // -------------------------------------------------------------------------

    // First beat accepted: decide, charge and queue the expectation
    function void first_beat(frame_t frame);
      expect_t  entry;
      bit       nominal;
      bit       by_min;
      verdict_e verdict;
      verdict = decide(frame, nominal, by_min);
      verdicts[verdict]++;
      entry.frame       = frame;
      entry.sig         = '0;
      entry.verdict     = verdict;
      entry.charged     = 1'b0;
      entry.first_cycle = tb_cycle;
      entry.last_cycle  = 0;
      if (verdict == VERDICT_FIXED_DROP) begin
        stash[frame.id] = entry;
        return;
      end
      if (verdict == VERDICT_ADMIT || (verdict == VERDICT_EITHER && nominal)) begin
        charge(frame, by_min);
        entry.charged = 1'b1;
        recent.push_back('{tb_cycle, cells_of(frame.len)});
      end
      stash[frame.id] = entry;
    endfunction

    // Last beat accepted: settle the outcome of the frame
    function void last_beat(frame_t frame, logic [63:0] sig);
      expect_t     entry;
      int unsigned dst;
      int unsigned q;
      bit          bad;
      if (!stash.exists(frame.id))
        fail($sformatf("frame %0d ended without a first beat", frame.id));
      entry = stash[frame.id];
      stash.delete(frame.id);
      entry.sig        = sig;
      entry.last_cycle = tb_cycle;
      dst              = port_of(frame.dest);
      q                = CLASSES * dst + frame.tc;
      bad              = frame.err || frame.bytes != frame.len;
      rx_pkts[frame.src]++;
      rx_bytes[frame.src] += frame.bytes;

      case (entry.verdict)
        VERDICT_FIXED_DROP: begin
          count_drop(frame.src);
        end
        VERDICT_DROP: begin
          count_drop(frame.src);
          q_drop[q].lo++;
          q_drop[q].hi++;
        end
        VERDICT_ADMIT, VERDICT_EITHER: begin
          if (bad) begin
            drop_or_err[frame.src]++;
            rx_err[frame.src].hi++;
            if (entry.verdict == VERDICT_ADMIT) begin
              rx_err[frame.src].lo++;
            end else begin
              rx_drop[frame.src].hi++;
              q_drop[q].hi++;
            end
            if (entry.charged) begin
              release_frame(frame);
              walker.push_back('{tb_cycle, cells_of(frame.len)});
            end
          end else begin
            expected[frame.src][dst][frame.tc].push_back(entry);
            sig_where[sig].push_back(location(entry));
            pending[dst][frame.tc]++;
            if (entry.verdict == VERDICT_ADMIT) must_pending++;
            else either_pending++;
            ideal_add(dst, frame.len, tb_cycle);
          end
        end
        default: ;
      endcase
    endfunction

    function void count_drop(int unsigned src);
      rx_drop[src].lo++;
      rx_drop[src].hi++;
      drop_or_err[src]++;
    endfunction

    // An either-way frame the design did not deliver
    function void resolve_dropped(expect_t entry);
      int unsigned dst;
      dst = port_of(entry.frame.dest);
      count_drop(entry.frame.src);
      q_drop[CLASSES*dst+entry.frame.tc].lo++;
      q_drop[CLASSES*dst+entry.frame.tc].hi++;
      unindex(entry);
      either_dropped++;
      either_pending--;
      pending[dst][entry.frame.tc]--;
      if (entry.charged) release_frame(entry.frame);
    endfunction

    // -------------------------------------------------------------------------
    // Delivery from the MAC models
    // -------------------------------------------------------------------------

    // Returns the class of the matched frame. Earlier frames of the same
    // ingress, egress and class may be skipped only when they were either-way.
    function int unsigned delivered_frame(int unsigned port, logic [63:0] sig, int unsigned bytes,
                                          longint unsigned first_beat_cycle);
      int      found_src;
      int      found_tc;
      int      found_index;
      expect_t entry;
      found_src = -1;
      if (sig_where.exists(sig)) begin
        foreach (sig_where[sig][w]) begin
          int unsigned i;
          int unsigned e;
          int unsigned c;
          i = sig_where[sig][w] >> 16;
          e = (sig_where[sig][w] >> 8) & 8'hff;
          c = sig_where[sig][w] & 8'hff;
          if (e != port) continue;
          foreach (expected[i][e][c][k]) begin
            if (expected[i][e][c][k].sig == sig && expected[i][e][c][k].frame.bytes == bytes) begin
              found_src   = i;
              found_tc    = c;
              found_index = k;
              break;
            end
            if (expected[i][e][c][k].verdict == VERDICT_ADMIT) break;
          end
          if (found_src >= 0) break;
        end
      end
      if (found_src < 0) fail(explain_unmatched(port, sig, bytes));

      for (int k = 0; k < found_index; k++) begin
        resolve_dropped(expected[found_src][port][found_tc].pop_front());
      end
      entry = expected[found_src][port][found_tc].pop_front();
      unindex(entry);
      pending[port][found_tc]--;
      if (entry.verdict == VERDICT_ADMIT) begin
        must_pending--;
      end else begin
        either_pending--;
        either_admitted++;
      end
      if (entry.charged) release_frame(entry.frame);
      seen_sigs[sig] = sig;
      tx_pkts[port]++;
      tx_bytes[port] += bytes;
      delivered++;
      note_start(port, found_tc, first_beat_cycle);
      return found_tc;
    endfunction

    function int unsigned location(expect_t entry);
      return (entry.frame.src << 16) | (port_of(entry.frame.dest) << 8) | entry.frame.tc;
    endfunction

    function void unindex(expect_t entry);
      int unsigned where;
      where = location(entry);
      foreach (sig_where[entry.sig][w]) begin
        if (sig_where[entry.sig][w] == where) begin
          sig_where[entry.sig].delete(w);
          break;
        end
      end
      if (sig_where[entry.sig].size() == 0) sig_where.delete(entry.sig);
    endfunction

    function string explain_unmatched(int unsigned port, logic [63:0] sig, int unsigned bytes);
      if (seen_sigs.exists(sig)) begin
        return $sformatf("port %0d delivered a frame twice (%0d bytes)", port, bytes);
      end
      for (int i = 0; i < ports; i++) begin
        for (int e = 0; e < ports; e++) begin
          for (int c = 0; c < CLASSES; c++) begin
            foreach (expected[i][e][c][k]) begin
              if (expected[i][e][c][k].sig == sig) begin
                if (e != port) begin
                  return $sformatf(
                      "frame %0d for port %0d delivered on port %0d",
                      expected[i][e][c][k].frame.id,
                      e,
                      port
                  );
                end
                return $sformatf(
                    "frame %0d (ingress %0d class %0d) delivered out of order on port %0d",
                    expected[i][e][c][k].frame.id,
                    i,
                    c,
                    port
                );
              end
            end
          end
        end
      end
      foreach (stash[id]) begin
        if (stash[id].sig == sig) return $sformatf("frame %0d delivered before its last beat", id);
      end
      return $sformatf(
          "port %0d delivered an unknown or corrupted frame of %0d bytes", port, bytes
      );
    endfunction

    // -------------------------------------------------------------------------
    // Pause bound
    // -------------------------------------------------------------------------

    function void set_pause(int unsigned port, logic [CLASSES-1:0] value);
      for (int c = 0; c < CLASSES; c++) begin
        if (value[c] && !paused[port][c]) begin
          pause_spans[port][c].push_back('{tb_cycle, 0, 1'b1, 0, ""});
        end else if (!value[c] && paused[port][c]) begin
          pause_spans[port][c][$].fall = tb_cycle;
          pause_spans[port][c][$].open = 1'b0;
        end
        paused[port][c] = value[c];
      end
    endfunction

    // A start is late when the first beat is transferred at an edge after
    // the rise, up to and including the edge at which the bit falls. A first
    // beat taken at the edge of the rise belongs to the frame in progress.
    function void note_start(int unsigned port, int unsigned tc, longint unsigned first_beat_cycle);
      for (int k = pause_spans[port][tc].size() - 1; k >= 0; k--) begin
        pause_span_t span;
        span = pause_spans[port][tc][k];
        if (first_beat_cycle <= span.rise) continue;
        if (!span.open && first_beat_cycle > span.fall) return;
        span.starts++;
        span.start_cycles = {span.start_cycles, $sformatf(" %0d", first_beat_cycle)};
        pause_spans[port][tc][k] = span;
        if (span.starts > PAUSE_LATE_STARTS) begin
          fail($sformatf(
               "port %0d class %0d started %0d frames after pause_rx rose at cycle %0d, at cycles%s",
               port,
               tc,
               span.starts,
               span.rise,
               span.start_cycles
               ));
        end
        return;
      end
    endfunction

    // Late starts in the latest pause interval of a class
    function int unsigned latest_late_starts(int unsigned port, int unsigned tc);
      if (pause_spans[port][tc].size() == 0) return 0;
      return pause_spans[port][tc][$].starts;
    endfunction

    function int unsigned most_late_starts();
      int unsigned most;
      most = 0;
      for (int p = 0; p < MAX_PORTS; p++) begin
        for (int c = 0; c < CLASSES; c++) begin
          foreach (pause_spans[p][c][k]) begin
            if (pause_spans[p][c][k].starts > most) most = pause_spans[p][c][k].starts;
          end
        end
      end
      return most;
    endfunction

    // -------------------------------------------------------------------------
    // Ideal output-queued switch
    // -------------------------------------------------------------------------

    function void reset_ideal();
      for (int p = 0; p < MAX_PORTS; p++) begin
        ideal_free_at[p] = 0.0;
        ideal_bytes[p]   = 0.0;
      end
    endfunction

    // Store-and-forward: the frame may start on the wire at its last beat
    function void ideal_add(int unsigned port, int unsigned len, longint unsigned arrival);
      real start;
      real finish;
      real duration;
      real overlap_start;
      real overlap_end;
      duration = real'(wire_milli(len)) / rate_milli;
      start = (real'(arrival) > ideal_free_at[port]) ? real'(arrival) : ideal_free_at[port];
      finish = start + duration;
      ideal_free_at[port] = finish;
      overlap_start = (start > real'(window_start)) ? start : real'(window_start);
      overlap_end = (finish < real'(window_end)) ? finish : real'(window_end);
      if (overlap_end > overlap_start) begin
        ideal_bytes[port] += real'(len) * (overlap_end - overlap_start) / duration;
      end
    endfunction

    // -------------------------------------------------------------------------
    // End of test
    // -------------------------------------------------------------------------

    function void resolve_remaining();
      for (int i = 0; i < ports; i++) begin
        for (int e = 0; e < ports; e++) begin
          for (int c = 0; c < CLASSES; c++) begin
            while (expected[i][e][c].size() != 0) begin
              if (expected[i][e][c][0].verdict == VERDICT_ADMIT) begin
                fail($sformatf(
                     "frame %0d from port %0d to port %0d class %0d was never delivered",
                     expected[i][e][c][0].frame.id,
                     i,
                     e,
                     c
                     ));
              end
              resolve_dropped(expected[i][e][c].pop_front());
            end
          end
        end
      end
    endfunction

    function int unsigned free_cells_expected();
      return banks * rows - held_cells;
    endfunction

  endclass

  dtm_scoreboard sb;

endpackage
