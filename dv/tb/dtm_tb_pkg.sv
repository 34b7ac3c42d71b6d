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

  // Descriptors a busy egress port may have returned for frames the sink has
  // not yet seen end, because the design returns a descriptor when its packet
  // is chosen. They are the chosen packets not yet started, the frame in
  // progress, and the three packets the port can choose between a first beat
  // and its decision six or seven cycles later.
  localparam int unsigned EGRESS_HELD_DESCS = PAUSE_LATE_STARTS + 1 + 3;

  // Descriptors a port may have returned for packets chosen and not yet
  // ended on the wire: the chosen packets not yet started and the frame in
  // progress. The descriptor check at delivery counts from the wire, so it
  // needs no margin for the cycles between a first beat and its decision.
  localparam int unsigned EGRESS_CHOSEN_DESCS = PAUSE_LATE_STARTS + 1;

  // A decision follows its first beat by six or seven cycles
  localparam int unsigned DECISION_CYCLES = 8;

  // Deliveries kept per port for the descriptor check. A longer history
  // could only raise the count, so dropping the oldest keeps it a bound.
  localparam int unsigned DONE_LOG_DEPTH = 4096;

  // Group-table writes answered this soon after a first beat may be seen
  localparam int unsigned GROUP_WINDOW = 8;

  // XOFF of a group may stay high this long after its class turns lossy
  localparam int unsigned XOFF_FALL_CYCLES = 20;

  localparam int unsigned XON_HYST_RESET = 32;

  // Speed codes of PORT_CFG in bytes per 1,000 cycles
  localparam int unsigned SPEED_MILLI[4] = '{23452, 11726, 5863, 2345};

  // A throughput window lags the ideal switch by at most the first-beat
  // latency of the block and one frame in progress at its end
  localparam int unsigned PERF_LATENCY_CYCLES = 48;

  // Drop reasons of the Q_DROP_* counters, in register order
  localparam int unsigned REASON_SHARED = 0;
  localparam int unsigned REASON_QUEUE = 1;
  localparam int unsigned REASON_DESC = 2;
  localparam int unsigned REASON_WRED = 3;
  localparam int unsigned REASON_LOSSLESS = 4;
  localparam int unsigned REASONS = 5;
  localparam string REASON_NAMES[REASONS] = '{"SHARED", "QUEUE", "DESC", "WRED", "LOSSLESS"};

  // ---------------------------------------------------------------------------
  // Reset values of each build
  // ---------------------------------------------------------------------------

  // Figures of the interface specification, Section 10.4, for the admission
  // registers whose reset value depends on the build
  typedef struct {
    int unsigned shared_size;
    int unsigned desc_reserve;
    int unsigned slice_desc_limit;
    int unsigned port_desc_limit;
    int unsigned pg_min;
    int unsigned pg_dt;
    int unsigned pg_xoff;
    int unsigned pg_headroom;
  } reset_values_t;

  localparam reset_values_t FULL_RESET = '{
      shared_size: 29568,
      desc_reserve: 9824,
      slice_desc_limit: 6432,
      port_desc_limit: 3216,
      pg_min: 16,
      pg_dt: 1,
      pg_xoff: 1024,
      pg_headroom: 420
  };

  localparam reset_values_t REDUCED_RESET = '{
      shared_size: 672,
      desc_reserve: 288,
      slice_desc_limit: 96,
      port_desc_limit: 48,
      pg_min: 2,
      pg_dt: 1,
      pg_xoff: 128,
      pg_headroom: 420
  };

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
  longint unsigned mac_flagged[MAX_PORTS];
  longint unsigned mac_window_bytes[MAX_PORTS];
  longint unsigned window_start;
  longint unsigned window_end;

  // First payload word of the frame on each egress port, set at the falling
  // edge before its first beat is taken
  logic [31:0] egress_head_word[MAX_PORTS];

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

  // stall_cycles idle cycles are inserted before beat stall_beat. A frame
  // with head_beats set sends that many beats back to back and every later
  // beat n at n beat times of the source rate after its first, rounded down.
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
    int unsigned       stall_beat;
    int unsigned       stall_cycles;
    int unsigned       head_beats;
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
      mac_flagged[p]      = 0;
      mac_window_bytes[p] = 0;
    end
  endfunction

  function automatic int unsigned cells_of(int unsigned len);
    return (len + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  function automatic int unsigned wire_milli(int unsigned bytes);
    return 1000 * (bytes + WIRE_OVERHEAD);
  endfunction

  // Pass margin of a throughput figure in percent, for the longest frame of
  // the traffic and a window of the given cycles at 100 Gb/s
  function automatic real perf_margin_pct(int unsigned max_len, longint unsigned window);
    real frame_cycles;
    frame_cycles = real'(wire_milli(max_len)) / real'(RATE_100G_MILLI);
    return 100.0 * (real'(PERF_LATENCY_CYCLES) + frame_cycles) / real'(window);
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

  // First word of the first beat, payload_beat(id, 0)[31:0]
  function automatic logic [31:0] head_word_of(int unsigned id);
    return mix32(id * 32'h9e3779b1);
  endfunction

  function automatic logic [KEEP_W-1:0] last_keep(int unsigned bytes);
    int unsigned tail;
    tail = bytes % BEAT_BYTES;
    if (tail == 0) return '1;
    return KEEP_W'((64'd1 << tail) - 1);
  endfunction

  // ===========================================================================
  // Scoreboard and reference model
  // ===========================================================================

  // Configuration of the model, one shadow and one active copy
  typedef struct {
    int unsigned shared_size;
    int unsigned slice_desc_limit;
    int unsigned port_desc_limit;
    int unsigned desc_reserve;
    int unsigned egr_start;
    int unsigned pg_min        [PGS];
    int unsigned pg_dt         [PGS];
    int unsigned pg_headroom   [PGS];
    int unsigned pg_xoff       [PGS];
    int unsigned xon_hyst;
    int unsigned queue_dt      [CLASSES];
    bit          lossless      [CLASSES];
    bit          ecn           [CLASSES];
    int unsigned wred_min      [CLASSES];
    int unsigned wred_max      [CLASSES];
    int unsigned speed         [MAX_PORTS];
    logic [15:0] port_ct       [MAX_PORTS];
    int unsigned port_ct_start [MAX_PORTS];
  } model_cfg_t;

  // One copy of a frame toward one egress port
  typedef struct {
    frame_t          frame;
    int unsigned     port;
    logic [63:0]     sig;
    verdict_e        verdict;
    bit              charged;
    bit              ct;
    bit              bad;
    bit              optional;
    bit              loose;
    bit              ecn_possible;
    bit              lossy;
    bit              desc_limited;
    int unsigned     port_limit;
    int unsigned     slice_limit;
    int unsigned     reasons;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    int              decided_queue_cells;
    int              decided_port_descs;
    int              decided_band;
    int              decided_desc_band;
    longint unsigned seq;
  } expect_t;

  // Per-frame record, alive until its last copy is resolved
  typedef struct {
    frame_t          frame;
    int unsigned     cells;
    int unsigned     rule;
    bit              fixed_drop;
    bit              group_charged;
    bit              any_admit;
    bit              gappy;
    bit              ct;
    bit              loose_group;
    int unsigned     open_copies;
    int unsigned     delivered;
    int              ecn_seen;
    logic [15:0]     targets;
    logic [15:0]     optional;
    longint unsigned first_cycle;
    expect_t         copies[$];
  } frame_rec_t;

  // A frame seen on the wire and the copies it may be. A frame without the
  // error flag is open only when its signature fits several flows.
  typedef struct {
    int unsigned     port;
    int unsigned     bytes;
    bit              good;
    bit              ecn;
    longint unsigned order;
    longint unsigned first_beat_cycle;
    longint unsigned present_cycle;
    longint unsigned done_cycle;
    expect_t         options[$];
  } flag_rec_t;

  localparam int unsigned FLAG_SEARCH_LIMIT = 1000000;

  // Pairings of undecided deliveries played out at one settlement, and
  // combinations kept over the settlements of a test. A test that needs more
  // fails rather than pass on a partial search.
  localparam int unsigned PAIRING_TRIALS = 64;
  localparam int unsigned PAIRING_LIMIT = 256;

  localparam int unsigned RULE_NONE = 0;
  localparam int unsigned RULE_MIN = 1;
  localparam int unsigned RULE_SHARED = 2;
  localparam int unsigned RULE_HEADROOM = 3;

  typedef struct {
    longint unsigned cycle;
    int unsigned     cells;
    int unsigned     descs;
  } recent_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } range_t;

  typedef struct {
    longint unsigned first_cycle;
    longint unsigned done_cycle;
    longint unsigned present_cycle;
    longint unsigned queued_cycle;
  } done_t;

  // Counters as read over AXI4-Lite at the end of a test
  typedef struct {
    longint unsigned rx_pkts          [MAX_PORTS];
    longint unsigned rx_bytes         [MAX_PORTS];
    longint unsigned rx_drop          [MAX_PORTS];
    longint unsigned rx_err           [MAX_PORTS];
    longint unsigned tx_pkts          [MAX_PORTS];
    longint unsigned tx_bytes         [MAX_PORTS];
    longint unsigned tx_err           [MAX_PORTS];
    longint unsigned tx_underrun      [MAX_PORTS];
    longint unsigned tx_discard       [MAX_PORTS];
    longint unsigned pg_lossless_drop [MAX_PORTS][PGS];
    longint unsigned q_enq_pkts       [MAX_QUEUES];
    longint unsigned q_enq_bytes      [MAX_QUEUES];
    longint unsigned q_deq_pkts       [MAX_QUEUES];
    longint unsigned q_deq_bytes      [MAX_QUEUES];
    longint unsigned q_drop           [MAX_QUEUES][REASONS];
    longint unsigned q_ecn            [MAX_QUEUES];
  } counter_read_t;

  // One pairing of undecided deliveries, as offsets of the counter bounds
  // from those of the first pairing, by position in the counter list
  typedef struct {
    longint lo[int unsigned];
    longint hi[int unsigned];
  } pairing_shift_t;

  typedef struct {int choice[$];} solution_t;

  typedef struct {
    longint unsigned first_cycle;
    longint unsigned present_cycle;
    int unsigned     port;
    int unsigned     src;
    int unsigned     id;
    bit              ct;
  } latency_t;

  // A frame held by the ideal switch until it has left the wire
  typedef struct {
    real         finish;
    int unsigned cells;
  } ideal_frame_t;

  // Decision of one view of the admission rules
  typedef struct {
    int unsigned rule;
    logic [15:0] admitted;
    int unsigned reason [MAX_PORTS];
  } decision_t;

  typedef enum {
    XOFF_LOW,
    XOFF_HIGH,
    XOFF_HOLD
  } xoff_expect_e;

  class dtm_scoreboard;

    int unsigned            ports;
    int unsigned            banks;
    int unsigned            rows;
    int unsigned            lanes;
    int unsigned            lane_descs;
    int unsigned            groups;

    // Configuration mirror
    reset_values_t          defaults;
    model_cfg_t             shadow;
    model_cfg_t             act;
    longint unsigned        lossy_since         [    CLASSES];

    // Multicast group table, written by the tests, kept through resets
    logic            [15:0] group_entry         [int unsigned];
    longint unsigned        group_written       [int unsigned];
    longint unsigned        group_used          [int unsigned];

    // Nominal admission counters
    int                     min_used            [  MAX_PORTS]          [      PGS];
    int                     shared_used         [  MAX_PORTS]          [      PGS];
    int                     headroom_used       [  MAX_PORTS]          [      PGS];
    int                     shared_total;
    int                     queue_cells         [ MAX_QUEUES];
    int                     queue_peak          [ MAX_QUEUES];
    int                     either_queue_cells  [ MAX_QUEUES];
    int                     slice_descs         [MAX_PORTS/2];
    int                     port_descs          [  MAX_PORTS];
    int                     held_cells;
    int                     limbo_cells;
    int                     limbo_descs;

    recent_t                recent              [          $];
    recent_t                walker              [          $];

    // Expected deliveries per ingress, egress and class
    expect_t                expected            [  MAX_PORTS]          [MAX_PORTS] [CLASSES] [$];
    frame_rec_t             frames              [int unsigned];
    int                     unsure_cells;
    int                     unsure_descs;

    // Flagged frames not yet tied to one copy, and the copies they skipped
    flag_rec_t              open_flags          [          $];
    expect_t                parked              [          $];
    bit                     loose_fate          [longint unsigned];

    // Queues and ingress ports whose count of sent copies differs between
    // the assignments of the open deliveries, and the reasons they may use
    bit                     queue_varies        [    int unsigned];
    bit                     src_varies          [    int unsigned];
    int unsigned            loose_reasons       [    int unsigned];
    bit                     solve_queue_varies  [    int unsigned];
    bit                     solve_src_varies    [    int unsigned];
    longint unsigned        copy_seq;
    longint unsigned        flag_order;
    int                     solution_first      [          $];
    bit                     option_ok           [int unsigned];
    int unsigned            copy_uses           [longint unsigned];

    // Pairings of the deliveries left undecided at the end of traffic. A
    // trial copy of the model plays one of them out and keeps its failures.
    pairing_shift_t         pairings            [          $];
    solution_t              solution_list       [          $];
    bit                     solution_keys       [     string];
    bit                     collect_solutions;
    bit                     trial;
    string                  trial_error;

    // Frames whose copies may carry the error flag, by their head word
    int unsigned            flag_head_id        [logic [31:0]];

    // Every open frame of 4 bytes or more, by its head word
    int unsigned            open_head_id        [logic [31:0]];

    // Charges the design may hold and the model does not: either-way
    // decisions the nominal view refused
    int                     loose_group_cells   [  MAX_PORTS]          [      PGS];
    int                     loose_total_cells;
    int                     loose_queue_cells   [ MAX_QUEUES];
    int                     loose_slice_descs   [MAX_PORTS/2];
    int                     loose_port_descs    [  MAX_PORTS];
    int unsigned            pending             [  MAX_PORTS]          [  CLASSES];
    int unsigned            must_pending;
    int unsigned            must_copies;

    // Lossy copies the design holds for certain: admitted ones still
    // expected, by first-beat cycle, and the latest ones delivered
    int unsigned            admit_open          [  MAX_PORTS]          [longint unsigned];
    int unsigned            admit_open_total    [  MAX_PORTS];
    done_t                  done_log            [  MAX_PORTS]          [$];
    longint unsigned        wire_starts         [  MAX_PORTS]          [$];
    int unsigned            ahead_descs         [  MAX_PORTS];
    int unsigned            chosen_descs        [  MAX_PORTS];
    int unsigned            either_pending;

    // Expected register counters
    longint unsigned        rx_pkts             [  MAX_PORTS];
    longint unsigned        rx_bytes            [  MAX_PORTS];
    range_t                 rx_drop             [  MAX_PORTS];
    range_t                 rx_err              [  MAX_PORTS];
    range_t                 rx_drop_err         [  MAX_PORTS];
    longint unsigned        tx_pkts             [  MAX_PORTS];
    range_t                 tx_bytes            [  MAX_PORTS];
    longint unsigned        tx_err              [  MAX_PORTS];
    range_t                 tx_underrun         [  MAX_PORTS];
    range_t                 tx_discard          [  MAX_PORTS];
    longint unsigned        bad_ct_copies       [  MAX_PORTS];
    range_t                 q_drop              [ MAX_QUEUES]          [  REASONS];
    range_t                 q_drop_total        [ MAX_QUEUES];
    range_t                 q_enq_pkts          [ MAX_QUEUES];
    range_t                 q_enq_bytes         [ MAX_QUEUES];
    range_t                 q_deq_pkts          [ MAX_QUEUES];
    range_t                 q_deq_bytes         [ MAX_QUEUES];
    range_t                 q_ecn               [ MAX_QUEUES];
    range_t                 pg_lossless_drop    [  MAX_PORTS]          [      PGS];

    // Pause state seen at pause_rx, kept through block resets
    bit                     paused              [  MAX_PORTS]          [  CLASSES];
    pause_span_t            pause_spans         [  MAX_PORTS]          [  CLASSES] [      $];

    // Statistics
    int unsigned            delivered;
    int unsigned            flagged;
    int unsigned            either_admitted;
    int unsigned            either_dropped;
    int unsigned            verdicts            [  verdict_e];
    int unsigned            copies_made;
    int unsigned            ct_copies;
    logic            [63:0] seen_sigs[logic                    [63:0]];
    int unsigned            refused_sigs[logic                 [63:0]];
    string                  refused_why [int unsigned];
    int unsigned            refused_bad [  MAX_PORTS]          [$];
    int unsigned            sig_where[logic                    [63:0]] [        $];

    // Knobs set by tests
    bit                     record_latency;
    latency_t               latencies           [          $];
    bit                     ecc_flags_allowed;

    // Ideal output-queued switch and measurement window
    real                    ideal_free_at       [  MAX_PORTS];
    real                    ideal_bytes         [  MAX_PORTS];
    ideal_frame_t           ideal_queue         [  MAX_PORTS]          [        $];
    int unsigned            ideal_cells;
    int unsigned            ideal_peak_cells;
    int unsigned            ideal_peak_frames;
    real                    rate_milli;

    function new(int unsigned ports, int unsigned banks, int unsigned rows, int unsigned lanes,
                 int unsigned lane_descs, int unsigned groups, reset_values_t defaults);
      this.defaults   = defaults;
      this.ports      = ports;
      this.banks      = banks;
      this.rows       = rows;
      this.lanes      = lanes;
      this.lane_descs = lane_descs;
      this.groups     = groups;
      rate_milli      = real'(RATE_100G_MILLI);
      reset_config();
      reset_state();
    endfunction

    // A trial copy records its first failure instead of ending the test
    function void fail(string reason);
      if (!trial) dtm_tb_pkg::fail(reason);
      else if (trial_error == "") trial_error = reason;
    endfunction

    // -------------------------------------------------------------------------
    // Reset and configuration
    // -------------------------------------------------------------------------

    function int unsigned default_desc_reserve();
      return defaults.desc_reserve;
    endfunction

    function int unsigned default_slice_desc_limit();
      return defaults.slice_desc_limit;
    endfunction

    function void reset_config();
      shadow.shared_size      = defaults.shared_size;
      shadow.desc_reserve     = defaults.desc_reserve;
      shadow.slice_desc_limit = defaults.slice_desc_limit;
      shadow.port_desc_limit  = defaults.port_desc_limit;
      shadow.egr_start        = 3;
      shadow.xon_hyst         = XON_HYST_RESET;
      for (int g = 0; g < PGS; g++) begin
        shadow.pg_min[g]      = defaults.pg_min;
        shadow.pg_dt[g]       = defaults.pg_dt;
        shadow.pg_headroom[g] = defaults.pg_headroom;
        shadow.pg_xoff[g]     = defaults.pg_xoff;
      end
      for (int c = 0; c < CLASSES; c++) begin
        shadow.queue_dt[c] = 1;
        shadow.lossless[c] = 1'b0;
        shadow.ecn[c]      = 1'b0;
        shadow.wred_min[c] = 0;
        shadow.wred_max[c] = 0;
        lossy_since[c]     = 0;
      end
      for (int p = 0; p < MAX_PORTS; p++) begin
        shadow.speed[p]         = 0;
        shadow.port_ct[p]       = '0;
        shadow.port_ct_start[p] = 2;
      end
      act = shadow;
    endfunction

    // COMMIT copies every shadow register into its active copy
    function void commit();
      for (int c = 0; c < CLASSES; c++) begin
        if (act.lossless[c] && !shadow.lossless[c]) lossy_since[c] = tb_cycle;
      end
      act = shadow;
    endfunction

    // -------------------------------------------------------------------------
    // XOFF and XON levels
    // -------------------------------------------------------------------------

    function int xoff_point(int unsigned g);
      int free_cells;
      int point;
      free_cells = int'(act.shared_size) - shared_total;
      if (free_cells < 0) free_cells = 0;
      point = free_cells >>> act.pg_dt[g];
      if (point > int'(act.pg_xoff[g])) point = int'(act.pg_xoff[g]);
      return (point < 1) ? 1 : point;
    endfunction

    function int xon_level(int unsigned g);
      int level;
      level = xoff_point(g) - int'(act.xon_hyst);
      return (level < 1) ? 1 : level;
    endfunction

    function bit descs_short();
      for (int s = 0; s < int'(ports / 2); s++) begin
        if (int'(lanes * lane_descs) - slice_descs[s] < int'(act.desc_reserve)) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Expected xoff_tx of ingress i and group g from the nominal counters.
    // The model charges a frame at its first beat and returns its cells at
    // delivery, so it holds cells longer than the block does. A group empty
    // here is empty in the block too, which makes XOFF_LOW safe to check at
    // any time. XOFF_HIGH is only safe while the group's cells stand still.
    // Frees left to the walker can trail the model by WALKER_WINDOW cycles,
    // so no level is claimed while any are outstanding.
    function xoff_expect_e xoff_expect(int unsigned i, int unsigned g);
      if (!act.lossless[g]) return XOFF_LOW;
      if (loose_group_cells[i][g] != 0 || limbo_descs != 0 || walker.size() != 0) begin
        return XOFF_HOLD;
      end
      if (headroom_used[i][g] > 0 || shared_used[i][g] >= xoff_point(g) || descs_short()) begin
        return XOFF_HIGH;
      end
      if (shared_used[i][g] < xon_level(g)) return XOFF_LOW;
      return XOFF_HOLD;
    endfunction

    // Section 7: a frame uses the entry of the last write answered before its
    // first beat, so a write answered within the window is a stimulus hazard.
    function void group_write(int unsigned index, logic [15:0] bitmap);
      if (group_used.exists(index) && group_used[index] + GROUP_WINDOW >= tb_cycle) begin
        fail($sformatf("group %0d rewritten %0d cycles after a frame used it", index,
                       tb_cycle - group_used[index]));
      end
      group_entry[index]   = bitmap;
      group_written[index] = tb_cycle;
    endfunction

    function void reset_state();
      pairing_shift_t no_shift;
      for (int i = 0; i < MAX_PORTS; i++) begin
        for (int g = 0; g < PGS; g++) begin
          min_used[i][g]         = 0;
          shared_used[i][g]      = 0;
          headroom_used[i][g]    = 0;
          pg_lossless_drop[i][g] = '{0, 0};
        end
        for (int e = 0; e < MAX_PORTS; e++) begin
          for (int c = 0; c < CLASSES; c++) expected[i][e][c].delete();
        end
        for (int c = 0; c < CLASSES; c++) pending[i][c] = 0;
        rx_pkts[i]       = 0;
        rx_bytes[i]      = 0;
        rx_drop[i]       = '{0, 0};
        rx_err[i]        = '{0, 0};
        rx_drop_err[i]   = '{0, 0};
        tx_pkts[i]       = 0;
        tx_bytes[i]      = '{0, 0};
        tx_err[i]        = 0;
        tx_underrun[i]   = '{0, 0};
        tx_discard[i]    = '{0, 0};
        bad_ct_copies[i] = 0;
        port_descs[i]    = 0;
        admit_open[i].delete();
        admit_open_total[i] = 0;
        done_log[i].delete();
        wire_starts[i].delete();
      end
      for (int q = 0; q < MAX_QUEUES; q++) begin
        queue_cells[q]  = 0;
        queue_peak[q]   = 0;
        either_queue_cells[q] = 0;
        q_drop_total[q] = '{0, 0};
        q_enq_pkts[q]   = '{0, 0};
        q_enq_bytes[q]  = '{0, 0};
        q_deq_pkts[q]   = '{0, 0};
        q_deq_bytes[q]  = '{0, 0};
        q_ecn[q]        = '{0, 0};
        for (int r = 0; r < REASONS; r++) q_drop[q][r] = '{0, 0};
      end
      for (int s = 0; s < MAX_PORTS / 2; s++) slice_descs[s] = 0;
      shared_total   = 0;
      held_cells     = 0;
      limbo_cells    = 0;
      limbo_descs    = 0;
      must_pending   = 0;
      must_copies    = 0;
      either_pending = 0;
      recent.delete();
      walker.delete();
      frames.delete();
      open_head_id.delete();
      unsure_cells   = 0;
      unsure_descs   = 0;
      loose_total_cells = 0;
      for (int i = 0; i < MAX_PORTS; i++) begin
        for (int g = 0; g < PGS; g++) loose_group_cells[i][g] = 0;
        loose_port_descs[i] = 0;
      end
      for (int q = 0; q < MAX_QUEUES; q++) loose_queue_cells[q] = 0;
      for (int s = 0; s < MAX_PORTS / 2; s++) loose_slice_descs[s] = 0;
      sig_where.delete();
      refused_sigs.delete();
      refused_why.delete();
      for (int p = 0; p < MAX_PORTS; p++) refused_bad[p].delete();
      open_flags.delete();
      parked.delete();
      loose_fate.delete();
      queue_varies.delete();
      src_varies.delete();
      loose_reasons.delete();
      pairings.delete();
      pairings.push_back(no_shift);
      group_used.delete();
      group_entry.delete();
      reset_config();
    endfunction

    // -------------------------------------------------------------------------
    // Admission rules of Section 6
    // -------------------------------------------------------------------------

    function int unsigned port_of(logic [DEST_W-1:0] dest);
      for (int p = 0; p < ports; p++) begin
        if (dest[p]) return p;
      end
      return 0;
    endfunction

    function logic [15:0] port_mask();
      return 16'((32'd1 << ports) - 1);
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

    // Descriptors each busy egress port may have returned before the model.
    // A port returns a descriptor when it chooses the packet, so it cannot
    // have returned more than the copies it still has to send.
    function void egress_slack();
      for (int p = 0; p < ports; p++) begin
        int unsigned copies;
        bit          busy;
        copies = 0;
        busy   = 1'b0;
        for (int c = 0; c < CLASSES; c++) begin
          copies += pending[p][c];
          if (pending[p][c] != 0 && !paused[p][c]) busy = 1'b1;
        end
        ahead_descs[p]  = busy ? EGRESS_AHEAD_DESCS : 0;
        chosen_descs[p] = !busy ? 0 : (copies < EGRESS_HELD_DESCS) ? copies : EGRESS_HELD_DESCS;
      end
    endfunction

    function int port_slack(int unsigned p, bit held);
      return int'(held ? chosen_descs[p] : ahead_descs[p]);
    endfunction

    function int slice_slack(int unsigned p, bit held);
      int unsigned first;
      first = p & ~32'd1;
      if (first + 1 >= ports) return port_slack(first, held);
      return port_slack(first, held) + port_slack(first + 1, held);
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

    // WRED is certain to pass while the queue never held WRED_MIN cells,
    // because the average never exceeds the largest depth since reset.
    function bit wred_certain_pass(int unsigned q, int unsigned tc);
      if (act.wred_max[tc] == 0) return 1'b1;
      return queue_peak[q] < int'(act.wred_min[tc]);
    endfunction

    // One view of the rules, every counter moved by delta cells and every
    // descriptor count by desc_delta, and the descriptor counts of a port and
    // its slice by the slack of those ports times egress_sign. An uncertain
    // WRED test refuses in the strict view only.
    function decision_t evaluate(frame_t frame, logic [15:0] targets, int delta, int desc_delta,
                                 int egress_sign, bit strict);
      decision_t   d;
      int unsigned n;
      int          free_cells;
      int          group_loose;
      int          total_loose;
      int unsigned i;
      int unsigned g;
      int unsigned c;
      i = frame.src;
      g = frame.pg;
      c = frame.tc;
      n = cells_of(frame.len);
      d.rule = RULE_NONE;
      d.admitted = '0;
      for (int p = 0; p < MAX_PORTS; p++) d.reason[p] = REASON_SHARED;
      group_loose = strict ? loose_group_cells[i][g] : 0;
      total_loose = strict ? loose_total_cells : 0;

      if (clip(min_used[i][g] + delta + group_loose) + n <= act.pg_min[g]) begin
        d.rule = RULE_MIN;
        d.admitted = targets;
        return d;
      end

      free_cells = int'(act.shared_size) - clip(shared_total + delta + total_loose);
      if (free_cells >= 0 &&
          clip(shared_used[i][g] + delta + group_loose) + n <= (free_cells >> act.pg_dt[g])) begin
        if (act.lossless[c]) begin
          d.rule = RULE_SHARED;
          d.admitted = targets;
          return d;
        end
        for (int p = 0; p < ports; p++) begin
          int unsigned q;
          if (!targets[p]) continue;
          q = CLASSES * p + c;
          if (clip(queue_cells[q] + delta + (strict ? loose_queue_cells[q] : 0)) + n >
              (free_cells >> act.queue_dt[c])) begin
            d.reason[p] = REASON_QUEUE;
          end else if (clip(slice_descs[p/2] + desc_delta +
                            egress_sign * slice_slack(p, egress_sign < 0) +
                            (strict ? loose_slice_descs[p/2] : 0)) + 1 > act.slice_desc_limit ||
                       clip(port_descs[p] + desc_delta + egress_sign * port_slack(p, egress_sign < 0) +
                            (strict ? loose_port_descs[p] : 0)) + 1 > act.port_desc_limit) begin
            d.reason[p] = REASON_DESC;
          end else if (strict && (act.ecn[c] ? queue_peak[q] >= int'(act.wred_max[c]) &&
                                               act.wred_max[c] != 0 : !wred_certain_pass(q, c)))
          begin
            d.reason[p] = REASON_WRED;
          end else begin
            d.admitted[p] = 1'b1;
          end
        end
        if (d.admitted != '0) d.rule = RULE_SHARED;
        return d;
      end

      if (act.lossless[c]) begin
        if (clip(headroom_used[i][g] + delta + group_loose) + n <=
            (act.pg_headroom[g] >> act.speed[i])) begin
          d.rule = RULE_HEADROOM;
          d.admitted = targets;
          return d;
        end
        for (int p = 0; p < MAX_PORTS; p++) d.reason[p] = REASON_LOSSLESS;
      end
      return d;
    endfunction

    // Reasons a refused target may be counted under. The counters of the
    // checks lag independently, so every check is taken as possibly failing
    // when it fails at the top of the band and certainly failing when it fails
    // at the bottom, and a reason is possible when every earlier check may
    // pass. The three views alone would miss a check that fails only in
    // between, such as the queue threshold just after the group test passes.
    function void possible_reasons(frame_t frame, logic [15:0] targets, int band, int desc_band,
                                   output int unsigned reasons[MAX_PORTS]);
      int          n;
      int unsigned i;
      int unsigned g;
      int unsigned c;
      int          high_free;
      int          low_free;
      int          high_limit;
      int          low_limit;
      bit          shared_may_fail;
      bit          shared_must_fail;
      i = frame.src;
      g = frame.pg;
      c = frame.tc;
      n = int'(cells_of(frame.len));
      for (int p = 0; p < MAX_PORTS; p++) reasons[p] = 0;

      // Minimum and group shared test
      if (clip(min_used[i][g] + band + loose_group_cells[i][g]) + n <= int'(act.pg_min[g])) return;
      high_free = int'(act.shared_size) - clip(shared_total + band + loose_total_cells);
      low_free  = int'(act.shared_size) - clip(shared_total - band);
      shared_may_fail = high_free < 0 ||
                        clip(shared_used[i][g] + band + loose_group_cells[i][g]) + n >
                        (high_free >> act.pg_dt[g]);
      shared_must_fail = low_free < 0 ||
                         clip(shared_used[i][g] - band) + n > (low_free >> act.pg_dt[g]);

      // Headroom
      if (act.lossless[c]) begin
        if (shared_may_fail &&
            clip(headroom_used[i][g] + band + loose_group_cells[i][g]) + n >
            int'(act.pg_headroom[g] >> act.speed[i])) begin
          for (int p = 0; p < ports; p++) if (targets[p]) reasons[p] = 1 << REASON_LOSSLESS;
        end
        return;
      end

      // Target checks of a lossy frame
      high_limit = (high_free < 0) ? -1 : (high_free >> act.queue_dt[c]);
      low_limit  = (low_free < 0) ? -1 : (low_free >> act.queue_dt[c]);
      for (int p = 0; p < ports; p++) begin
        int unsigned q;
        if (!targets[p]) continue;
        q = CLASSES * p + c;
        if (shared_may_fail) reasons[p] |= 1 << REASON_SHARED;
        if (shared_must_fail) continue;
        if (clip(queue_cells[q] + band + loose_queue_cells[q]) + n > high_limit) begin
          reasons[p] |= 1 << REASON_QUEUE;
        end
        if (clip(queue_cells[q] - band) + n > low_limit) continue;
        if (clip(slice_descs[p/2] + desc_band + slice_slack(p, 1'b0) + loose_slice_descs[p/2]) + 1 >
            int'(act.slice_desc_limit) ||
            clip(port_descs[p] + desc_band + port_slack(p, 1'b0) + loose_port_descs[p]) + 1 >
            int'(act.port_desc_limit))
        begin
          reasons[p] |= 1 << REASON_DESC;
        end
        if (clip(slice_descs[p/2] - desc_band - slice_slack(p, 1'b1)) + 1 >
            int'(act.slice_desc_limit) ||
            clip(port_descs[p] - desc_band - port_slack(p, 1'b1)) + 1 >
            int'(act.port_desc_limit)) begin
          continue;
        end
        if (act.ecn[c] ? queue_peak[q] >= int'(act.wred_max[c]) && act.wred_max[c] != 0 :
                         !wred_certain_pass(q, c)) begin
          reasons[p] |= 1 << REASON_WRED;
        end
      end
    endfunction

    function void charge_group(frame_rec_t rec);
      int unsigned i;
      int unsigned g;
      i = rec.frame.src;
      g = rec.frame.pg;
      case (rec.rule)
        RULE_MIN: min_used[i][g] += rec.cells;
        RULE_SHARED: begin
          shared_used[i][g] += rec.cells;
          shared_total += rec.cells;
        end
        RULE_HEADROOM: headroom_used[i][g] += rec.cells;
        default: ;
      endcase
      held_cells += rec.cells;
    endfunction

    // Returned cells go to headroom first, then shared use, then minimum
    function void release_group(int unsigned src, int unsigned pg, int unsigned n);
      int unsigned part;
      part = (headroom_used[src][pg] < n) ? headroom_used[src][pg] : n;
      headroom_used[src][pg] -= part;
      n -= part;
      part = (shared_used[src][pg] < n) ? shared_used[src][pg] : n;
      shared_used[src][pg] -= part;
      shared_total -= part;
      n -= part;
      min_used[src][pg] -= n;
      if (min_used[src][pg] < 0) fail($sformatf("model min_used[%0d][%0d] negative", src, pg));
    endfunction

    function void charge_copy(expect_t copy);
      int unsigned q;
      q = CLASSES * copy.port + copy.frame.tc;
      queue_cells[q] += cells_of(copy.frame.len);
      if (copy.verdict == VERDICT_EITHER) either_queue_cells[q] += cells_of(copy.frame.len);
      if (queue_cells[q] + int'(CONCURRENT_CYCLES) > queue_peak[q]) begin
        queue_peak[q] = queue_cells[q] + int'(CONCURRENT_CYCLES);
      end
      slice_descs[copy.port/2] += 1;
      port_descs[copy.port] += 1;
    endfunction

    function void release_copy(expect_t copy);
      queue_cells[CLASSES*copy.port+copy.frame.tc] -= cells_of(copy.frame.len);
      if (copy.verdict == VERDICT_EITHER) begin
        either_queue_cells[CLASSES*copy.port+copy.frame.tc] -= cells_of(copy.frame.len);
      end
      slice_descs[copy.port/2] -= 1;
      port_descs[copy.port] -= 1;
    endfunction

    // Frames charged to their group with no certain copy, kept as running
    // sums because an incast holds thousands of open frames
    static function bit unsure(frame_rec_t rec);
      return rec.group_charged && !rec.any_admit;
    endfunction

    function void store_frame(frame_rec_t rec);
      if (frames.exists(rec.frame.id)) forget_frame(rec.frame.id);
      if (unsure(rec)) begin
        unsure_cells += int'(rec.cells);
        unsure_descs += $countones(rec.targets);
      end
      if (rec.loose_group) begin
        loose_group_cells[rec.frame.src][rec.frame.pg] += int'(rec.cells);
        loose_total_cells += int'(rec.cells);
      end
      frames[rec.frame.id] = rec;
      if (rec.frame.len >= 4 && rec.frame.bytes >= 4) begin
        open_head_id[head_word_of(rec.frame.id)] = rec.frame.id;
      end
    endfunction

    function void forget_frame(int unsigned id);
      if (unsure(frames[id])) begin
        unsure_cells -= int'(frames[id].cells);
        unsure_descs -= $countones(frames[id].targets);
      end
      if (frames[id].loose_group) begin
        loose_group_cells[frames[id].frame.src][frames[id].frame.pg] -= int'(frames[id].cells);
        loose_total_cells -= int'(frames[id].cells);
      end
      if (open_head_id.exists(head_word_of(id)) && open_head_id[head_word_of(id)] == id) begin
        open_head_id.delete(head_word_of(id));
      end
      frames.delete(id);
    endfunction

    function void add_loose(expect_t copy);
      if (!copy.loose) return;
      loose_queue_cells[CLASSES*copy.port+copy.frame.tc] += cells_of(copy.frame.len);
      loose_slice_descs[copy.port/2] += 1;
      loose_port_descs[copy.port] += 1;
    endfunction

    function void drop_loose(expect_t copy);
      if (!copy.loose) return;
      loose_queue_cells[CLASSES*copy.port+copy.frame.tc] -= cells_of(copy.frame.len);
      loose_slice_descs[copy.port/2] -= 1;
      loose_port_descs[copy.port] -= 1;
    endfunction

    function void mark_admitted(int unsigned id);
      frame_rec_t rec;
      rec = frames[id];
      rec.any_admit = 1'b1;
      store_frame(rec);
    endfunction

    // A copy is gone: the group is returned with the last charged copy
    function void copy_closed(int unsigned id, expect_t copy, bit was_delivered);
      if (copy.charged) release_copy(copy);
      drop_loose(copy);
      if (!frames.exists(id)) return;
      if (was_delivered) frames[id].delivered++;
      frames[id].open_copies--;
      if (frames[id].open_copies == 0) begin
        if (frames[id].group_charged) begin
          release_group(frames[id].frame.src, frames[id].frame.pg, frames[id].cells);
          held_cells -= frames[id].cells;
          if (!$onehot(frames[id].targets)) walker.push_back('{tb_cycle, frames[id].cells, 0});
        end
        if (!frames[id].frame.err && frames[id].frame.bytes == frames[id].frame.len &&
            frames[id].delivered == 0 && !frames[id].any_admit) begin
          if (loose_src(copy)) begin
            rx_drop[frames[id].frame.src].hi++;
            rx_drop_err[frames[id].frame.src].hi++;
          end else begin
            count_drop(frames[id].frame.src);
          end
        end
        forget_frame(id);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Target set and cut-through rule
    // -------------------------------------------------------------------------

    function logic [15:0] target_set(frame_t frame);
      int unsigned index;
      if (!frame.mcast) return 16'(frame.dest) & port_mask();
      index = int'(frame.dest[11:0]) % groups;
      if (!group_entry.exists(index)) begin
        fail($sformatf("frame %0d uses group %0d, which was not written since reset", frame.id,
                       index));
      end
      group_used[index] = tb_cycle;
      return group_entry[index] & port_mask();
    endfunction

    // Section 4.4, read at the first beat
    function bit cut_through(int unsigned src, logic [15:0] targets);
      if (targets == '0) return 1'b0;
      for (int p = 0; p < ports; p++) begin
        if (!targets[p]) continue;
        if (!act.port_ct[src][p] || act.speed[src] > act.speed[p]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // -------------------------------------------------------------------------
    // Events from the source models
    // -------------------------------------------------------------------------

    // First beat accepted: decide every target, charge and record the frame
    function void first_beat(frame_t frame);
      frame_rec_t  rec;
      logic [15:0] targets;
      decision_t   strict_view;
      decision_t   nominal_view;
      decision_t   lenient_view;
      int unsigned reasons      [MAX_PORTS];
      int          band;
      int          desc_band;
      int unsigned active;
      bit          ct;

      rec.frame       = frame;
      rec.cells       = cells_of(frame.len);
      rec.rule        = RULE_NONE;
      rec.fixed_drop  = 1'b0;
      rec.group_charged = 1'b0;
      rec.any_admit   = 1'b0;
      rec.gappy       = 1'b0;
      rec.ct          = 1'b0;
      rec.loose_group = 1'b0;
      rec.open_copies = 0;
      rec.delivered   = 0;
      rec.ecn_seen    = -1;
      rec.optional    = '0;
      rec.first_cycle = tb_cycle;
      rec.copies.delete();

      targets = target_set(frame);
      rec.targets = targets;
      if (frame.len == 0 || frame.len > MAX_FRAME || targets == '0) begin
        verdicts[VERDICT_FIXED_DROP]++;
        rec.fixed_drop = 1'b1;
        store_frame(rec);
        return;
      end

      age_bands();
      egress_slack();
      active    = active_egress_ports();
      band      = int'(active * EGRESS_AHEAD_CELLS) + limbo_cells;
      desc_band = limbo_descs + $countones(targets) - 1;
      foreach (recent[k]) begin
        band += int'(recent[k].cells);
        desc_band += int'(recent[k].descs);
      end
      foreach (walker[k]) band += int'(walker[k].cells);

      strict_view  = evaluate(frame, targets, band, desc_band, 1, 1'b1);
      nominal_view = evaluate(frame, targets, 0, 0, 0, 1'b0);

      // Frames with no certain copy may have been refused by the design, which
      // then holds none of their charges, so the lenient view leaves them out.
      lenient_view = evaluate(frame, targets, -band - unsure_cells, -desc_band - unsure_descs, -1,
                              1'b0);
      possible_reasons(frame, targets, band, desc_band, reasons);
      ct = cut_through(frame.src, targets);
      rec.ct = ct;

      // A flagged copy is known by its head word where the frame has one
      if ((ct || ecc_flags_allowed) && frame.len >= 4 && frame.bytes >= 4) begin
        flag_head_id[head_word_of(frame.id)] = frame.id;
      end

      for (int p = 0; p < ports; p++) begin
        expect_t copy;
        int unsigned q;
        if (!targets[p]) continue;
        q = CLASSES * p + frame.tc;
        copy.frame       = frame;
        copy.port        = p;
        copy.sig         = '0;
        copy.ct          = ct;
        copy.bad         = 1'b0;
        copy.optional    = 1'b0;
        copy.first_cycle = tb_cycle;
        copy.last_cycle  = 0;
        copy.reasons     = reasons[p];
        copy.decided_queue_cells = queue_cells[q];
        copy.decided_port_descs  = port_descs[p];
        copy.decided_band        = band;
        copy.decided_desc_band   = desc_band + port_slack(p, 1'b0);
        copy.lossy        = !act.lossless[frame.tc];
        copy.desc_limited = copy.lossy && lenient_view.rule != RULE_MIN;
        copy.port_limit   = act.port_desc_limit;
        copy.slice_limit  = act.slice_desc_limit;
        copy.ecn_possible = 1'b0;
        for (int t = 0; t < ports; t++) begin
          if (targets[t] && !wred_certain_pass(CLASSES * t + frame.tc, frame.tc)) begin
            copy.ecn_possible = act.ecn[frame.tc] && !act.lossless[frame.tc];
          end
        end
        if (strict_view.admitted[p]) copy.verdict = VERDICT_ADMIT;
        else if (!lenient_view.admitted[p]) copy.verdict = VERDICT_DROP;
        else copy.verdict = VERDICT_EITHER;
        if (!strict_view.admitted[p]) copy.reasons |= 1 << strict_view.reason[p];
        if (!nominal_view.admitted[p]) copy.reasons |= 1 << nominal_view.reason[p];
        if (!lenient_view.admitted[p]) copy.reasons |= 1 << lenient_view.reason[p];
        if (copy.reasons == 0) copy.reasons = 1 << strict_view.reason[p];
        if (copy.verdict == VERDICT_DROP && !refused_why.exists(frame.id)) begin
          refused_why[frame.id] = $sformatf(
              {"first beat at cycle %0d, %0d cells, group %0d min %0d shared %0d headroom %0d, ",
               "shared total %0d of %0d, queue %0d cells, port %0d descriptors, band %0d cells ",
               "and %0d descriptors, %0d unsure cells, reasons %b"},
              tb_cycle, rec.cells, frame.pg, min_used[frame.src][frame.pg],
              shared_used[frame.src][frame.pg], headroom_used[frame.src][frame.pg], shared_total,
              act.shared_size, queue_cells[q], port_descs[p], band, desc_band + port_slack(p, 1'b0),
              unsure_cells,
              copy.reasons);
        end
        copy.charged = nominal_view.admitted[p];
        copy.loose   = copy.verdict == VERDICT_EITHER && !copy.charged;
        add_loose(copy);
        verdicts[copy.verdict]++;
        copies_made++;
        if (copy.verdict == VERDICT_ADMIT) rec.any_admit = 1'b1;
        if (copy.charged) charge_copy(copy);
        rec.copies.push_back(copy);
      end

      // Lossless frames refused at the headroom
      if (act.lossless[frame.tc] && lenient_view.rule == RULE_NONE) begin
        pg_lossless_drop[frame.src][frame.pg].lo++;
        pg_lossless_drop[frame.src][frame.pg].hi++;
      end else if (act.lossless[frame.tc] && strict_view.rule == RULE_NONE) begin
        pg_lossless_drop[frame.src][frame.pg].hi++;
      end

      if (nominal_view.rule != RULE_NONE) begin
        rec.rule = nominal_view.rule;
        rec.group_charged = 1'b1;
        charge_group(rec);
        recent.push_back('{tb_cycle, rec.cells, $countones(targets)});
      end

      // The design may have charged the group under another rule than the
      // model, or at all when the nominal view refused the frame
      rec.loose_group = lenient_view.rule != RULE_NONE && strict_view.rule != lenient_view.rule;
      store_frame(rec);
    endfunction

    // The source inserted an idle cycle inside the frame, or was held off
    function void note_gap(int unsigned id);
      if (frames.exists(id)) frames[id].gappy = 1'b1;
    endfunction

    // Last beat accepted: settle the outcome of every copy
    function void last_beat(frame_t frame, logic [63:0] sig);
      frame_rec_t rec;
      bit         bad;
      bit         some_either;
      if (!frames.exists(frame.id)) fail($sformatf("frame %0d ended without a first beat", frame.id));
      rec = frames[frame.id];
      bad = frame.err || frame.bytes != frame.len;
      rx_pkts[frame.src]++;
      rx_bytes[frame.src] += frame.bytes;

      if (rec.fixed_drop) begin
        count_drop(frame.src);
        forget_frame(frame.id);
        return;
      end

      some_either = 1'b0;
      foreach (rec.copies[k]) begin
        if (rec.copies[k].verdict == VERDICT_EITHER) some_either = 1'b1;
      end

      // Refused everywhere: dropped at the first beat
      if (!rec.any_admit && !some_either && rec.delivered == 0) begin
        foreach (rec.copies[k]) begin
          count_refused(rec.copies[k], 1'b1);
          if (!bad) ideal_add(rec.copies[k].port, frame.len, tb_cycle);
        end
        if (!bad) refused_sigs[sig] = frame.id;
        count_drop(frame.src);
        if (rec.group_charged) begin
          release_group(frame.src, frame.pg, rec.cells);
          held_cells -= rec.cells;
        end
        forget_frame(frame.id);
        return;
      end

      if (bad) begin
        settle_bad(rec, some_either);
        return;
      end

      // Good frame: every admitted or either-way copy is expected
      rec.open_copies = 0;
      foreach (rec.copies[k]) begin
        expect_t copy;
        copy = rec.copies[k];
        copy.sig = sig;
        copy.last_cycle = tb_cycle;
        ideal_add(copy.port, frame.len, tb_cycle);
        if (copy.verdict == VERDICT_DROP) begin
          count_refused(copy, 1'b1);
          refused_sigs[sig] = frame.id;
          continue;
        end
        rec.open_copies++;
        copy.seq = copy_seq++;
        expected[frame.src][copy.port][frame.tc].push_back(copy);
        sig_where[sig].push_back(location(copy));
        pending[copy.port][frame.tc]++;
        if (copy.verdict == VERDICT_ADMIT) begin
          must_copies++;
          if (copy.lossy) open_admitted(copy, 1);
        end else begin
          either_pending++;
        end
        if (copy.ct) ct_copies++;
      end
      rec.copies.delete();
      update_must();

      // Every copy already ended by an underrun
      if (rec.open_copies == 0) begin
        if (rec.group_charged) begin
          release_group(frame.src, frame.pg, rec.cells);
          held_cells -= rec.cells;
          walker.push_back('{tb_cycle, rec.cells, 0});
        end
        forget_frame(frame.id);
        return;
      end
      store_frame(rec);
    endfunction

    // An errored frame: stored copies are discarded at the last beat, cut-through
    // copies are flagged or discarded at the egress
    function void settle_bad(frame_rec_t rec, bit some_either);
      frame_t frame;
      frame = rec.frame;
      rx_drop_err[frame.src].lo++;
      rx_drop_err[frame.src].hi++;
      rx_err[frame.src].hi++;
      if (rec.any_admit) rx_err[frame.src].lo++;
      else rx_drop[frame.src].hi++;

      foreach (rec.copies[k]) begin
        expect_t     copy;
        int unsigned q;
        copy = rec.copies[k];
        q    = CLASSES * copy.port + frame.tc;
        drop_loose(copy);
        copy.loose = 1'b0;
        if (copy.verdict == VERDICT_DROP) begin
          count_refused(copy, 1'b1);
          if (copy.ct) refused_bad[copy.port].push_back(frame.id);
          if (refused_bad[copy.port].size() > 16) void'(refused_bad[copy.port].pop_front());
          continue;
        end
        if (copy.verdict == VERDICT_EITHER) count_refused(copy, 1'b0);
        if (copy.ecn_possible) q_ecn[q].hi++;
        if (copy.charged) release_copy(copy);
        if (copy.ct) begin
          copy.bad = 1'b1;
          copy.last_cycle = tb_cycle;
          copy.seq = copy_seq++;
          expected[frame.src][copy.port][frame.tc].push_back(copy);
          pending[copy.port][frame.tc]++;
          either_pending++;
          limbo_cells += rec.cells;
          limbo_descs += 1;
          bad_ct_copies[copy.port]++;
          q_enq_pkts[q].hi++;
          q_enq_bytes[q].hi += (frame.bytes > frame.len) ? frame.bytes : frame.len;
          q_deq_pkts[q].hi++;
          q_deq_bytes[q].hi += (frame.bytes > frame.len) ? frame.bytes : frame.len;
          if (copy.verdict == VERDICT_ADMIT) q_enq_pkts[q].lo++;
        end
      end
      if (rec.group_charged) begin
        release_group(frame.src, frame.pg, rec.cells);
        held_cells -= rec.cells;
        walker.push_back('{tb_cycle, rec.cells, 0});
      end
      forget_frame(frame.id);
    endfunction

    function void count_drop(int unsigned src);
      rx_drop[src].lo++;
      rx_drop[src].hi++;
      rx_drop_err[src].lo++;
      rx_drop_err[src].hi++;
    endfunction

    // A refused copy, certain or possible, in the counter of its reason
    function void count_refused(expect_t copy, bit certain);
      int unsigned q;
      q = CLASSES * copy.port + copy.frame.tc;
      q_drop_total[q].hi++;
      if (certain) q_drop_total[q].lo++;
      for (int r = 0; r < REASONS; r++) begin
        if (copy.reasons[r]) q_drop[q][r].hi++;
      end
      if (certain && $countones(copy.reasons) == 1) begin
        for (int r = 0; r < REASONS; r++) begin
          if (copy.reasons[r]) q_drop[q][r].lo++;
        end
      end
    endfunction

    // A copy whose delivery was left undecided between equal frames, so its
    // queue may count it as sent or as refused
    function void count_either_way(expect_t entry);
      int unsigned q;
      q = CLASSES * entry.port + entry.frame.tc;
      q_enq_pkts[q].hi++;
      q_enq_bytes[q].hi += entry.frame.len;
      q_deq_pkts[q].hi++;
      q_deq_bytes[q].hi += entry.frame.len;
      q_drop_total[q].hi++;
      for (int r = 0; r < REASONS; r++) begin
        if (entry.reasons[r]) q_drop[q][r].hi++;
      end
    endfunction

    // An undecided copy in a queue that sends the same number of copies in
    // every assignment. Only the split between reasons stays open.
    function void count_refused_loose(expect_t entry);
      int unsigned q;
      q = CLASSES * entry.port + entry.frame.tc;
      q_drop_total[q].lo++;
      q_drop_total[q].hi++;
      for (int r = 0; r < REASONS; r++) begin
        if (loose_reasons[q][r]) q_drop[q][r].hi++;
      end
    endfunction

    function bit loose_queue(expect_t entry);
      return loose_fate.exists(entry.seq) &&
             queue_varies.exists(CLASSES * entry.port + entry.frame.tc);
    endfunction

    function bit loose_src(expect_t entry);
      return loose_fate.exists(entry.seq) && src_varies.exists(entry.frame.src);
    endfunction

    // An expected copy that never appeared
    function void resolve_missing(expect_t entry);
      int unsigned dst;
      int unsigned q;
      dst = entry.port;
      q   = CLASSES * dst + entry.frame.tc;
      if (must_deliver(entry)) begin
        fail($sformatf("frame %0d from port %0d to port %0d class %0d was passed over in its FIFO",
                       entry.frame.id, entry.frame.src, dst, entry.frame.tc));
      end
      unindex(entry);
      either_pending--;
      pending[dst][entry.frame.tc]--;
      if (entry.bad) begin
        // A cut-through copy discarded at the egress, or refused at admission
        tx_discard[dst].hi++;
        if (entry.verdict == VERDICT_ADMIT && !loose_fate.exists(entry.seq)) tx_discard[dst].lo++;
        limbo_cells -= cells_of(entry.frame.len);
        limbo_descs -= 1;
        walker.push_back('{tb_cycle, cells_of(entry.frame.len), 1});
        return;
      end
      if (loose_queue(entry)) count_either_way(entry);
      else if (loose_fate.exists(entry.seq)) count_refused_loose(entry);
      else count_refused(entry, 1'b1);
      either_dropped++;
      copy_closed(entry.frame.id, entry, 1'b0);
    endfunction

    // -------------------------------------------------------------------------
    // Delivery from the MAC models
    // -------------------------------------------------------------------------

    // Delivery left open with every copy it may be
    function void keep_open(int unsigned port, int unsigned bytes, bit good, bit ecn,
                            longint unsigned first_beat_cycle, longint unsigned present_cycle,
                            expect_t options[$]);
      flag_rec_t rec;
      rec.port             = port;
      rec.bytes            = bytes;
      rec.good             = good;
      rec.ecn              = ecn;
      rec.order            = flag_order++;
      rec.first_beat_cycle = first_beat_cycle;
      rec.present_cycle    = present_cycle;
      rec.done_cycle       = tb_cycle;
      rec.options          = options;
      open_flags.push_back(rec);
    endfunction

    // A frame without the error flag. Earlier copies of the same ingress,
    // egress and class may be passed over when they were either-way, or when
    // an open delivery may be them. A signature that fits the first matching
    // copy of several flows (short frames of equal payload) leaves the
    // delivery open, to be settled like a flagged one (settle_flags).
    function void delivered_frame(int unsigned port, logic [63:0] sig, int unsigned bytes,
                                  bit ecn, longint unsigned first_beat_cycle,
                                  longint unsigned present_cycle);
      expect_t     options[$];
      int          indices[$];
      bit          visited[int unsigned];
      int unsigned src;
      int unsigned tc;
      expect_t     entry;
      note_wire_start(port, present_cycle);
      if (sig_where.exists(sig)) begin
        foreach (sig_where[sig][w]) begin
          int unsigned i;
          int unsigned e;
          int unsigned c;
          if (visited.exists(sig_where[sig][w])) continue;
          visited[sig_where[sig][w]] = 1'b1;
          i = sig_where[sig][w] >> 16;
          e = (sig_where[sig][w] >> 8) & 8'hff;
          c = sig_where[sig][w] & 8'hff;
          if (e != port) continue;
          foreach (expected[i][e][c][k]) begin
            expect_t candidate;
            candidate = expected[i][e][c][k];
            if (!candidate.bad && candidate.sig == sig && candidate.frame.bytes == bytes) begin
              options.push_back(candidate);
              indices.push_back(k);
              break;
            end
            if (must_deliver(candidate) && !claimed(candidate.seq)) break;
          end
        end
      end
      if (options.size() == 0) fail(explain_unmatched(port, sig, bytes));

      // A mark rules out the copies that WRED cannot mark
      if (ecn && options.size() > 1) begin
        for (int k = options.size() - 1; k >= 0 && options.size() > 1; k--) begin
          if (!options[k].ecn_possible) begin
            options.delete(k);
            indices.delete(k);
          end
        end
      end

      tx_bytes[port].lo += bytes;
      tx_bytes[port].hi += bytes;
      tx_pkts[port]++;
      delivered++;
      seen_sigs[sig] = sig;

      if (options.size() > 1) begin
        keep_open(port, bytes, 1'b1, ecn, first_beat_cycle, present_cycle, options);
        update_must();
        settle_flags(port, 1'b0);
        return;
      end

      src = options[0].frame.src;
      tc  = options[0].frame.tc;
      for (int k = 0; k < indices[0]; k++) skip_entry(expected[src][port][tc].pop_front());
      entry = expected[src][port][tc].pop_front();
      take(entry, port, bytes, first_beat_cycle, present_cycle, tb_cycle, 1'b1);
      check_ecn(entry, ecn);
      passed(src, port, tc, entry.seq);
      settle_flags(port, 1'b0);
    endfunction

    function void note_wire_start(int unsigned port, longint unsigned present_cycle);
      wire_starts[port].push_back(present_cycle);
      if (wire_starts[port].size() > DONE_LOG_DEPTH) void'(wire_starts[port].pop_front());
    endfunction

    static function bit must_deliver(expect_t entry);
      return entry.verdict == VERDICT_ADMIT && !entry.bad;
    endfunction

    // Copies still to be delivered. An open delivery whose options include
    // copies that had to be admitted stands for one of them, so the count
    // is a lower bound while deliveries are open.
    function void update_must();
      int credit;
      credit = 0;
      if (open_flags.size() != 0) begin
        for (int p = 0; p < ports; p++) begin
          int unsigned records;
          bit          musts[longint unsigned];
          records = 0;
          foreach (open_flags[r]) begin
            if (open_flags[r].port != p) continue;
            records++;
            foreach (open_flags[r].options[o]) begin
              if (must_deliver(open_flags[r].options[o]))
                musts[open_flags[r].options[o].seq] = 1'b1;
            end
          end
          credit += (records < musts.num()) ? records : musts.num();
        end
      end
      must_pending = must_copies - credit;
    endfunction

    // Bookkeeping of a copy taken off its FIFO and seen on the wire
    function void take(expect_t entry, int unsigned port, int unsigned bytes,
                       longint unsigned first_beat_cycle, longint unsigned present_cycle,
                       longint unsigned done_cycle, bit paired);
      int unsigned q;
      q = CLASSES * port + entry.frame.tc;
      unindex(entry);
      pending[port][entry.frame.tc]--;
      if (!entry.bad) check_descs(entry);
      if (!entry.bad && entry.lossy) begin
        done_log[port].push_back('{entry.first_cycle, done_cycle, present_cycle,
                                   (entry.ct || entry.last_cycle == 0) ? entry.first_cycle :
                                                                         entry.last_cycle});
        if (done_log[port].size() > DONE_LOG_DEPTH) void'(done_log[port].pop_front());
      end
      if (must_deliver(entry)) begin
        must_copies--;
        if (entry.lossy) open_admitted(entry, -1);
      end else begin
        either_pending--;
        if (!entry.bad) either_admitted++;
      end
      update_must();
      if (!entry.bad && loose_src(entry)) begin
        rx_drop[entry.frame.src].hi++;
        rx_drop_err[entry.frame.src].hi++;
      end
      if (!entry.bad && loose_queue(entry)) begin
        count_either_way(entry);
        copy_closed(entry.frame.id, entry, 1'b1);
      end else if (!entry.bad) begin
        q_enq_pkts[q].lo++;
        q_enq_pkts[q].hi++;
        q_enq_bytes[q].lo += entry.frame.len;
        q_enq_bytes[q].hi += entry.frame.len;
        q_deq_pkts[q].lo++;
        q_deq_pkts[q].hi++;
        q_deq_bytes[q].lo += entry.frame.len;
        q_deq_bytes[q].hi += entry.frame.len;
        copy_closed(entry.frame.id, entry, 1'b1);
      end
      if (!paired) return;
      note_start(port, entry.frame.tc, first_beat_cycle);
      if (record_latency && entry.ct) begin
        latencies.push_back('{entry.first_cycle, present_cycle, port, entry.frame.src,
                              entry.frame.id, entry.ct});
      end
    endfunction

    function void open_admitted(expect_t entry, int step);
      int unsigned port;
      port = entry.port;
      if (!admit_open[port].exists(entry.first_cycle)) admit_open[port][entry.first_cycle] = 0;
      admit_open[port][entry.first_cycle] += step;
      admit_open_total[port] += step;
      if (admit_open[port][entry.first_cycle] == 0) admit_open[port].delete(entry.first_cycle);
    endfunction

    // Lossy descriptors a port certainly held at the decision of a frame whose
    // first beat was at first_cycle. They are the copies decided before it, taken
    // by the design as shown by their delivery or their verdict, that had not
    // ended on the wire by its decision, less those the port may have chosen.
    function int held_descs(int unsigned port, longint unsigned first_cycle);
      longint unsigned key;
      longint unsigned last_chosen;
      int              count;
      int              chosen;
      int              rank;
      count = 0;
      if (tb_cycle > first_cycle + DECISION_CYCLES && admit_open[port].first(key)) begin
        do begin
          if (key + CONCURRENT_CYCLES > first_cycle) break;
          count += int'(admit_open[port][key]);
        end while (admit_open[port].next(key));
      end

      // Chosen packets start on the wire in the order they were chosen, so
      // those chosen by the decision are among the first frames to start
      // after it. One more is allowed for either decision cycle.
      last_chosen = '1;
      rank        = wire_starts[port].size();
      while (rank > 0 && wire_starts[port][rank-1] >= first_cycle + DECISION_CYCLES - 2) rank--;
      rank += int'(PAUSE_LATE_STARTS) + 1;
      if (rank < wire_starts[port].size()) last_chosen = wire_starts[port][rank];

      chosen = 0;
      for (int k = done_log[port].size() - 1; k >= 0; k--) begin
        if (done_log[port][k].done_cycle <= first_cycle + DECISION_CYCLES) break;
        if (done_log[port][k].first_cycle + CONCURRENT_CYCLES > first_cycle) continue;
        count++;
        if (done_log[port][k].present_cycle <= last_chosen &&
            done_log[port][k].queued_cycle < first_cycle + DECISION_CYCLES) begin
          chosen++;
        end
      end
      return count - ((chosen < int'(EGRESS_CHOSEN_DESCS)) ? chosen : int'(EGRESS_CHOSEN_DESCS));
    endfunction

    // Section 6.2: a lossy copy admitted in the shared pool found its port
    // and slice under their descriptor limits. Delivery proves admission, so
    // the check counts copies the model could only guess at their decision.
    function void check_descs(expect_t entry);
      int unsigned port;
      int unsigned partner;
      int          held;
      int          slice_held;
      port    = entry.port;
      partner = port ^ 1;
      if (!entry.desc_limited) return;
      if (admit_open_total[port] + done_log[port].size() + 1 > entry.port_limit) begin
        held = held_descs(port, entry.first_cycle);
        if (held + 1 > int'(entry.port_limit)) begin
          fail($sformatf({"port %0d took frame %0d from ingress %0d over PORT_DESC_LIMIT %0d, ",
                          "with at least %0d descriptors queued at its first beat (cycle %0d)"},
                         port, entry.frame.id, entry.frame.src, entry.port_limit, held,
                         entry.first_cycle));
        end
      end
      if (partner >= ports) return;
      if (admit_open_total[port] + done_log[port].size() + admit_open_total[partner] +
          done_log[partner].size() + 1 > entry.slice_limit) begin
        slice_held = held_descs(port, entry.first_cycle) + held_descs(partner, entry.first_cycle);
        if (slice_held + 1 > int'(entry.slice_limit)) begin
          fail($sformatf({"port %0d took frame %0d from ingress %0d over SLICE_DESC_LIMIT %0d, ",
                          "with at least %0d descriptors queued for slice %0d at its first ",
                          "beat (cycle %0d)"},
                         port, entry.frame.id, entry.frame.src, entry.slice_limit, slice_held,
                         port / 2, entry.first_cycle));
        end
      end
    endfunction

    // Section 6.4: a mark is possible only where WRED may act, and a marked
    // frame carries the mark on every copy
    function void check_ecn(expect_t entry, bit ecn);
      int unsigned q;
      q = CLASSES * entry.port + entry.frame.tc;
      if (ecn && !entry.ecn_possible) begin
        fail($sformatf("frame %0d on port %0d carries an ECN mark that WRED cannot give",
                       entry.frame.id, entry.port));
      end
      if (ecn) begin
        q_ecn[q].lo++;
        q_ecn[q].hi++;
      end
      if (frames.exists(entry.frame.id)) begin
        if (frames[entry.frame.id].ecn_seen >= 0 && frames[entry.frame.id].ecn_seen != int'(ecn)) begin
          fail($sformatf("frame %0d copies differ in their ECN mark", entry.frame.id));
        end
        frames[entry.frame.id].ecn_seen = int'(ecn);
      end
    endfunction

    // A frame with the error flag on its last beat. It must be a cut-through
    // copy that ended errored at its ingress, or one whose ingress stalled
    // (underrun), or any copy while ECC errors are injected. A head word that
    // names a frame whose copies may be flagged ties it to that frame's copy
    // on this port, which must still be open. Otherwise it is matched by its
    // length alone, so copies of several queues can fit. When only errored
    // copies in their FIFOs fit and more than one does, the choice is left
    // open and settled by later deliveries (settle_flags). Otherwise the copy
    // with the fewest copies ahead of it is taken at once.
    function void delivered_flagged(int unsigned port, int unsigned bytes, bit ecn,
                                    longint unsigned first_beat_cycle,
                                    longint unsigned present_cycle);
      int              best_src;
      int              best_tc;
      int              best_index;
      int              best_skips;
      longint unsigned best_cycle;
      bit              errored_only;
      expect_t         options[$];
      int unsigned     head_id;
      note_wire_start(port, present_cycle);
      check_underrun(port, bytes, present_cycle);
      head_id      = flag_head_id.exists(egress_head_word[port]) ? flag_head_id[egress_head_word[port]] : 0;
      best_src     = -1;
      best_skips   = 2 ** 30;
      best_cycle   = '1;
      errored_only = !ecc_flags_allowed;

      // Copies whose last beat has been received
      for (int i = 0; i < ports; i++) begin
        for (int c = 0; c < CLASSES; c++) begin
          bit first_fit;
          first_fit = 1'b1;
          foreach (expected[i][port][c][k]) begin
            expect_t entry;
            bit      fits;
            entry = expected[i][port][c][k];
            fits  = (entry.bad || (entry.ct && frames.exists(entry.frame.id) &&
                                   frames[entry.frame.id].gappy) || ecc_flags_allowed) &&
                    flagged_bytes_fit(entry.frame, bytes) &&
                    (head_id == 0 || entry.frame.id == head_id) &&
                    short_head_fits(entry.frame, port);
            if (fits && first_fit &&
                (k < best_skips || (k == best_skips && entry.first_cycle < best_cycle))) begin
              best_src   = i;
              best_tc    = c;
              best_index = k;
              best_skips = k;
              best_cycle = entry.first_cycle;
            end
            if (fits) begin
              first_fit = 1'b0;
              options.push_back(entry);
              if (!entry.bad) errored_only = 1'b0;
            end
            if (entry.verdict == VERDICT_ADMIT && !entry.bad) break;
          end
        end
      end

      // A cut-through copy still arriving, ended early by an underrun, or
      // ended at len because its ingress already ran past len
      foreach (frames[id]) begin
        if (frames[id].copies.size() == 0) continue;
        if (head_id != 0 && id != head_id) continue;
        if (!frames[id].gappy && frames[id].frame.bytes <= frames[id].frame.len) continue;
        foreach (frames[id].copies[k]) begin
          expect_t copy;
          int      ahead;
          copy = frames[id].copies[k];
          if (copy.port != port || !copy.ct || copy.verdict == VERDICT_DROP) continue;
          if (!flagged_bytes_fit(copy.frame, bytes) || !short_head_fits(copy.frame, port)) continue;
          errored_only = 1'b0;
          ahead = expected[copy.frame.src][port][copy.frame.tc].size();
          if (ahead < best_skips ||
              (ahead == best_skips && copy.first_cycle < best_cycle &&
               frames[id].first_cycle < best_cycle)) begin
            best_src   = -2 - int'(k);
            best_tc    = int'(id);
            best_skips = ahead;
            best_cycle = copy.first_cycle;
          end
        end
      end

      if (best_src == -1 && head_id != 0) begin
        fail($sformatf({"port %0d sent a frame of %0d bytes with the error flag and the head of ",
                        "frame %0d, which has no open copy there that may end so: a second ",
                        "copy, a copy out of order or a wrong length"}, port, bytes, head_id));
      end
      if (best_src == -1) begin
        string refused;
        refused = "";
        foreach (refused_bad[port][k]) begin
          int unsigned id;
          id = refused_bad[port][k];
          if (refused_why.exists(id)) refused = {refused, $sformatf("; frame %0d refused, %s", id, refused_why[id])};
        end
        fail($sformatf("port %0d sent a frame of %0d bytes with the error flag, and no copy may end so%s",
                       port, bytes, refused));
      end

      flagged++;
      tx_err[port]++;
      tx_bytes[port].hi += bytes;
      tx_bytes[port].lo += (bytes > BEAT_BYTES) ? bytes - BEAT_BYTES : 0;
      tx_pkts[port]++;
      delivered++;

      // Several errored copies fit: keep them all open
      if (errored_only && options.size() > 1) begin
        keep_open(port, bytes, 1'b0, ecn, first_beat_cycle, present_cycle, options);
        settle_flags(port, 1'b0);
        return;
      end

      if (best_src <= -2) begin
        // Taken from the frame record: its copy is not expected any more
        int unsigned id;
        int unsigned k;
        expect_t     copy;
        id   = best_tc;
        k    = -2 - best_src;
        copy = frames[id].copies[k];
        frames[id].copies.delete(k);
        frames[id].delivered++;
        mark_admitted(id);
        if (copy.frame.bytes > copy.frame.len && bytes == copy.frame.len) begin
          tx_underrun[port].hi++;
        end else begin
          tx_underrun[port].lo++;
          tx_underrun[port].hi++;
        end
        underrun_copy(id, copy);
        return;
      end

      for (int k = 0; k < best_index; k++) begin
        skip_entry(expected[best_src][port][best_tc].pop_front());
      end
      begin
        expect_t entry;
        entry = expected[best_src][port][best_tc].pop_front();
        take_flagged(entry, port, bytes, first_beat_cycle, present_cycle, tb_cycle, 1'b1);
        passed(best_src, port, best_tc, entry.seq);
      end
      settle_flags(port, 1'b0);
    endfunction

    // Interface specification, Section 4.3: a stored frame never ends in an
    // underrun while its MAC keeps to the line rate, and a cut-through frame
    // may only once its ingress stalled. The frame is found by its head word.
    // Only good frames are judged, so the flag has no other cause unless ECC
    // errors are injected, and then only the underrun length counts.
    function void check_underrun(int unsigned port, int unsigned bytes,
                                 longint unsigned present_cycle);
      int unsigned id;
      frame_t      frame;
      string       kind;
      if (!open_head_id.exists(egress_head_word[port])) return;
      id = open_head_id[egress_head_word[port]];
      if (!frames.exists(id)) return;
      frame = frames[id].frame;
      if (frame.err || frame.bytes != frame.len) return;
      if (ecc_flags_allowed && (bytes == frame.len || bytes % CELL_BYTES != BEAT_BYTES)) return;
      if (mac_rate_milli[port] > SPEED_MILLI[act.speed[port]]) return;
      if (frames[id].ct && frames[id].gappy) return;

      kind = frames[id].ct ? "cut-through frame, its ingress never stalled" : "stored frame";
      fail($sformatf({"port %0d ended frame %0d (%s, ingress %0d, %0d bytes) in an underrun ",
                      "after %0d bytes, first beat presented at cycle %0d"}, port, id, kind,
                     frame.src, frame.len, bytes, present_cycle));
    endfunction

    // Bookkeeping of a copy sent with the error flag
    function void take_flagged(expect_t entry, int unsigned port, int unsigned bytes,
                               longint unsigned first_beat_cycle,
                               longint unsigned present_cycle, longint unsigned done_cycle,
                               bit paired);
      bit underrun;
      bit loose;
      underrun = !entry.bad && !ecc_flags_allowed;
      loose    = loose_fate.exists(entry.seq);
      if (entry.bad) begin
        int unsigned q;
        q = CLASSES * port + entry.frame.tc;
        limbo_cells -= cells_of(entry.frame.len);
        limbo_descs -= 1;
        walker.push_back('{tb_cycle, cells_of(entry.frame.len), 1});
        tx_underrun[port].hi++;
        if (!loose) q_deq_pkts[q].lo++;
        if (entry.verdict != VERDICT_ADMIT && !loose) q_enq_pkts[q].lo++;
      end else if (underrun) begin
        tx_underrun[port].lo++;
        tx_underrun[port].hi++;
      end else begin
        tx_underrun[port].hi++;
      end
      take(entry, port, bytes, first_beat_cycle, present_cycle, done_cycle, paired);
    endfunction

    // -------------------------------------------------------------------------
    // Open flagged frames
    // -------------------------------------------------------------------------

    function bit claimed(longint unsigned seq);
      foreach (open_flags[r]) begin
        foreach (open_flags[r].options[o]) begin
          if (open_flags[r].options[o].seq == seq) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // A copy passed over in its FIFO. It was discarded unless an open flagged
    // frame may still be it.
    function void skip_entry(expect_t entry);
      if (claimed(entry.seq)) parked.push_back(entry);
      else resolve_missing(entry);
    endfunction

    function void release_parked(longint unsigned seq);
      if (claimed(seq)) return;
      foreach (parked[k]) begin
        if (parked[k].seq == seq) begin
          expect_t entry;
          entry = parked[k];
          parked.delete(k);
          resolve_missing(entry);
          return;
        end
      end
    endfunction

    function void drop_option(int unsigned r, int unsigned o);
      longint unsigned seq;
      seq = open_flags[r].options[o].seq;
      open_flags[r].options.delete(o);
      release_parked(seq);
      update_must();
    endfunction

    // A copy of a FIFO left the block after every open flagged frame was
    // seen, so none of them is that copy or one behind it
    function void passed(int unsigned src, int unsigned port, int unsigned tc,
                         longint unsigned seq);
      foreach (open_flags[r]) begin
        if (open_flags[r].port != port) continue;
        for (int o = open_flags[r].options.size() - 1; o >= 0; o--) begin
          expect_t option;
          option = open_flags[r].options[o];
          if (option.frame.src == src && option.frame.tc == tc && option.seq >= seq) begin
            drop_option(r, o);
          end
        end
      end
    endfunction

    // Two open flagged frames may share a FIFO only in its order
    function bit in_order(int unsigned ids[$], int choice[$], int level);
      expect_t option;
      option = open_flags[ids[level]].options[choice[level]];
      for (int j = 0; j < level; j++) begin
        expect_t other;
        other = open_flags[ids[j]].options[choice[j]];
        if (other.seq == option.seq) return 1'b0;
        if (other.frame.src == option.frame.src && other.frame.tc == option.frame.tc &&
            other.seq > option.seq) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // An assignment may pass over a copy that had to be admitted only by
    // taking it for another open frame. At the end of traffic every such copy
    // among the options must be taken, because no delivery is left to be it.
    function bit assignment_valid(int unsigned ids[$], int choice[$], bit final_pass);
      int unsigned     port;
      bit              used     [longint unsigned];
      longint unsigned last_seq [int unsigned];
      port = open_flags[ids[0]].port;
      foreach (ids[j]) begin
        expect_t     option;
        int unsigned fifo;
        option = open_flags[ids[j]].options[choice[j]];
        fifo   = (option.frame.src << 8) | option.frame.tc;
        used[option.seq] = 1'b1;
        if (!last_seq.exists(fifo) || option.seq > last_seq[fifo]) last_seq[fifo] = option.seq;
      end

      foreach (parked[k]) begin
        if (parked[k].port == port && must_deliver(parked[k]) && !used.exists(parked[k].seq)) begin
          return 1'b0;
        end
      end
      foreach (last_seq[fifo]) begin
        int unsigned src;
        int unsigned tc;
        src = fifo >> 8;
        tc  = fifo & 8'hff;
        foreach (expected[src][port][tc][k]) begin
          if (expected[src][port][tc][k].seq >= last_seq[fifo]) break;
          if (must_deliver(expected[src][port][tc][k]) &&
              !used.exists(expected[src][port][tc][k].seq)) begin
            return 1'b0;
          end
        end
      end
      if (!final_pass) return 1'b1;
      foreach (ids[j]) begin
        foreach (open_flags[ids[j]].options[o]) begin
          if (must_deliver(open_flags[ids[j]].options[o]) &&
              !used.exists(open_flags[ids[j]].options[o].seq)) begin
            return 1'b0;
          end
        end
      end
      return 1'b1;
    endfunction

    // Marks every key whose count differs between two pairings
    function void mark_varies(int unsigned first[int unsigned], int unsigned now[int unsigned],
                              ref bit varies[int unsigned]);
      foreach (now[k]) begin
        if (!first.exists(k) || first[k] != now[k]) varies[k] = 1'b1;
      end
      foreach (first[k]) begin
        if (!now.exists(k)) varies[k] = 1'b1;
      end
    endfunction

    // Every valid assignment of the open frames of a port to distinct copies
    // in FIFO order. Marks the options that occur in one, counts the uses of
    // each copy and keeps the first assignment.
    function int unsigned solve_flags(int unsigned ids[$], bit final_pass);
      int              choice      [$];
      int              level;
      int unsigned     solutions;
      longint unsigned nodes;
      bit              musts;
      int unsigned     first_queue [int unsigned];
      int unsigned     first_src   [int unsigned];
      musts = 1'b0;
      foreach (ids[j]) begin
        foreach (open_flags[ids[j]].options[o]) begin
          if (must_deliver(open_flags[ids[j]].options[o])) musts = 1'b1;
        end
      end
      foreach (parked[k]) begin
        if (parked[k].port == open_flags[ids[0]].port && must_deliver(parked[k])) musts = 1'b1;
      end
      solution_first.delete();
      option_ok.delete();
      copy_uses.delete();
      solve_queue_varies.delete();
      solve_src_varies.delete();
      foreach (ids[j]) choice.push_back(-1);
      solutions = 0;
      nodes     = 0;
      level     = 0;
      while (level >= 0) begin
        nodes++;
        if (nodes > FLAG_SEARCH_LIMIT) begin
          fail($sformatf("port %0d has %0d flagged frames open, too many ways to match them",
                         open_flags[ids[0]].port, ids.size()));
        end
        choice[level]++;
        if (choice[level] >= open_flags[ids[level]].options.size()) begin
          choice[level] = -1;
          level--;
          continue;
        end
        if (!in_order(ids, choice, level)) continue;
        if (level < ids.size() - 1) begin
          level++;
          continue;
        end
        if (musts && !assignment_valid(ids, choice, final_pass)) continue;
        solutions++;
        if (solutions == 1) solution_first = choice;
        if (collect_solutions) keep_solution(ids, choice);
        begin
          int unsigned queue_count [int unsigned];
          int unsigned src_count   [int unsigned];
          queue_count.delete();
          src_count.delete();
          foreach (ids[j]) begin
            expect_t     option;
            int unsigned q;
            option = open_flags[ids[j]].options[choice[j]];
            q      = CLASSES * option.port + option.frame.tc;
            option_ok[(j << 16) | choice[j]] = 1'b1;
            if (copy_uses.exists(option.seq)) copy_uses[option.seq]++;
            else copy_uses[option.seq] = 1;
            queue_count[q] = queue_count.exists(q) ? queue_count[q] + 1 : 1;
            src_count[option.frame.src] = src_count.exists(option.frame.src) ?
                src_count[option.frame.src] + 1 : 1;
          end
          if (solutions == 1) begin
            first_queue = queue_count;
            first_src   = src_count;
          end else begin
            mark_varies(first_queue, queue_count, solve_queue_varies);
            mark_varies(first_src, src_count, solve_src_varies);
          end
        end
      end
      return solutions;
    endfunction

    // Pairings are told apart by the copy each delivery takes and by what
    // the counters see of that delivery
    function void keep_solution(int unsigned ids[$], int choice[$]);
      string     parts[$];
      string     key;
      solution_t found;
      foreach (ids[j]) begin
        flag_rec_t rec;
        rec = open_flags[ids[j]];
        parts.push_back($sformatf("%0d/%0d/%0d/%0d", rec.options[choice[j]].seq, rec.good, rec.ecn,
                                  rec.bytes));
      end
      parts.sort();
      key = "";
      foreach (parts[k]) key = {key, parts[k], " "};
      if (solution_keys.exists(key)) return;
      solution_keys[key] = 1'b1;
      found.choice = choice;
      solution_list.push_back(found);
      if (solution_list.size() > PAIRING_TRIALS) begin
        fail($sformatf("port %0d has more than %0d distinct pairings of its undecided deliveries",
                       open_flags[ids[0]].port, PAIRING_TRIALS));
      end
    endfunction

    // Ties an open flagged frame to one of its copies. The copies ahead of it
    // in its FIFO are passed over, and the other open frames keep FIFO order
    // with it.
    function void commit_flag(int unsigned r, int unsigned o, bit paired);
      flag_rec_t   rec;
      expect_t     choice;
      expect_t     entry;
      bit          found;
      int unsigned port;
      int unsigned src;
      int unsigned tc;
      rec    = open_flags[r];
      choice = rec.options[o];
      port   = rec.port;
      src    = choice.frame.src;
      tc     = choice.frame.tc;

      // Take the copy out first, so that releasing the other options cannot
      // count it as discarded
      found = 1'b0;
      foreach (parked[k]) begin
        if (parked[k].seq == choice.seq) begin
          entry = parked[k];
          parked.delete(k);
          found = 1'b1;
          break;
        end
      end
      if (!found) begin
        while (expected[src][port][tc].size() != 0 && expected[src][port][tc][0].seq != choice.seq)
        begin
          skip_entry(expected[src][port][tc].pop_front());
        end
        if (expected[src][port][tc].size() == 0) begin
          fail($sformatf("flagged frame of %0d bytes on port %0d lost its copy of frame %0d",
                         rec.bytes, port, choice.frame.id));
        end
        entry = expected[src][port][tc].pop_front();
      end

      open_flags.delete(r);
      foreach (rec.options[k]) begin
        if (k != o) release_parked(rec.options[k].seq);
      end

      foreach (open_flags[r2]) begin
        if (open_flags[r2].port != port) continue;
        for (int k = open_flags[r2].options.size() - 1; k >= 0; k--) begin
          expect_t option;
          bit      earlier;
          option  = open_flags[r2].options[k];
          earlier = open_flags[r2].order < rec.order;
          if (option.seq == choice.seq ||
              (option.frame.src == src && option.frame.tc == tc &&
               (earlier ? option.seq > choice.seq : option.seq < choice.seq))) begin
            drop_option(r2, k);
          end
        end
      end
      if (rec.good) begin
        take(entry, port, rec.bytes, rec.first_beat_cycle, rec.present_cycle, rec.done_cycle,
             paired);
        check_ecn(entry, rec.ecn);
      end else begin
        take_flagged(entry, port, rec.bytes, rec.first_beat_cycle, rec.present_cycle,
                     rec.done_cycle, paired);
      end
    endfunction

    // Settles the open flagged frames of a port as far as the deliveries so
    // far allow. A frame with one possible copy is tied to it. When every
    // assignment uses the same copies, the first one is taken, because the
    // counters then agree whatever the pairing. At the end of traffic the
    // first assignment is taken in any case, and the counters of copies whose
    // fate differs between assignments are left as ranges.
    function void settle_flags(int unsigned port, bit final_pass);
      forever begin
        int unsigned ids[$];
        int unsigned solutions;
        bit          uncertain;
        bit          committed;
        foreach (open_flags[r]) begin
          if (open_flags[r].port == port) ids.push_back(r);
        end
        if (ids.size() == 0) return;

        solutions = solve_flags(ids, final_pass);
        if (solutions == 0) begin
          string seen;
          seen = "";
          foreach (ids[j]) begin
            seen = {seen, $sformatf(" %0d", open_flags[ids[j]].bytes)};
            foreach (open_flags[ids[j]].options[o]) begin
              seen = {seen, $sformatf("%s%0d", (o == 0) ? " (frames " : " ",
                                      open_flags[ids[j]].options[o].frame.id)};
            end
            seen = {seen, (open_flags[ids[j]].options.size() == 0) ? " (no copy left)" : ")"};
          end
          fail($sformatf({"port %0d sent frames that no copies in FIFO order can match, ",
                          "bytes and remaining candidates:%s"}, port, seen));
        end

        uncertain = 1'b0;
        foreach (copy_uses[seq]) begin
          if (copy_uses[seq] != solutions) begin
            uncertain = 1'b1;
            if (final_pass) loose_fate[seq] = 1'b1;
          end
        end
        if (final_pass) begin
          foreach (solve_queue_varies[q]) queue_varies[q] = 1'b1;
          foreach (solve_src_varies[i]) src_varies[i] = 1'b1;
          foreach (ids[j]) begin
            foreach (open_flags[ids[j]].options[o]) begin
              expect_t     option;
              int unsigned q;
              option = open_flags[ids[j]].options[o];
              q      = CLASSES * option.port + option.frame.tc;
              if (!loose_fate.exists(option.seq)) continue;
              if (!loose_reasons.exists(q)) loose_reasons[q] = 0;
              loose_reasons[q] |= option.reasons;
              if (option.frame.mcast || option.bad) src_varies[option.frame.src] = 1'b1;
              if (option.bad) queue_varies[q] = 1'b1;
            end
          end
        end

        // Options that occur in no assignment
        for (int j = ids.size() - 1; j >= 0; j--) begin
          for (int o = open_flags[ids[j]].options.size() - 1; o >= 0; o--) begin
            if (!option_ok.exists((j << 16) | o)) begin
              drop_option(ids[j], o);
              if (o < solution_first[j]) solution_first[j]--;
            end
          end
        end

        committed = 1'b0;
        foreach (ids[j]) begin
          if (open_flags[ids[j]].options.size() == 1) begin
            commit_flag(ids[j], 0, 1'b1);
            committed = 1'b1;
            break;
          end
        end
        if (!committed && (final_pass || !uncertain)) begin
          commit_flag(ids[0], solution_first[0], open_flags[ids[0]].options.size() == 1);
          committed = 1'b1;
        end
        if (!committed) return;
      end
    endfunction

    // A frame too short for a head word must still show the bytes it has.
    // Under ECC injection a head can be corrupted, so it is not compared.
    function bit short_head_fits(frame_t frame, int unsigned port);
      int unsigned valid;
      logic [31:0] mask;
      valid = (frame.bytes < frame.len) ? frame.bytes : frame.len;
      if (ecc_flags_allowed || valid >= 4 || valid == 0) return 1'b1;
      mask = 32'((64'd1 << (8 * valid)) - 1);
      return ((egress_head_word[port] ^ head_word_of(frame.id)) & mask) == '0;
    endfunction

    // A flagged copy ends at its declared length, or after its last written
    // cell when it was cut short. An underrun ends it on a cell boundary with
    // one extra beat.
    function bit flagged_bytes_fit(frame_t frame, int unsigned bytes);
      int unsigned sent;
      sent = (cells_of(frame.bytes) < cells_of(frame.len)) ? cells_of(frame.bytes) * CELL_BYTES
                                                           : frame.len;
      return bytes == sent || (bytes % CELL_BYTES == BEAT_BYTES && bytes <= sent + BEAT_BYTES);
    endfunction

    // A copy ended by an underrun before its ingress finished. The rest of
    // the packet is read and discarded, so its charges return later.
    function void underrun_copy(int unsigned id, expect_t copy);
      int unsigned q;
      q = CLASSES * copy.port + copy.frame.tc;
      q_enq_pkts[q].lo++;
      q_enq_pkts[q].hi++;
      q_enq_bytes[q].hi += (copy.frame.bytes > copy.frame.len) ? copy.frame.bytes : copy.frame.len;
      q_deq_pkts[q].lo++;
      q_deq_pkts[q].hi++;
      q_deq_bytes[q].hi += (copy.frame.bytes > copy.frame.len) ? copy.frame.bytes : copy.frame.len;
      if (copy.charged) release_copy(copy);
      drop_loose(copy);
      walker.push_back('{tb_cycle, cells_of(copy.frame.len), 1});
    endfunction

    function int unsigned location(expect_t entry);
      return (entry.frame.src << 16) | (entry.port << 8) | entry.frame.tc;
    endfunction

    function void unindex(expect_t entry);
      int unsigned where;
      if (entry.bad || !sig_where.exists(entry.sig)) return;
      where = location(entry);
      foreach (sig_where[entry.sig][w]) begin
        if (sig_where[entry.sig][w] == where) begin
          sig_where[entry.sig].delete(w);
          break;
        end
      end
      if (sig_where[entry.sig].size() == 0) sig_where.delete(entry.sig);
    endfunction

    // The first copy ahead in the FIFO that had to be admitted, with the
    // model's counters and bands at its decision
    function string explain_ahead(expect_t fifo[$], int index);
      for (int k = 0; k < index; k++) begin
        expect_t entry;
        entry = fifo[k];
        if (entry.verdict != VERDICT_ADMIT || entry.bad) continue;
        return $sformatf({"frame %0d ahead of it had to be admitted (first beat at cycle %0d, ",
                          "queue %0d cells, port %0d descriptors, band %0d cells and %0d ",
                          "descriptors)"},
                         entry.frame.id, entry.first_cycle, entry.decided_queue_cells,
                         entry.decided_port_descs, entry.decided_band, entry.decided_desc_band);
      end
      return "no copy ahead of it had to be admitted";
    endfunction

    function string explain_unmatched(int unsigned port, logic [63:0] sig, int unsigned bytes);
      if (seen_sigs.exists(sig) && !sig_where.exists(sig)) begin
        return $sformatf("port %0d delivered a frame twice (%0d bytes)", port, bytes);
      end
      for (int i = 0; i < ports; i++) begin
        for (int e = 0; e < ports; e++) begin
          for (int c = 0; c < CLASSES; c++) begin
            foreach (expected[i][e][c][k]) begin
              if (expected[i][e][c][k].sig == sig && !expected[i][e][c][k].bad) begin
                if (e != port) continue;
                return $sformatf(
                    "frame %0d (ingress %0d class %0d) delivered out of order on port %0d, %s",
                    expected[i][e][c][k].frame.id,
                    i,
                    c,
                    port,
                    explain_ahead(expected[i][e][c], k)
                );
              end
            end
          end
        end
      end
      if (refused_sigs.exists(sig)) begin
        return $sformatf("port %0d delivered frame %0d (%0d bytes), which the model refused with certainty (%s)",
                         port, refused_sigs[sig], bytes,
                         refused_why.exists(refused_sigs[sig]) ? refused_why[refused_sigs[sig]] : "");
      end
      if (sig_where.exists(sig)) begin
        return $sformatf("a frame of %0d bytes delivered on port %0d, which is not its target",
                         bytes, port);
      end
      foreach (frames[id]) begin
        if (frames[id].copies.size() != 0 && frames[id].frame.bytes == bytes) begin
          return $sformatf("port %0d delivered a frame of %0d bytes before the last beat of frame %0d arrived, or corrupted",
                           port, bytes, id);
        end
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
        ideal_queue[p].delete();
      end
      ideal_cells       = 0;
      ideal_peak_cells  = 0;
      ideal_peak_frames = 0;
    endfunction

    // Cells the ideal switch holds, from the last beat of a frame until it
    // has left the wire, and the most frames held for one port. Its buffer
    // is unbounded, so these are what a buffer and a port's descriptors must
    // hold to deliver as much as the ideal switch without a drop.
    function void ideal_hold(int unsigned port, int unsigned cells, real finish,
                             longint unsigned now);
      for (int p = 0; p < ports; p++) begin
        while (ideal_queue[p].size() != 0 && ideal_queue[p][0].finish <= real'(now)) begin
          ideal_cells -= ideal_queue[p][0].cells;
          void'(ideal_queue[p].pop_front());
        end
      end
      ideal_queue[port].push_back('{finish, cells});
      ideal_cells += cells;
      if (ideal_cells > ideal_peak_cells) ideal_peak_cells = ideal_cells;
      if (ideal_queue[port].size() > ideal_peak_frames) ideal_peak_frames = ideal_queue[port].size();
    endfunction

    // Store-and-forward: the frame may start on the wire at its last beat and
    // leaves at the line rate of its egress port
    function void ideal_add(int unsigned port, int unsigned len, longint unsigned arrival);
      real start;
      real finish;
      real duration;
      real overlap_start;
      real overlap_end;
      duration = real'(wire_milli(len)) / real'(SPEED_MILLI[act.speed[port]]);
      start = (real'(arrival) > ideal_free_at[port]) ? real'(arrival) : ideal_free_at[port];
      finish = start + duration;
      ideal_free_at[port] = finish;
      ideal_hold(port, cells_of(len), finish, arrival);
      overlap_start = (start > real'(window_start)) ? start : real'(window_start);
      overlap_end = (finish < real'(window_end)) ? finish : real'(window_end);
      if (overlap_end > overlap_start) begin
        ideal_bytes[port] += real'(len) * (overlap_end - overlap_start) / duration;
      end
    endfunction

    // -------------------------------------------------------------------------
    // End of test
    // -------------------------------------------------------------------------

    // Deliveries still undecided at the end are settled by their first
    // pairing, with counter ranges that hold for every pairing. Each distinct
    // pairing is also played out on a trial copy of the model, and its
    // counters are kept as a shift from the first, so that the counters read
    // later must match one pairing as a whole (pairing_mismatch).
    function void resolve_remaining();
      dtm_scoreboard trials[$];
      if (!trial) make_trials(trials);
      settle_remaining();
      foreach (trials[t]) trials[t].settle_remaining();
      if (trials.size() != 0) add_pairings(trials);
    endfunction

    function void make_trials(ref dtm_scoreboard trials[$]);
      int unsigned ids     [MAX_PORTS][$];
      solution_t   choices [MAX_PORTS][$];
      int unsigned combos;
      combos = 1;
      for (int p = 0; p < ports; p++) begin
        foreach (open_flags[r]) begin
          if (open_flags[r].port == p) ids[p].push_back(r);
        end
        if (ids[p].size() == 0) continue;
        solution_list.delete();
        solution_keys.delete();
        collect_solutions = 1'b1;
        void'(solve_flags(ids[p], 1'b1));
        collect_solutions = 1'b0;
        choices[p] = solution_list;
        if (choices[p].size() < 2) continue;
        combos *= choices[p].size();
        if (combos > PAIRING_TRIALS) begin
          fail($sformatf({"the undecided deliveries have more than %0d pairings over the ports, ",
                          "too many to play out"}, PAIRING_TRIALS));
        end
      end
      solution_list.delete();
      solution_keys.delete();
      if (combos < 2) return;

      for (int n = 0; n < int'(combos); n++) begin
        dtm_scoreboard copy;
        int unsigned   rest;
        copy             = new this;
        copy.trial       = 1'b1;
        copy.trial_error = "";
        rest             = n;
        for (int p = 0; p < ports; p++) begin
          if (choices[p].size() < 2) continue;
          copy.force_pairing(ids[p], choices[p][rest%choices[p].size()].choice);
          rest /= choices[p].size();
        end
        trials.push_back(copy);
      end
    endfunction

    // Leaves each open delivery of a port with its copy in one pairing
    function void force_pairing(int unsigned ids[$], int choice[$]);
      longint unsigned released[$];
      foreach (ids[j]) begin
        expect_t kept;
        kept = open_flags[ids[j]].options[choice[j]];
        foreach (open_flags[ids[j]].options[o]) begin
          if (o != choice[j]) released.push_back(open_flags[ids[j]].options[o].seq);
        end
        open_flags[ids[j]].options.delete();
        open_flags[ids[j]].options.push_back(kept);
      end
      foreach (released[k]) release_parked(released[k]);
      update_must();
    endfunction

    // Keeps the counter shift of every trial that broke no rule, combined
    // with the pairings of earlier settlements
    function void add_pairings(dtm_scoreboard trials[$]);
      range_t         base      [$];
      string          names     [$];
      pairing_shift_t found     [$];
      pairing_shift_t combined  [$];
      bit             seen      [string];
      string          first_error;
      first_error = "";
      flatten_model(base, names);
      foreach (trials[t]) begin
        range_t         played [$];
        string          unused [$];
        pairing_shift_t shift;
        string          key;
        if (trials[t].trial_error != "") begin
          if (first_error == "") first_error = trials[t].trial_error;
          continue;
        end
        trials[t].flatten_model(played, unused);
        key = "";
        foreach (played[k]) begin
          if (played[k].lo == base[k].lo && played[k].hi == base[k].hi) continue;
          shift.lo[k] = longint'(played[k].lo) - longint'(base[k].lo);
          shift.hi[k] = longint'(played[k].hi) - longint'(base[k].hi);
          key = {key, $sformatf("%0d:%0d:%0d ", k, shift.lo[k], shift.hi[k])};
        end
        if (seen.exists(key)) continue;
        seen[key] = 1'b1;
        found.push_back(shift);
      end
      if (found.size() == 0) begin
        fail($sformatf("every pairing of the undecided deliveries breaks a rule, first: %s",
                       first_error));
      end

      seen.delete();
      foreach (pairings[a]) begin
        foreach (found[b]) begin
          pairing_shift_t sum;
          string          key;
          sum = pairings[a];
          foreach (found[b].lo[k]) begin
            sum.lo[k] = (sum.lo.exists(k) ? sum.lo[k] : 0) + found[b].lo[k];
            sum.hi[k] = (sum.hi.exists(k) ? sum.hi[k] : 0) + found[b].hi[k];
          end
          key = "";
          foreach (sum.lo[k]) key = {key, $sformatf("%0d:%0d:%0d ", k, sum.lo[k], sum.hi[k])};
          if (seen.exists(key)) continue;
          seen[key] = 1'b1;
          combined.push_back(sum);
        end
      end
      if (combined.size() > PAIRING_LIMIT) begin
        fail($sformatf("more than %0d pairings of undecided deliveries kept in one test",
                       PAIRING_LIMIT));
      end
      pairings = combined;
      $display("INFO %0d pairings of undecided deliveries played out, %0d distinct, %0d kept",
               trials.size(), found.size(), pairings.size());
    endfunction

    // Expected counters in one list, in the order of flatten_reads
    function void flatten_model(ref range_t bounds[$], ref string names[$]);
      bounds.delete();
      names.delete();
      for (int p = 0; p < ports; p++) begin
        bounds.push_back('{rx_pkts[p], rx_pkts[p]});
        names.push_back($sformatf("RX_PKTS[%0d]", p));
        bounds.push_back('{rx_bytes[p], rx_bytes[p]});
        names.push_back($sformatf("RX_BYTES[%0d]", p));
        bounds.push_back(rx_drop[p]);
        names.push_back($sformatf("RX_DROP[%0d]", p));
        bounds.push_back(rx_err[p]);
        names.push_back($sformatf("RX_ERR[%0d]", p));
        bounds.push_back(rx_drop_err[p]);
        names.push_back($sformatf("RX_DROP[%0d] + RX_ERR[%0d]", p, p));
        bounds.push_back('{tx_pkts[p], tx_pkts[p]});
        names.push_back($sformatf("TX_PKTS[%0d]", p));
        bounds.push_back(tx_bytes[p]);
        names.push_back($sformatf("TX_BYTES[%0d]", p));
        bounds.push_back('{tx_err[p], tx_err[p]});
        names.push_back($sformatf("TX_ERR[%0d]", p));
        bounds.push_back(tx_underrun[p]);
        names.push_back($sformatf("TX_UNDERRUN[%0d]", p));
        bounds.push_back(tx_discard[p]);
        names.push_back($sformatf("TX_DISCARD[%0d]", p));
        for (int g = 0; g < PGS; g++) begin
          bounds.push_back(pg_lossless_drop[p][g]);
          names.push_back($sformatf("PG_LOSSLESS_DROP[%0d][%0d]", p, g));
        end
      end
      for (int q = 0; q < ports * CLASSES; q++) begin
        bounds.push_back(q_enq_pkts[q]);
        names.push_back($sformatf("Q_ENQ_PKTS[%0d]", q));
        bounds.push_back(q_enq_bytes[q]);
        names.push_back($sformatf("Q_ENQ_BYTES[%0d]", q));
        bounds.push_back(q_deq_pkts[q]);
        names.push_back($sformatf("Q_DEQ_PKTS[%0d]", q));
        bounds.push_back(q_deq_bytes[q]);
        names.push_back($sformatf("Q_DEQ_BYTES[%0d]", q));
        for (int r = 0; r < REASONS; r++) begin
          bounds.push_back(q_drop[q][r]);
          names.push_back($sformatf("Q_DROP_%s[%0d]", REASON_NAMES[r], q));
        end
        bounds.push_back(q_drop_total[q]);
        names.push_back($sformatf("Q_DROP_* of queue %0d", q));
        bounds.push_back(q_ecn[q]);
        names.push_back($sformatf("Q_ECN_MARKED[%0d]", q));
      end
    endfunction

    function void flatten_reads(counter_read_t reads, ref longint unsigned values[$]);
      values.delete();
      for (int p = 0; p < ports; p++) begin
        values.push_back(reads.rx_pkts[p]);
        values.push_back(reads.rx_bytes[p]);
        values.push_back(reads.rx_drop[p]);
        values.push_back(reads.rx_err[p]);
        values.push_back(reads.rx_drop[p] + reads.rx_err[p]);
        values.push_back(reads.tx_pkts[p]);
        values.push_back(reads.tx_bytes[p]);
        values.push_back(reads.tx_err[p]);
        values.push_back(reads.tx_underrun[p]);
        values.push_back(reads.tx_discard[p]);
        for (int g = 0; g < PGS; g++) values.push_back(reads.pg_lossless_drop[p][g]);
      end
      for (int q = 0; q < ports * CLASSES; q++) begin
        longint unsigned drops;
        values.push_back(reads.q_enq_pkts[q]);
        values.push_back(reads.q_enq_bytes[q]);
        values.push_back(reads.q_deq_pkts[q]);
        values.push_back(reads.q_deq_bytes[q]);
        drops = 0;
        for (int r = 0; r < REASONS; r++) begin
          values.push_back(reads.q_drop[q][r]);
          drops += reads.q_drop[q][r];
        end
        values.push_back(drops);
        values.push_back(reads.q_ecn[q]);
      end
    endfunction

    // Counters read at the end against every kept pairing as a whole. Empty
    // when one pairing holds them all, otherwise the counters that the
    // nearest pairing misses.
    function string pairing_mismatch(counter_read_t reads);
      range_t          bounds [$];
      string           names  [$];
      longint unsigned values [$];
      int              fewest;
      string           nearest;
      flatten_model(bounds, names);
      flatten_reads(reads, values);
      fewest = -1;
      foreach (pairings[a]) begin
        int    misses;
        string listed;
        misses = 0;
        listed = "";
        foreach (values[k]) begin
          longint lo;
          longint hi;
          lo = longint'(bounds[k].lo) + (pairings[a].lo.exists(k) ? pairings[a].lo[k] : 0);
          hi = longint'(bounds[k].hi) + (pairings[a].hi.exists(k) ? pairings[a].hi[k] : 0);
          if (longint'(values[k]) >= lo && longint'(values[k]) <= hi) continue;
          misses++;
          if (misses > 4) continue;
          listed = {listed, (misses == 1) ? ": " : "; ", names[k], $sformatf(" read %0d", values[k])};
          if (lo == hi) listed = {listed, $sformatf(", expected %0d", lo)};
          else listed = {listed, $sformatf(", expected %0d to %0d", lo, hi)};
        end
        if (misses == 0) return "";
        if (fewest < 0 || misses < fewest) begin
          fewest  = misses;
          nearest = listed;
        end
      end
      return $sformatf({"the counters match no pairing of the undecided deliveries (%0d kept), ",
                        "the nearest misses %0d%s"}, pairings.size(), fewest, nearest);
    endfunction

    function void check_pairing(counter_read_t reads);
      string why;
      why = pairing_mismatch(reads);
      if (why != "") fail(why);
    endfunction

    function void settle_remaining();
      for (int p = 0; p < ports; p++) settle_flags(p, 1'b1);
      if (parked.size() != 0) begin
        fail($sformatf("%0d passed-over copies left after the flagged frames were settled",
                       parked.size()));
      end
      for (int i = 0; i < ports; i++) begin
        for (int e = 0; e < ports; e++) begin
          for (int c = 0; c < CLASSES; c++) begin
            while (expected[i][e][c].size() != 0) begin
              if (expected[i][e][c][0].verdict == VERDICT_ADMIT && !expected[i][e][c][0].bad) begin
                fail($sformatf(
                     "frame %0d from port %0d to port %0d class %0d was never delivered",
                     expected[i][e][c][0].frame.id,
                     i,
                     e,
                     c
                     ));
              end
              resolve_missing(expected[i][e][c].pop_front());
            end
          end
        end
      end
    endfunction

    // Open frames the design may have charged to their group and the model
    // did not, or the reverse
    function int unsigned free_cells_low();
      int cells;
      cells = 0;
      foreach (frames[id]) begin
        if (frames[id].loose_group && !frames[id].group_charged) cells += int'(frames[id].cells);
      end
      return banks * rows - held_cells - cells;
    endfunction

    function int unsigned free_cells_high();
      return banks * rows - held_cells + unsure_cells;
    endfunction

  endclass

  dtm_scoreboard sb;

endpackage
