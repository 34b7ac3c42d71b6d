// =============================================================================
// tb_admission.sv : admission unit testbench
// =============================================================================

module tb_admission;

  localparam dtm_pkg::cfg_t CFG = dtm_pkg::FULL_CFG;
  import dtm_pkg::*;
  `include "dtm_types.svh"

  localparam int unsigned RspLatency = 4;
  localparam int unsigned CountAhead = 5;
  localparam int unsigned CountBehind = 6;
  localparam int unsigned History = 16;
  localparam int unsigned Period = 8;
  localparam int unsigned SlackCells = Ports * MAX_CELLS;
  localparam int unsigned SlackDescs = 2 * Ports;
  localparam int unsigned TotalCells = Banks * Rows;
  localparam int unsigned XoffLimit = 16;
  localparam int unsigned XoffLag = 4;
  localparam int unsigned CalmWindow = 8;
  localparam int unsigned CfgSettle = 6;
  localparam int unsigned UsageBase = Queues;
  localparam int unsigned HeadroomBase = Queues + Ports * PGS;
  localparam int unsigned TotalIndex = Queues + 2 * Ports * PGS;
  localparam int unsigned Tracked = TotalIndex + 1;

  // ---------------------------------------------------------------------------
  // Clock, reset and unit
  // ---------------------------------------------------------------------------

  logic                         clk;
  logic                         rst_n;
  logic                         adm_req_valid    [ Ports];
  adm_req_t                     adm_req          [ Ports];
  logic                         adm_rsp_valid    [ Ports];
  adm_rsp_t                     adm_rsp          [ Ports];
  release_t                     release_cell     [ Banks];
  logic                         wk_free_valid    [ Banks];
  rd_req_t                      wk_free          [ Banks];
  logic                         rel_free_valid   [ Banks];
  rd_req_t                      rel_free         [ Banks];
  charge_ret_t                  charge_ret       [ Ports];
  logic                         deq_valid        [ Ports];
  adm_event_t                   adm_event        [ Ports];
  logic        [CellCountW-1:0] queue_cells      [Queues];
  pg_usage_t                    pg_usage         [ Ports] [PGS];
  logic        [CellCountW-1:0] shared_used_total;
  logic        [       PGS-1:0] xoff             [ Ports];
  rt_cfg_t                      cfg;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  dtm_admission #(
      .CFG         (CFG),
      .adm_req_t   (adm_req_t),
      .adm_rsp_t   (adm_rsp_t),
      .admit_t     (admit_t),
      .release_t   (release_t),
      .rd_req_t    (rd_req_t),
      .charge_ret_t(charge_ret_t),
      .adm_event_t (adm_event_t),
      .pg_usage_t  (pg_usage_t),
      .rt_cfg_t    (rt_cfg_t)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .adm_req_valid    (adm_req_valid),
      .adm_req          (adm_req),
      .adm_rsp_valid    (adm_rsp_valid),
      .adm_rsp          (adm_rsp),
      .release_cell     (release_cell),
      .wk_free_valid    (wk_free_valid),
      .wk_free          (wk_free),
      .rel_free_valid   (rel_free_valid),
      .rel_free         (rel_free),
      .charge_ret       (charge_ret),
      .deq_valid        (deq_valid),
      .adm_event        (adm_event),
      .queue_cells      (queue_cells),
      .pg_usage         (pg_usage),
      .shared_used_total(shared_used_total),
      .xoff             (xoff),
      .cfg              (cfg)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  // Admitted packet still holding charges. Reads go target by target: the
  // lowest target in read_mask has reads_left cells to read.
  typedef struct {
    int unsigned src;
    int unsigned pg;
    int unsigned tc;
    port_mask_t  targets;
    int unsigned reserved;
    int unsigned written;
    bit          errored;
    bit          ret_due;
    bit          hold;
    port_mask_t  deq_left;
    port_mask_t  read_mask;
    int unsigned reads_left;
    int unsigned buf_owed;
    int unsigned ready_at;
  } packet_t;

  string         test_name;
  int unsigned   seed;
  int unsigned   cycle;
  int unsigned   cycle_limit;
  bit            in_reset;
  bit            loose_mode;
  bit            split_exact;
  bit            hold_new;
  bit            quick_return;
  int unsigned   walker_pct;
  bit            keep_whole;

  packet_t       packets         [      $];

  // Stimulus for the current cycle
  bit            req_drive       [  Ports];
  adm_req_t      req_data        [  Ports];
  release_t      rel_drive       [  Banks];
  bit            wk_drive        [  Banks];
  rd_req_t       wk_data         [  Banks];
  bit            rf_drive        [  Banks];
  rd_req_t       rf_data         [  Banks];
  bit            rf_late         [  Banks];
  rd_req_t       rf_late_data    [  Banks];
  bit            wk_late         [  Banks];
  rd_req_t       wk_late_data    [  Banks];
  charge_ret_t   ret_drive       [  Ports];
  bit            deq_drive       [  Ports];

  // Counter history for the lagged comparison
  int unsigned   model_hist      [History] [Tracked];
  int unsigned   seen_hist       [History] [Tracked];
  int unsigned   hist_valid_from;

  // XOFF reference state
  rt_cfg_t       cfg_last;
  int unsigned   cfg_changed_at;
  int unsigned   trig_since      [  Ports] [    PGS];
  bit            xoff_last       [  Ports] [    PGS];
  logic [CalmWindow-1:0] calm_hist [Ports] [PGS];

  // Statistics
  int unsigned   decisions;
  int unsigned   admits;
  int unsigned   admits_min;
  int unsigned   admits_headroom;
  int unsigned   partial_admits;
  int unsigned   mcast_admits;
  int unsigned   marks;
  int unsigned   exact_edges;
  int unsigned   loose_flips;
  int unsigned   xoff_rises;
  int unsigned   xoff_falls;
  int unsigned   walker_frees;
  int unsigned   walker_meets;
  int unsigned   release_frees;
  int unsigned   reason_seen     [      8];
  int unsigned   last_rsp_cycle  [  Ports];
  port_mask_t    last_admitted   [  Ports];
  drop_e         last_reason     [  Ports];
  port_mask_t    last_refused    [  Ports];

  // WRED statistics over the watched queue
  int            watch_queue;
  int unsigned   wred_trials;
  real           wred_expected;
  real           wred_variance;
  int unsigned   wred_hits;

  task automatic fail(input string reason);
    $display("TEST %s FAIL: %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1, "test failed");
  endtask

  `include "admission_model.svh"

  typedef struct {
    int unsigned due;
    adm_req_t    request;
    decision_t   exact;
    bit          loose;
    bit          watched;
    real         probability;
  } pending_rsp_t;

  pending_rsp_t rsp_queue[Ports][$];

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  task automatic config_default();
    cfg = '0;
    for (int c = 0; c < CLASSES; c++) begin
      cfg.class_quantum[c]  = 16'd2048;
      cfg.queue_dt_shift[c] = 3'd1;
    end
    for (int g = 0; g < PGS; g++) begin
      cfg.pg_min[g]      = 16'd16;
      cfg.pg_dt_shift[g] = 3'd1;
      cfg.pg_xoff[g]     = 16'd1024;
      cfg.pg_headroom[g] = 16'd420;
    end
    cfg.xon_hyst         = 16'd32;
    cfg.wred_weight      = 4'd4;
    cfg.shared_size      = CellCountW'(TotalCells - guard_cells(CFG) - 8 * 16 * Ports);
    cfg.desc_reserve     = 16'(614 * Ports);
    cfg.slice_desc_limit = 16'(Lanes * (CFG.lane_descs - 16) - 614 * Ports);
    cfg.port_desc_limit  = cfg.slice_desc_limit / 2;
    cfg.egr_low_mark     = 4'd3;
    cfg.egr_start        = 4'd2;
  endtask

  // Small pools so that thresholds are met within a few hundred frames
  task automatic config_random();
    config_default();
    for (int c = 0; c < CLASSES; c++) begin
      cfg.queue_dt_shift[c] = 3'($urandom_range(0, 3));
    end
    cfg.class_lossless = CLASSES'($urandom & $urandom);
    cfg.class_ecn      = CLASSES'($urandom);
    for (int g = 0; g < PGS; g++) begin
      cfg.pg_min[g]      = 16'($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 100));
      cfg.pg_dt_shift[g] = 3'($urandom_range(0, 4));
      cfg.pg_xoff[g]     = 16'($urandom_range(20, 1024));
      cfg.pg_headroom[g] = 16'($urandom_range(0, 420));
    end
    for (int p = 0; p < Ports; p++) cfg.port_speed[p] = SPEED_W'($urandom);
    cfg.xon_hyst         = 16'($urandom_range(0, 64));
    cfg.shared_size      = CellCountW'($urandom_range(200, 3000));
    cfg.slice_desc_limit = 16'($urandom_range(2, 40));
    cfg.port_desc_limit  = 16'($urandom_range(1, 30));
    if ($urandom_range(3) == 0) cfg.desc_reserve = 16'(SliceCapacity - $urandom_range(10, 60));
  endtask

  // ---------------------------------------------------------------------------
  // Request construction
  // ---------------------------------------------------------------------------

  function automatic port_mask_t random_targets(input bit mcast);
    port_mask_t mask;
    if (!mcast) return port_mask_t'(1) << $urandom_range(Ports - 1);
    do begin
      mask = port_mask_t'($urandom);
      if ($urandom_range(1) == 0) mask &= port_mask_t'($urandom);
    end while ($countones(mask) < 2);
    return mask;
  endfunction

  function automatic adm_req_t make_request(input int p, input int kind, input int unsigned len);
    adm_req_t request;
    request         = '0;
    request.src     = PortW'(p);
    request.tc      = CLASS_W'($urandom);
    request.pg      = PG_W'($urandom);
    request.len     = LEN_W'(len);
    request.cells   = len_to_cells(LEN_W'(len));
    request.ct      = 1'($urandom);
    request.targets = random_targets(1'b0);
    case (kind)
      1:       request.targets = '0;
      2: begin
        request.targets = random_targets(1'b1);
        request.mcast   = 1'b1;
      end
      3: begin
        request.len = ($urandom_range(1) == 0) ? '0 :
            LEN_W'($urandom_range(MAX_FRAME + 1, (1 << LEN_W) - 1));
        request.cells = len_to_cells(request.len);
        request.bad_len = 1'b1;
      end
      default: ;
    endcase
    return request;
  endfunction

  function automatic adm_req_t directed_request(input int p, input int pg, input int tc,
                                                input port_mask_t targets, input int cells);
    adm_req_t request;
    request         = '0;
    request.src     = PortW'(p);
    request.pg      = PG_W'(pg);
    request.tc      = CLASS_W'(tc);
    request.len     = LEN_W'(cells * CELL_BYTES);
    request.cells   = CELLS_W'(cells);
    request.targets = targets;
    request.mcast   = $countones(targets) > 1;
    return request;
  endfunction

  function automatic int unsigned random_len();
    case ($urandom_range(
        3
    ))
      0:       return $urandom_range(1, 128);
      1:       return $urandom_range(64, 1600);
      2:       return $urandom_range(1, MAX_FRAME);
      default: return (1 + $urandom_range(0, 71)) * CELL_BYTES - $urandom_range(0, 1);
    endcase
  endfunction

  function automatic int random_kind();
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < 3) return 1;
    if (roll < 6) return 3;
    if (roll < 18) return 2;
    return 0;
  endfunction

  task automatic send_request(input int p, input adm_req_t request);
    req_drive[p] = 1'b1;
    req_data[p]  = request;
  endtask

  // ---------------------------------------------------------------------------
  // Returns
  // ---------------------------------------------------------------------------

  function automatic int lowest(input port_mask_t mask);
    for (int p = 0; p < Ports; p++) if (mask[p]) return p;
    return -1;
  endfunction

  // Adds an admitted packet with a random fate: good and read, short, or
  // errored. Unicast reads free their cells, multicast cells are freed after
  // the last copy is read.
  task automatic add_packet(input adm_req_t request, input port_mask_t admitted);
    packet_t packet;
    int unsigned fate;
    packet.src        = request.src;
    packet.pg         = request.pg;
    packet.tc         = request.tc;
    packet.targets    = admitted;
    packet.reserved   = request.cells;
    packet.written    = request.cells;
    packet.errored    = 1'b0;
    packet.ret_due    = 1'b0;
    packet.hold       = hold_new;
    packet.ready_at   = cycle + (quick_return ? 2 : $urandom_range(2, 40));
    fate              = quick_return ? 1 : (keep_whole ? 2 : $urandom_range(9));
    if (fate == 0) begin
      packet.written = $urandom_range(1, request.cells);
      packet.ret_due = packet.written < packet.reserved;
    end else if (fate == 1) begin
      packet.written = quick_return ? 0 : $urandom_range(0, request.cells);
      packet.errored = 1'b1;
      packet.ret_due = 1'b1;
    end
    packet.deq_left   = packet.errored ? '0 : admitted;
    packet.read_mask  = packet.errored ? '0 : admitted;
    packet.reads_left = packet.written;
    packet.buf_owed   = packet.written;
    packets.push_back(packet);
  endtask

  // Picks return events for this cycle within the per-bank and per-port
  // limits. A port has at most one cell read per cycle, as the read scheduler
  // grants it.
  task automatic schedule_returns(input int unsigned intensity);
    bit bank_busy[Banks];
    bit walker_busy[Banks];
    bit port_ret_busy[Ports];
    bit port_read_busy[Ports];
    for (int b = 0; b < Banks; b++) begin
      bank_busy[b]   = 1'b0;
      walker_busy[b] = 1'b0;
    end
    for (int p = 0; p < Ports; p++) begin
      port_ret_busy[p]  = 1'b0;
      port_read_busy[p] = 1'b0;
    end
    for (int k = packets.size() - 1; k >= 0; k--) begin
      int src;
      if (packets[k].hold || packets[k].ready_at > cycle || $urandom_range(99) >= intensity)
        continue;
      src = packets[k].src;

      // End-of-packet return comes first
      if (packets[k].ret_due) begin
        if (port_ret_busy[src]) continue;
        port_ret_busy[src]             = 1'b1;
        ret_drive[src].valid           = 1'b1;
        ret_drive[src].src             = PortW'(src);
        ret_drive[src].pg              = PG_W'(packets[k].pg);
        ret_drive[src].tc              = CLASS_W'(packets[k].tc);
        ret_drive[src].targets         = packets[k].targets;
        ret_drive[src].buf_cells       = CELLS_W'(packets[k].reserved - packets[k].written);
        ret_drive[src].queue_cells     = packets[k].errored ?
            CELLS_W'(packets[k].reserved) : CELLS_W'(packets[k].reserved - packets[k].written);
        ret_drive[src].desc            = packets[k].errored;
        packets[k].ret_due             = 1'b0;
        continue;
      end

      // Dequeues, then reads of every copy, then frees of multicast cells
      if (packets[k].deq_left != '0) begin
        int t;
        t = lowest(packets[k].deq_left);
        if (deq_drive[t]) continue;
        deq_drive[t] = 1'b1;
        packets[k].deq_left[t] = 1'b0;
        continue;
      end
      if (walker_pct != 0 && packets[k].read_mask == '0 && packets[k].buf_owed > 0 &&
          $urandom_range(99) < walker_pct) begin
        int b;
        b = $urandom_range(Banks - 1);
        if (walker_busy[b]) continue;
        walker_busy[b] = 1'b1;
        walker_free(b, src, packets[k].pg);
        packets[k].buf_owed--;
      end else if (packets[k].read_mask != '0 || packets[k].buf_owed > 0) begin
        int b;
        int t;
        bit unicast;
        b = $urandom_range(Banks - 1);
        if (bank_busy[b]) continue;
        if (packets[k].read_mask != '0) begin
          t = lowest(packets[k].read_mask);
          if (packets[k].reads_left == 0) begin
            t = lowest(packets[k].read_mask & ~(port_mask_t'(1) << t));
          end
          if (t >= 0 && port_read_busy[t]) continue;
          if (t >= 0) port_read_busy[t] = 1'b1;
        end
        bank_busy[b] = 1'b1;
        unicast = $countones(packets[k].targets) == 1 && !packets[k].errored;
        rel_drive[b].valid = 1'b1;
        rel_drive[b].src   = PortW'(src);
        rel_drive[b].pg    = PG_W'(packets[k].pg);
        rel_drive[b].tc    = CLASS_W'(packets[k].tc);
        if (packets[k].read_mask != '0 && packets[k].reads_left == 0) begin
          packets[k].read_mask[lowest(packets[k].read_mask)] = 1'b0;
          packets[k].reads_left = packets[k].written;
        end
        if (packets[k].read_mask != '0) begin
          t = lowest(packets[k].read_mask);
          rel_drive[b].queue_cell = 1'b1;
          rel_drive[b].dst        = PortW'(t);
          rel_drive[b].buf_cell   = unicast && packets[k].buf_owed > 0;
          if (rel_drive[b].buf_cell) packets[k].buf_owed--;
          packets[k].reads_left--;
          if (packets[k].reads_left == 0) begin
            packets[k].read_mask[t] = 1'b0;
            packets[k].reads_left   = packets[k].written;
          end
        end else begin
          rel_drive[b].buf_cell = 1'b1;
          rel_drive[b].dst      = PortW'($urandom);
          packets[k].buf_owed--;
        end
      end
      if (packets[k].buf_owed == 0 && packets[k].read_mask == '0 && !packets[k].ret_due &&
          packets[k].deq_left == '0) begin
        packets.delete(k);
      end
    end

    // Reads by the walker or by copies that neither free nor return
    for (int b = 0; b < Banks; b++) begin
      if (!bank_busy[b] && $urandom_range(99) < 3) begin
        rel_drive[b].valid = 1'b1;
        rel_drive[b].src   = PortW'($urandom);
        rel_drive[b].dst   = PortW'($urandom);
      end
    end
  endtask

  // Frees count buffer cells of a group ahead of its packets' reads, at most
  // one per bank and cycle
  task automatic free_cells(input int src, input int pg, input int count);
    while (count > 0) begin
      int sent;
      sent = 0;
      foreach (packets[k]) begin
        if (packets[k].src != src || packets[k].pg != pg) continue;
        while (packets[k].buf_owed > 0 && count > 0 && sent < Banks) begin
          rel_drive[sent].valid    = 1'b1;
          rel_drive[sent].buf_cell = 1'b1;
          rel_drive[sent].src      = PortW'(src);
          rel_drive[sent].pg       = PG_W'(pg);
          packets[k].buf_owed--;
          count--;
          sent++;
        end
      end
      if (sent == 0) fail("no cells left to free in the group");
      step();
    end
  endtask

  task automatic walker_free(input int b, input int src, input int pg);
    wk_drive[b]               = 1'b1;
    wk_data[b]                = '0;
    wk_data[b].addr.bank      = BankW'(b);
    wk_data[b].addr.row       = RowW'($urandom);
    wk_data[b].free           = 1'b1;
    wk_data[b].src            = PortW'(src);
    wk_data[b].pg             = PG_W'(pg);
  endtask

  // A release free of the walker, on a bank whose release_cell frees no cell
  task automatic release_free(input int b, input int src, input int pg);
    rf_drive[b]          = 1'b1;
    rf_data[b]           = '0;
    rf_data[b].addr.bank = BankW'(b);
    rf_data[b].addr.row  = RowW'($urandom);
    rf_data[b].free      = 1'b1;
    rf_data[b].src       = PortW'(src);
    rf_data[b].pg        = PG_W'(pg);
  endtask

  // Frees count buffer cells of a group in cycles that each carry up to
  // Banks bank releases and Banks walker discard frees of that group, and
  // release frees on the banks without a bank release
  task automatic free_mixed(input int src, input int pg, input int count);
    while (count > 0) begin
      int released;
      int walked;
      int freed;
      released = 0;
      walked   = 0;
      freed    = 0;
      foreach (packets[k]) begin
        if (packets[k].src != src || packets[k].pg != pg) continue;
        while (packets[k].buf_owed > 0 && count > 0 && released + walked + freed < 2 * Banks) begin
          int kind;
          kind = $urandom_range(2);
          if (kind == 0 && released + freed == Banks) kind = 1;
          if (kind == 2 && released + freed == Banks) kind = 1;
          if (kind == 1 && walked == Banks) kind = 0;
          if (kind == 0) begin
            rel_drive[released].valid    = 1'b1;
            rel_drive[released].buf_cell = 1'b1;
            rel_drive[released].src      = PortW'(src);
            rel_drive[released].pg       = PG_W'(pg);
            released++;
          end else if (kind == 1) begin
            walker_free(walked, src, pg);
            walked++;
          end else begin
            release_free(Banks - 1 - freed, src, pg);
            freed++;
          end
          packets[k].buf_owed--;
          count--;
        end
      end
      if (released + walked + freed == 0) fail("no cells left to free in the group");
      step();
    end
  endtask

  // Takes one owed buffer cell from a packet of the group
  function automatic bit owe_one(input int src, input int pg);
    foreach (packets[k]) begin
      if (packets[k].src == src && packets[k].pg == pg && packets[k].buf_owed > 0) begin
        packets[k].buf_owed--;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Walker discard and release frees and bank releases of one group in
  // cycles w and w+1, which meet in the counter block's group sum
  task automatic free_staggered(input int src, input int pg);
    for (int b = 0; b < Banks; b++) begin
      if (!owe_one(src, pg)) fail("no cells left to free in the group");
      walker_free(b, src, pg);
      if (!owe_one(src, pg)) fail("no cells left to free in the group");
      release_free(b, src, pg);
    end
    step();
    for (int b = 0; b < Banks; b++) begin
      if (!owe_one(src, pg)) fail("no cells left to free in the group");
      rel_drive[b].valid    = 1'b1;
      rel_drive[b].buf_cell = 1'b1;
      rel_drive[b].src      = PortW'(src);
      rel_drive[b].pg       = PG_W'(pg);
    end
    step();
  endtask

  // Walker frees seen, and cycles in which a walker free and a bank release
  // name the same group
  task automatic count_walker_frees();
    bit released[Ports][PGS];
    bit meet;
    for (int i = 0; i < Ports; i++) begin
      for (int g = 0; g < PGS; g++) released[i][g] = 1'b0;
    end
    for (int b = 0; b < Banks; b++) begin
      if (rel_drive[b].valid && rel_drive[b].buf_cell) begin
        released[rel_drive[b].src][rel_drive[b].pg] = 1'b1;
      end
    end
    meet = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      if (wk_drive[b]) begin
        walker_frees++;
        if (released[wk_data[b].src][wk_data[b].pg]) meet = 1'b1;
      end
      if (rf_drive[b]) begin
        walker_frees++;
        release_frees++;
        if (rel_drive[b].valid && rel_drive[b].buf_cell) fail("release free beside a read free");
        if (released[rf_data[b].src][rf_data[b].pg]) meet = 1'b1;
      end
    end
    if (meet) walker_meets++;
  endtask

  task automatic release_holds();
    foreach (packets[k]) packets[k].hold = 1'b0;
    hold_new = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle checks
  // ---------------------------------------------------------------------------

  task automatic check_outputs();
    for (int p = 0; p < Ports; p++) begin
      if ($isunknown(adm_rsp_valid[p])) fail($sformatf("adm_rsp_valid[%0d] unknown", p));
      if ($isunknown(adm_event[p].valid)) fail($sformatf("adm_event[%0d] unknown", p));
      if (adm_event[p].valid !== adm_rsp_valid[p]) begin
        fail($sformatf("port %0d admission event and response out of step", p));
      end

      // Responses, exactly RspLatency cycles after the request
      if (rsp_queue[p].size() > 0 && rsp_queue[p][0].due < cycle) begin
        fail($sformatf("port %0d response missing %0d cycles after request", p, RspLatency));
      end
      if (adm_rsp_valid[p]) begin
        pending_rsp_t expected;
        if (rsp_queue[p].size() == 0 || rsp_queue[p][0].due != cycle) begin
          fail($sformatf("port %0d response without a request %0d cycles earlier", p, RspLatency));
        end
        expected = rsp_queue[p].pop_front();
        judge_response(p, expected, adm_rsp[p], adm_event[p]);
      end
    end
    check_xoff();
  endtask

  function automatic string mask_text(input port_mask_t mask);
    return $sformatf("%h", mask);
  endfunction

  task automatic judge_response(input int p, input pending_rsp_t expected, input adm_rsp_t seen,
                                input adm_event_t event_seen);
    decision_t  d;
    adm_req_t   request;
    port_mask_t refused;
    drop_e      reason;
    rule_e      rule;
    d       = expected.exact;
    request = expected.request;
    if ($isunknown(seen) || $isunknown(event_seen)) begin
      fail($sformatf("port %0d response or event has unknown bits", p));
    end

    // Response against event and request
    if (seen.ct !== request.ct) fail($sformatf("port %0d cut-through flag not copied", p));
    if (seen.accept !== (seen.targets != '0)) begin
      fail($sformatf("port %0d accept %0b with targets %h", p, seen.accept, seen.targets));
    end
    if ((seen.targets & ~request.targets) != '0) begin
      fail($sformatf("port %0d admitted %h, not requested (%h)", p, seen.targets, request.targets));
    end
    if (seen.ecn && !seen.accept) fail($sformatf("port %0d marked a dropped frame", p));
    refused = (d.rule == RULE_EARLY) ? '0 : request.targets & ~seen.targets;
    if (event_seen.frame_drop !== !seen.accept || event_seen.admitted !== seen.targets ||
        event_seen.refused !== refused || event_seen.ecn !== seen.ecn ||
        event_seen.tc !== request.tc || event_seen.pg !== request.pg) begin
      fail($sformatf(
           "port %0d event drop %0b admitted %h refused %h ecn %0b tc %0d pg %0d, response %h/%0b",
           p,
           event_seen.frame_drop,
           event_seen.admitted,
           event_seen.refused,
           event_seen.ecn,
           event_seen.tc,
           event_seen.pg,
           seen.targets,
           seen.ecn
           ));
    end
    if (seen.reason !== (seen.accept ? DROP_NONE : event_seen.reason)) begin
      fail($sformatf("port %0d response reason %s, event %s", p, seen.reason.name(),
                     event_seen.reason.name()));
    end
    if (seen.accept && refused == '0 && event_seen.reason !== DROP_NONE) begin
      fail($sformatf("port %0d fully admitted with reason %s", p, event_seen.reason.name()));
    end

    rule = d.rule;
    if (d.rule == RULE_EARLY) begin
      if (seen.accept || event_seen.reason !== d.early) begin
        fail($sformatf("port %0d request-alone drop: accept %0b reason %s, expected %s", p,
                       seen.accept, event_seen.reason.name(), d.early.name()));
      end
    end else if (!expected.loose || !d.near_edge) begin
      // Exact: every sure target admitted, nothing beyond the WRED draws
      if ((d.sure & ~seen.targets) != '0 || (seen.targets & ~(d.sure | d.maybe)) != '0) begin
        fail($sformatf(
             "port %0d admitted %h, model %s admits %h maybe %h (cells %0d pg %0d tc %0d targets %h)",
             p,
             seen.targets,
             rule_text(d.rule),
             d.sure,
             d.maybe,
             request.cells,
             request.pg,
             request.tc,
             request.targets
             ));
      end
      if (seen.ecn && (seen.targets & d.mark) == '0) begin
        fail($sformatf("port %0d marked with no target between the WRED thresholds", p));
      end
      reason = expected_reason(d, request, refused);
      if (event_seen.reason !== reason) begin
        fail($sformatf("port %0d reason %s, model %s (refused %h)", p, event_seen.reason.name(),
                       reason.name(), refused));
      end
    end else begin
      // Within the slack any outcome may come, with a rule's reason
      decision_t now;
      logic [7:0] allowed;
      allowed = loose_reasons();
      if (!allowed[event_seen.reason]) begin
        fail($sformatf("port %0d reason %s in a loose decision", p, event_seen.reason.name()));
      end
      if ((seen.targets != '0) != (d.sure != '0)) loose_flips++;
      now = model_eval(request, 0, 0);
      rule = now.rule;
      if (rule == RULE_DROP) begin
        rule = cfg.class_lossless[request.tc] ? RULE_HEADROOM : RULE_SHARED_LOSSY;
      end
      split_exact = 1'b0;
    end

    if (seen.accept) begin
      model_charge(request, rule, seen.targets);
      add_packet(request, seen.targets);
      admits++;
      if ($countones(seen.targets) > 1) mcast_admits++;
      if (refused != '0) partial_admits++;
      if (seen.ecn) marks++;
    end
    if (refused != '0 || !seen.accept) reason_seen[event_seen.reason]++;

    if (expected.watched) begin
      wred_trials++;
      wred_expected += expected.probability;
      wred_variance += expected.probability * (1.0 - expected.probability);
      if (cfg.class_ecn[request.tc] ? seen.ecn : !seen.accept) wred_hits++;
    end

    last_rsp_cycle[p] = cycle;
    last_admitted[p]  = seen.targets;
    last_reason[p]    = event_seen.reason;
    last_refused[p]   = refused;
    decisions++;
  endtask

  // XOFF rises within 16 cycles of a trigger that stays, falls only after the
  // model was calm in the recent cycles, and is low for lossy groups.
  task automatic check_xoff();
    bit settled;
    if (cfg !== cfg_last) cfg_changed_at = cycle;
    cfg_last = cfg;
    settled  = cycle - cfg_changed_at > CfgSettle;
    for (int i = 0; i < Ports; i++) begin
      for (int g = 0; g < PGS; g++) begin
        bit now;
        now = xoff[i][g];
        if ($isunknown(xoff[i][g])) fail($sformatf("xoff[%0d][%0d] unknown", i, g));
        calm_hist[i][g] = {calm_hist[i][g][CalmWindow-2:0], xoff_calm(i, g)};
        if (settled && !cfg.class_lossless[g] && now) begin
          fail($sformatf("xoff[%0d][%0d] high for a lossy group", i, g));
        end
        if (settled && split_exact && cfg.class_lossless[g]) begin
          if (now) begin
            trig_since[i][g] = 0;
          end else if (xoff_trigger(i, g)) begin
            if (trig_since[i][g] == 0) trig_since[i][g] = cycle;
            else if (cycle - trig_since[i][g] > XoffLimit + XoffLag) begin
              fail($sformatf(
                   "xoff[%0d][%0d] low %0d cycles after its trigger (headroom %0d shared %0d point %0d)",
                   i,
                   g,
                   cycle - trig_since[i][g],
                   model_headroom_used[i][g],
                   model_shared_used[i][g],
                   xoff_point(g)
                   ));
            end
          end else begin
            trig_since[i][g] = 0;
          end
          if (xoff_last[i][g] && !now && calm_hist[i][g] == '0) begin
            fail($sformatf(
                 "xoff[%0d][%0d] fell with headroom %0d shared %0d XON level %0d",
                 i,
                 g,
                 model_headroom_used[i][g],
                 model_shared_used[i][g],
                 xon_level(g)
                 ));
          end
        end else begin
          trig_since[i][g] = 0;
        end
        if (!xoff_last[i][g] && now) xoff_rises++;
        if (xoff_last[i][g] && !now) xoff_falls++;
        xoff_last[i][g] = now;
      end
    end
  endtask

  // The unit's counters lag the model, which charges at the response, so each
  // sample is judged a few cycles later against the model values around it.
  // Headroom use and the pool total depend on the split of a frame between
  // pools, which the model only knows while every decision was exact.
  task automatic check_counts();
    for (int q = 0; q < Queues; q++) begin
      if ($isunknown(queue_cells[q])) fail($sformatf("queue_cells[%0d] unknown", q));
      seen_hist[cycle%History][q] = queue_cells[q];
    end
    for (int i = 0; i < Ports; i++) begin
      for (int g = 0; g < PGS; g++) begin
        if ($isunknown(pg_usage[i][g])) fail($sformatf("pg_usage[%0d][%0d] unknown", i, g));
        seen_hist[cycle%History][UsageBase+i*PGS+g]    = pg_usage[i][g].used;
        seen_hist[cycle%History][HeadroomBase+i*PGS+g] = pg_usage[i][g].headroom;
      end
    end
    seen_hist[cycle%History][TotalIndex] = shared_used_total;
    if (cycle < hist_valid_from + CountAhead + CountBehind) return;
    for (int k = 0; k < Tracked; k++) begin
      int unsigned sample;
      bit          match;
      if (k >= HeadroomBase && !split_exact) continue;
      sample = seen_hist[(cycle-CountAhead)%History][k];
      match  = 1'b0;
      for (int unsigned j = 0; j <= CountAhead + CountBehind; j++) begin
        if (model_hist[(cycle-j)%History][k] == sample) match = 1'b1;
      end
      if (!match) begin
        fail($sformatf(
             "%s = %0d at cycle %0d, model %0d",
             counter_name(k),
             sample,
             cycle - CountAhead,
             model_hist[(cycle-CountAhead)%History][k]
             ));
      end
    end
  endtask

  function automatic string counter_name(input int k);
    if (k < UsageBase) return $sformatf("queue_cells[%0d]", k);
    if (k < HeadroomBase)
      return $sformatf("pg_usage[%0d][%0d].used", (k - UsageBase) / PGS, (k - UsageBase) % PGS);
    if (k < TotalIndex)
      return $sformatf(
          "pg_usage[%0d][%0d].headroom", (k - HeadroomBase) / PGS, (k - HeadroomBase) % PGS
      );
    return "shared_used_total";
  endfunction

  task automatic record_model();
    for (int q = 0; q < Queues; q++) model_hist[cycle%History][q] = model_queue[q];
    for (int i = 0; i < Ports; i++) begin
      for (int g = 0; g < PGS; g++) begin
        model_hist[cycle%History][UsageBase+i*PGS+g] = model_min_used[i][g] +
            model_shared_used[i][g] + model_headroom_used[i][g];
        model_hist[cycle%History][HeadroomBase+i*PGS+g] = model_headroom_used[i][g];
      end
    end
    model_hist[cycle%History][TotalIndex] = model_shared_total;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  task automatic clear_drive();
    for (int p = 0; p < Ports; p++) begin
      req_drive[p] = 1'b0;
      req_data[p]  = '0;
      ret_drive[p] = '0;
      deq_drive[p] = 1'b0;
    end
    for (int b = 0; b < Banks; b++) begin
      rel_drive[b] = '0;
      wk_drive[b]  = 1'b0;
      wk_data[b]   = '0;
      rf_drive[b]  = 1'b0;
      rf_data[b]   = '0;
    end
  endtask

  // Inputs change just after the falling edge, once the test thread has set
  // up the cycle, and outputs are sampled just before the rising edge.
  // Requests are decided against the model before this cycle's returns are
  // applied, because same-cycle events are not seen.
  always begin
    @(negedge clk);
    #1;
    for (int p = 0; p < Ports; p++) begin
      adm_req_valid[p] = req_drive[p];
      adm_req[p]       = req_data[p];
      charge_ret[p]    = ret_drive[p];
      deq_valid[p]     = deq_drive[p];
    end
    for (int b = 0; b < Banks; b++) begin
      release_cell[b]  = rel_drive[b];
      wk_free_valid[b] = wk_drive[b];
      wk_free[b]       = wk_data[b];
      rel_free_valid[b] = rf_drive[b];
      rel_free[b]       = rf_data[b];
    end
    #3;
    if (in_reset) begin
      for (int p = 0; p < Ports; p++) begin
        if (adm_rsp_valid[p] !== 1'b0) fail($sformatf("response on port %0d in reset", p));
        if (adm_event[p].valid !== 1'b0) fail($sformatf("adm_event on port %0d in reset", p));
        if (xoff[p] !== '0) fail($sformatf("xoff[%0d] high in reset", p));
      end
    end else begin
      check_outputs();
      for (int p = 0; p < Ports; p++) begin
        if (req_drive[p]) begin
          pending_rsp_t entry;
          int t;
          entry.due         = cycle + RspLatency;
          entry.request     = req_data[p];
          entry.exact       = model_decide(req_data[p]);
          entry.loose       = loose_mode;
          entry.watched     = 1'b0;
          entry.probability = 0.0;
          t = lowest(req_data[p].targets);
          if (watch_queue >= 0 && entry.exact.rule == RULE_SHARED_LOSSY &&
              req_data[p].targets == (port_mask_t'(1) << (watch_queue / CLASSES)) &&
              int'(req_data[p].tc) == watch_queue % CLASSES && entry.exact.queue_fail == '0 &&
              entry.exact.desc_fail == '0 &&
              model_avg_cells(watch_queue) >= int'(cfg.wred_min[watch_queue%CLASSES] + WredTol) &&
              model_avg_cells(watch_queue) + int'(WredTol) < int'(cfg.wred_max[watch_queue%CLASSES])) begin
            entry.watched     = 1'b1;
            entry.probability = wred_probability(watch_queue);
          end
          if (entry.exact.on_edge) exact_edges++;
          rsp_queue[p].push_back(entry);
        end
      end
      // Walker frees reach the counters a cycle after bank releases
      count_walker_frees();
      for (int b = 0; b < Banks; b++) begin
        model_release(rel_drive[b]);
        if (wk_late[b]) model_walker_free(wk_late_data[b]);
        if (rf_late[b]) model_walker_free(rf_late_data[b]);
        wk_late[b]      = wk_drive[b];
        wk_late_data[b] = wk_data[b];
        rf_late[b]      = rf_drive[b];
        rf_late_data[b] = rf_data[b];
      end
      for (int p = 0; p < Ports; p++) begin
        model_return(ret_drive[p]);
        if (deq_drive[p]) model_dequeue(p);
      end
      model_sweep_step();
      record_model();
      check_counts();
    end
    cycle++;
    if (cycle > cycle_limit) fail("watchdog expired");
    clear_drive();
  end

  task automatic step();
    @(negedge clk);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    clear_drive();
    rst_n    = 1'b0;
    in_reset = 1'b1;
    repeat (cycles) step();
    rst_n = 1'b1;
    step();
    in_reset = 1'b0;
    for (int p = 0; p < Ports; p++) rsp_queue[p].delete();
    packets.delete();
    model_reset();
    for (int b = 0; b < Banks; b++) begin
      wk_late[b] = 1'b0;
      rf_late[b] = 1'b0;
    end
    split_exact     = 1'b1;
    hold_new        = 1'b0;
    hist_valid_from = cycle;
    for (int h = 0; h < History; h++) begin
      for (int k = 0; k < Tracked; k++) model_hist[h][k] = 0;
    end
    for (int i = 0; i < Ports; i++) begin
      for (int g = 0; g < PGS; g++) begin
        trig_since[i][g] = 0;
        xoff_last[i][g]  = 1'b0;
        calm_hist[i][g]  = '1;
      end
    end
  endtask

  // Lets every response arrive and every packet return its charges
  task automatic drain();
    int unsigned guard;
    guard = 0;
    release_holds();
    quick_return = 1'b0;
    while (packets.size() > 0 || outstanding() > 0) begin
      schedule_returns(loose_mode ? 60 : ((cycle % Period == Period / 2) ? 80 : 0));
      step();
      guard++;
      if (guard > 40000) fail("returns never drained");
    end
    repeat (CountAhead + CountBehind + 2) step();
    for (int q = 0; q < Queues; q++) begin
      if (queue_cells[q] !== '0)
        fail($sformatf("queue_cells[%0d] = %0d after all returns", q, queue_cells[q]));
    end
    if (!model_empty()) fail("testbench model not empty after all returns");
    split_exact = 1'b1;
  endtask

  function automatic int unsigned outstanding();
    int unsigned count;
    count = 0;
    for (int p = 0; p < Ports; p++) count += rsp_queue[p].size();
    return count;
  endfunction

  // One request per Period cycles on a random set of ports, returns half a
  // period away, so that no counter lag can reach a decision.
  task automatic spaced_traffic(input int unsigned periods, input int unsigned max_ports,
                                input int unsigned return_pct);
    loose_mode = 1'b0;
    for (int k = 0; k < periods; k++) begin
      int unsigned count;
      count = $urandom_range(1, max_ports);
      for (int unsigned n = 0; n < count; n++) begin
        int p;
        p = $urandom_range(Ports - 1);
        send_request(p, make_request(p, random_kind(), random_len()));
      end
      for (int c = 0; c < Period; c++) begin
        if (c == Period / 2) schedule_returns(return_pct);
        step();
      end
    end
  endtask

  // One directed request, then the rest of a period
  task automatic send_spaced(input adm_req_t request);
    send_request(int'(request.src), request);
    repeat (Period) step();
  endtask

  task automatic expect_xoff(input int i, input int g, input bit level, input string what);
    if (xoff[i][g] !== level) begin
      fail($sformatf("%s: xoff[%0d][%0d] = %0b, expected %0b", what, i, g, xoff[i][g], level));
    end
  endtask

  task automatic expect_last(input int p, input port_mask_t admitted, input drop_e reason,
                             input string what);
    if (last_admitted[p] !== admitted || last_reason[p] !== reason) begin
      fail($sformatf("%s: admitted %h reason %s, expected %h %s", what, last_admitted[p],
                     last_reason[p].name(), admitted, reason.name()));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Walks one group through its minimum, the shared pool and the queue and
  // descriptor limits, one spaced request at a time
  task automatic test_rules();
    config_default();
    for (int g = 0; g < PGS; g++) cfg.pg_min[g] = 16'd20;
    cfg.shared_size      = CellCountW'(400);
    cfg.slice_desc_limit = 16'd6;
    cfg.port_desc_limit  = 16'd4;
    cfg.class_lossless   = 8'h80;
    for (int c = 0; c < CLASSES; c++) cfg.queue_dt_shift[c] = 3'd2;
    repeat (4) step();
    for (int round = 0; round < 400; round++) begin
      adm_req_t request;
      int p;
      p = $urandom_range(3);
      request = make_request(p, 0, $urandom_range(1, 2000));
      request.pg = PG_W'($urandom_range(1));
      request.tc = CLASS_W'(($urandom_range(3) == 0) ? 7 : $urandom_range(1));
      request.targets = port_mask_t'(1) << $urandom_range(3);
      send_request(p, request);
      for (int c = 0; c < Period; c++) begin
        if (c == Period / 2 && round % 4 == 3) schedule_returns(30);
        step();
      end
    end
    if (admits_min == 0 || exact_edges == 0) fail("minimum or threshold edge never reached");
    for (int r = int'(DROP_SHARED); r <= int'(DROP_DESC); r++) begin
      if (reason_seen[r] == 0) begin
        drop_e reason;
        reason = drop_e'(r);
        fail($sformatf("drop reason %s never produced", reason.name()));
      end
    end
    drain();
  endtask

  // Request-alone drops: length and empty target set
  task automatic test_reasons();
    config_default();
    repeat (4) step();
    for (int round = 0; round < 200; round++) begin
      int p;
      p = $urandom_range(Ports - 1);
      send_request(p, make_request(p, (round % 2 == 0) ? 1 : 3, random_len()));
      repeat (1 + $urandom_range(2)) step();
    end
    drain();
    if (reason_seen[DROP_LENGTH] == 0 || reason_seen[DROP_EMPTY] == 0) begin
      fail("a request-alone drop reason was never produced");
    end
  endtask

  task automatic test_spaced_random();
    for (int round = 0; round < 6; round++) begin
      config_random();
      repeat (4) step();
      spaced_traffic(600, 3, 40);
      drain();
    end
    if (exact_edges == 0) fail("no decision fell on a threshold edge");
    if (mcast_admits == 0 || partial_admits == 0) fail("no multicast frame pruned");
  endtask

  // Sixteen requests in one cycle decide against the same counters
  task automatic test_burst();
    for (int round = 0; round < 8; round++) begin
      config_random();
      cfg.shared_size = CellCountW'($urandom_range(1000, 6000));
      repeat (4) step();
      for (int k = 0; k < 30; k++) begin
        for (int p = 0; p < Ports; p++) begin
          adm_req_t request;
          request = make_request(p, (k % 5 == 4) ? random_kind() : 0, random_len());
          if (k % 3 == 0) request.pg = PG_W'(round % PGS);
          if (k % 3 == 1) request.targets = port_mask_t'(1) << (round % Ports);
          send_request(p, request);
        end
        for (int c = 0; c < Period; c++) begin
          if (c == Period / 2) schedule_returns(15);
          step();
        end
      end
      drain();
    end
  endtask

  // Random requests from a share of the ports, and returns, for one cycle
  task automatic request_cycle(input int unsigned percent);
    for (int p = 0; p < Ports; p++) begin
      if ($urandom_range(99) < percent)
        send_request(p, make_request(p, random_kind(), random_len()));
    end
    schedule_returns(10);
    step();
  endtask

  // Requests every cycle with returns in any cycle, judged within the slack
  task automatic dense_burst(input int unsigned cycles);
    loose_mode = 1'b1;
    for (int c = 0; c < cycles; c++) request_cycle(25);
    drain();
    loose_mode = 1'b0;

    // Counters must be exact again once the burst has drained
    spaced_traffic(100, 3, 40);
    drain();
  endtask

  task automatic test_dense_random();
    for (int round = 0; round < 4; round++) begin
      config_random();
      cfg.shared_size = CellCountW'($urandom_range(2000, 12000));
      repeat (4) step();
      dense_burst(4000);
    end
  endtask

  // Fill, then return everything through releases, end-of-packet returns and
  // dequeues, then check exact decisions from the empty state
  task automatic test_returns();
    config_default();
    for (int g = 0; g < PGS; g++) begin
      cfg.pg_min[g]      = 16'd40;
      cfg.pg_dt_shift[g] = 3'd0;
    end
    cfg.shared_size = CellCountW'(5000);
    repeat (4) step();
    loose_mode = 1'b0;
    for (int k = 0; k < 300; k++) begin
      for (int p = 0; p < 4; p++) begin
        int port;
        port = $urandom_range(Ports - 1);
        send_request(port, make_request(port, (k % 4 == 0) ? 2 : 0, random_len()));
      end
      repeat (Period) step();
    end
    drain();
    spaced_traffic(200, 4, 40);
    drain();
  endtask

  task automatic test_reset();
    for (int round = 0; round < 4; round++) begin
      config_random();
      repeat (4) step();
      loose_mode = 1'b1;
      for (int c = 0; c < 600 + $urandom_range(600); c++) request_cycle(20);
      apply_reset(1 + $urandom_range(3));
      repeat (CountAhead + CountBehind + 2) step();
      for (int q = 0; q < Queues; q++) begin
        if (queue_cells[q] !== '0)
          fail($sformatf("queue_cells[%0d] = %0d after reset", q, queue_cells[q]));
      end
      spaced_traffic(200, 3, 40);
      drain();
    end
  endtask

  // A lossless frame that fits neither minimum nor shared space goes to
  // headroom and raises XOFF at once, with the dynamic threshold below the
  // XOFF point. Headroom is scaled by the speed of the ingress port.
  task automatic test_headroom_xoff();
    int unsigned rise_at;
    config_default();
    cfg.class_lossless = 8'h08;
    for (int g = 0; g < PGS; g++) begin
      cfg.pg_min[g]      = 16'd0;
      cfg.pg_dt_shift[g] = 3'd3;
    end
    cfg.shared_size   = CellCountW'(560);
    cfg.port_speed[2] = SPEED_W'(SPEED_25G);
    hold_new          = 1'b1;
    repeat (CfgSettle + 2) step();

    // 72 cells against a threshold of 70: headroom, XOFF within 16 cycles
    send_request(1, directed_request(1, 3, 3, port_mask_t'(1) << 5, 72));
    repeat (RspLatency + 1) step();
    expect_last(1, port_mask_t'(1) << 5, DROP_NONE, "first frame into headroom");
    if (admits_headroom != 1) fail("first frame not charged to headroom");
    rise_at = 0;
    for (int c = 0; c < int'(XoffLimit); c++) begin
      if (xoff[1][3] === 1'b1) begin
        rise_at = c + 1;
        break;
      end
      step();
    end
    if (rise_at == 0) fail("XOFF not raised within 16 cycles of a headroom admission");
    $display("headroom_xoff: XOFF %0d cycles after the decision", rise_at + 1);
    for (int g = 0; g < PGS; g++) if (g != 3) expect_xoff(1, g, 1'b0, "other groups");

    // Fill the headroom of 420 cells, then drop as lossless
    for (int k = 0; k < 6; k++) send_spaced(directed_request(1, 3, 3, port_mask_t'(1) << 5, 72));
    if (admits_headroom != 5) fail($sformatf("%0d headroom admits, expected 5", admits_headroom));
    if (reason_seen[DROP_LOSSLESS] != 2) fail("full headroom did not drop lossless frames");

    // 25G port: 105 cells of headroom
    send_spaced(directed_request(2, 3, 3, port_mask_t'(1) << 6, 72));
    send_spaced(directed_request(2, 3, 3, port_mask_t'(1) << 6, 72));
    expect_last(2, '0, DROP_LOSSLESS, "second frame beyond the 25G headroom");
    send_spaced(directed_request(2, 3, 3, port_mask_t'(1) << 6, 33));
    expect_last(2, port_mask_t'(1) << 6, DROP_NONE, "frame filling the 25G headroom exactly");
    expect_xoff(2, 3, 1'b1, "25G port in headroom");

    // A lossy class of the same group takes no headroom
    send_spaced(directed_request(3, 3, 1, port_mask_t'(1) << 7, 72));
    expect_last(3, '0, DROP_SHARED, "lossy frame beyond the shared threshold");
    expect_xoff(3, 3, 1'b0, "lossy frame in a lossless group");

    // Incast of lossless frames from 15 ports into one port
    for (int k = 0; k < 40; k++) begin
      for (int p = 1; p < Ports; p++) begin
        if (p != 1 && p != 2) send_request(p, directed_request(p, 3, 3, port_mask_t'(1), 10));
      end
      repeat (Period) step();
    end
    for (int p = 4; p < Ports; p++) expect_xoff(p, 3, 1'b1, "incast sender");
    drain();
    repeat (XoffLimit) step();
    for (int p = 0; p < Ports; p++) expect_xoff(p, 3, 1'b0, "all cells returned");
    if (xoff_rises < 14 || xoff_falls < 14) fail("XOFF rose or fell too rarely");
  endtask

  // DR-14: shared use 100, XOFF point 150, hysteresis 20, a 72-cell frame
  // into headroom. XOFF stays until the headroom is empty and shared use is
  // below the clear level, and returns are credited to headroom first.
  task automatic test_xon_hysteresis();
    config_default();
    cfg.class_lossless = 8'h01;
    cfg.pg_min[0]      = 16'd0;
    cfg.pg_dt_shift[0] = 3'd0;
    cfg.pg_xoff[0]     = 16'd150;
    cfg.xon_hyst       = 16'd20;
    cfg.shared_size    = CellCountW'(250);
    hold_new           = 1'b1;
    repeat (CfgSettle + 2) step();

    for (int k = 0; k < 10; k++) send_spaced(directed_request(0, 0, 0, port_mask_t'(1) << 4, 10));
    repeat (XoffLimit) step();
    expect_xoff(0, 0, 1'b0, "shared use 100 below the XOFF point 150");

    send_spaced(directed_request(0, 0, 0, port_mask_t'(1) << 4, 72));
    if (admits_headroom != 1) fail("72-cell frame not charged to headroom");
    repeat (XoffLimit) step();
    expect_xoff(0, 0, 1'b1, "frame in headroom");

    // 71 of its cells back: one cell of headroom left, XOFF holds
    free_cells(0, 0, 71);
    repeat (3 * XoffLimit) step();
    expect_xoff(0, 0, 1'b1, "one cell still in headroom");
    if (pg_usage[0][0].headroom !== CellCountW'(1)) fail("returns not credited to headroom first");

    free_cells(0, 0, 1);
    repeat (XoffLimit) step();
    expect_xoff(0, 0, 1'b0, "headroom empty, shared use 100 below the clear level 130");

    // Shared use alone reaches the XOFF point: 5-cell frames up to 125,
    // where the point is min(150, 250 - 125)
    for (int k = 0; k < 5; k++) send_spaced(directed_request(0, 0, 0, port_mask_t'(1) << 4, 5));
    repeat (XoffLimit) step();
    expect_xoff(0, 0, 1'b1, "shared use at the XOFF point");
    if (admits_headroom != 1) fail("frames below the point went to headroom");

    // Back to 115: point 135, clear level 115
    free_cells(0, 0, 10);
    repeat (3 * XoffLimit) step();
    expect_xoff(0, 0, 1'b1, "shared use 115 at the clear level of 115");
    free_cells(0, 0, 5);
    repeat (XoffLimit) step();
    expect_xoff(0, 0, 1'b0, "shared use 110 below the clear level 120");

    // A class turned lossy drops its XOFF
    send_spaced(directed_request(0, 0, 0, port_mask_t'(1) << 4, 30));
    repeat (XoffLimit) step();
    expect_xoff(0, 0, 1'b1, "back above the point");
    cfg.class_lossless = 8'h00;
    repeat (XoffLimit) step();
    expect_xoff(0, 0, 1'b0, "class turned lossy");
    cfg.class_lossless = 8'h01;
    repeat (XoffLimit) step();
    expect_xoff(0, 0, 1'b1, "class lossless again");
    drain();
  endtask

  // With a shared size of 42 the XOFF point stays at or below 21 cells, under
  // the hysteresis of 32, so the XON level is 1 and XOFF holds until the
  // group has neither shared nor headroom cells left.
  task automatic test_xon_small_point();
    int sent;
    config_default();
    cfg.class_lossless = 8'h08;
    cfg.shared_size    = CellCountW'(42);
    hold_new           = 1'b1;
    repeat (CfgSettle + 2) step();

    sent = 0;
    while (xoff[1][3] !== 1'b1 && sent < 60) begin
      send_spaced(directed_request(1, 3, 3, port_mask_t'(1), 1));
      sent++;
    end
    repeat (XoffLimit) step();
    expect_xoff(1, 3, 1'b1, "shared use at the XOFF point");
    if (model_shared_used[1][3] == 0) fail("XOFF raised before any shared use");
    if (xoff_point(3) > 21 || xon_level(3) != 1) begin
      fail($sformatf("XOFF point %0d XON level %0d", xoff_point(3), xon_level(3)));
    end

    // One cell at a time down to the minimum
    while (model_shared_used[1][3] + model_headroom_used[1][3] > 0) begin
      expect_xoff(1, 3, 1'b1, "shared or headroom cells left");
      free_cells(1, 3, 1);
      repeat (CountAhead + CountBehind) step();
    end
    repeat (XoffLimit) step();
    expect_xoff(1, 3, 1'b0, "group back in its minimum");
    drain();
    repeat (XoffLimit) step();
    expect_xoff(1, 3, 1'b0, "buffer empty");
    if (xoff_rises != 1 || xoff_falls != 1) begin
      fail($sformatf("XOFF rose %0d and fell %0d times, expected once each", xoff_rises, xoff_falls));
    end
  endtask

  // PG_DT 6 with a shared size of 42 gives a threshold of 0, which must raise
  // no group that holds nothing
  task automatic test_xoff_zero_point();
    config_default();
    cfg.class_lossless = 8'h04;
    cfg.shared_size    = CellCountW'(42);
    cfg.pg_min[2]      = 16'd0;
    cfg.pg_dt_shift[2] = 3'd6;
    hold_new           = 1'b1;
    repeat (CfgSettle + 2) step();

    for (int c = 0; c < 4 * int'(XoffLimit); c++) begin
      for (int p = 0; p < Ports; p++) expect_xoff(p, 2, 1'b0, "idle group at a threshold of 0");
      step();
    end

    // No minimum and no shared space: a frame goes to headroom
    send_spaced(directed_request(4, 2, 2, port_mask_t'(1) << 9, 3));
    expect_last(4, port_mask_t'(1) << 9, DROP_NONE, "frame into headroom");
    if (admits_headroom != 1) fail("frame not charged to headroom");
    repeat (XoffLimit) step();
    for (int p = 0; p < Ports; p++) expect_xoff(p, 2, p == 4, "one group in headroom");

    drain();
    repeat (XoffLimit) step();
    for (int p = 0; p < Ports; p++) expect_xoff(p, 2, 1'b0, "headroom returned");
    if (xoff_rises != 1 || xoff_falls != 1) begin
      fail($sformatf("XOFF rose %0d and fell %0d times, expected once each", xoff_rises, xoff_falls));
    end
  endtask

  // DR-5 and DR-17: every lossless group of every port enters XOFF while any
  // slice has fewer free descriptors than the reserve. Lossless frames are
  // not held to the descriptor limits.
  task automatic test_desc_reserve();
    config_default();
    cfg.class_lossless   = 8'h24;
    for (int g = 0; g < PGS; g++) cfg.pg_min[g] = 16'd0;
    cfg.desc_reserve     = 16'(SliceCapacity - 30);
    cfg.slice_desc_limit = 16'd20;
    cfg.port_desc_limit  = 16'd20;
    hold_new             = 1'b1;
    repeat (CfgSettle + 2) step();

    // Lossy frames up to the slice limit of 20: slice 3 has 20 in use
    for (int k = 0; k < 22; k++) begin
      send_spaced(directed_request(k % Ports, 1, 1, port_mask_t'(1) << (6 + k % 2), 1));
    end
    if (reason_seen[DROP_DESC] != 2) fail("slice limit did not refuse lossy frames");
    for (int p = 0; p < Ports; p++) expect_xoff(p, 2, 1'b0, "reserve still free");

    // Lossless multicast to both ports of slice 3, past the lossy limit
    for (int k = 0; k < 6; k++) begin
      send_spaced(directed_request(k, 5, 5, port_mask_t'(3) << 6, 1));
      expect_last(k, port_mask_t'(3) << 6, DROP_NONE, "lossless multicast past the limit");
    end
    repeat (XoffLimit) step();
    for (int p = 0; p < Ports; p++) begin
      expect_xoff(p, 2, 1'b1, "slice short of its reserve");
      expect_xoff(p, 5, 1'b1, "slice short of its reserve");
      expect_xoff(p, 1, 1'b0, "lossy group");
    end

    // Three dequeues from port 7 bring the slice back to 29 in use
    for (int k = 0; k < 3; k++) begin
      deq_drive[7] = 1'b1;
      foreach (packets[j]) begin
        if (packets[j].deq_left[7]) begin
          packets[j].deq_left[7] = 1'b0;
          break;
        end
      end
      step();
    end
    repeat (2 * XoffLimit) step();
    for (int p = 0; p < Ports; p++) expect_xoff(p, 2, 1'b0, "reserve recovered");
    drain();
    if (xoff_rises < 2 * Ports) fail("not every lossless group entered XOFF");
  endtask

  // Lossy frames are held to the per-port limit, and a multicast copy refused
  // at one port does not drop the others
  task automatic test_port_limit();
    config_default();
    cfg.class_lossless   = 8'h80;
    for (int g = 0; g < PGS; g++) cfg.pg_min[g] = 16'd0;
    cfg.port_desc_limit  = 16'd4;
    cfg.slice_desc_limit = 16'd100;
    hold_new             = 1'b1;
    repeat (CfgSettle + 2) step();

    for (int k = 0; k < 6; k++) begin
      send_spaced(directed_request(k, 1, 1, port_mask_t'(1) << 4, 2));
    end
    expect_last(5, '0, DROP_DESC, "fifth frame to a port at its limit");
    send_spaced(directed_request(0, 1, 1, port_mask_t'(1) << 5, 2));
    expect_last(0, port_mask_t'(1) << 5, DROP_NONE, "other port of the slice");
    send_spaced(directed_request(1, 1, 1, port_mask_t'(1) << 4 | port_mask_t'(1) << 9, 2));
    expect_last(1, port_mask_t'(1) << 9, DROP_DESC, "multicast pruned at the full port");
    if (last_refused[1] !== port_mask_t'(1) << 4) fail("refused target not reported");
    send_spaced(directed_request(2, 7, 7, port_mask_t'(1) << 4, 2));
    expect_last(2, port_mask_t'(1) << 4, DROP_NONE, "lossless frame past the port limit");

    // A dequeue from port 4 opens it again, with the lossless frame counted
    release_holds();
    for (int k = 0; k < 2; k++) begin
      deq_drive[4] = 1'b1;
      foreach (packets[j]) begin
        if (packets[j].deq_left[4]) begin
          packets[j].deq_left[4] = 1'b0;
          break;
        end
      end
      step();
    end
    hold_new = 1'b1;
    repeat (Period) step();
    send_spaced(directed_request(3, 1, 1, port_mask_t'(1) << 4, 2));
    expect_last(3, port_mask_t'(1) << 4, DROP_NONE, "port below its limit again");
    drain();
  endtask

  // Multicast charges the group once and each admitted queue, prunes per
  // target, and is dropped when no target is left
  task automatic test_mcast_prune();
    int unsigned used_before;
    config_default();
    for (int g = 0; g < PGS; g++) cfg.pg_min[g] = 16'd0;
    for (int c = 0; c < CLASSES; c++) cfg.queue_dt_shift[c] = 3'd3;
    cfg.shared_size = CellCountW'(1000);
    hold_new        = 1'b1;
    repeat (CfgSettle + 2) step();

    // Queues (3, 1) and (7, 1) up to their threshold of about 115 cells
    for (int k = 0; k < 12; k++) begin
      send_spaced(directed_request(0, 0, 1, port_mask_t'(1) << 3, 20));
      send_spaced(directed_request(0, 0, 1, port_mask_t'(1) << 7, 20));
    end
    if (reason_seen[DROP_QUEUE] == 0) fail("queue threshold never reached");

    repeat (CountAhead + CountBehind) step();
    used_before = pg_usage[2][1].used;
    send_spaced(directed_request(2, 1, 1, port_mask_t'('h2a), 4));
    expect_last(2, port_mask_t'('h22), DROP_QUEUE, "multicast pruned at the full queue");
    repeat (CountAhead + CountBehind) step();
    if (pg_usage[2][1].used !== used_before + 4) fail("multicast group charge not taken once");

    send_spaced(directed_request(2, 1, 1, port_mask_t'('h88), 4));
    expect_last(2, '0, DROP_QUEUE, "multicast with every target refused");
    if (partial_admits == 0 || mcast_admits == 0) fail("no pruned multicast admission");

    // Errored multicast returns queue cells and descriptors of every target
    quick_return = 1'b1;
    hold_new     = 1'b0;
    for (int k = 0; k < 20; k++) begin
      send_spaced(directed_request(k % Ports, 2, 2, port_mask_t'($urandom) | 1'b1, 3));
      schedule_returns(100);
    end
    drain();
  endtask

  // Fills the watched queue to a depth with WRED off, then lets the average
  // settle with WRED on
  task automatic wred_depth(input int q, input int depth);
    int cells;
    cfg.wred_max[q%CLASSES] = '0;
    hold_new = 1'b1;
    quick_return = 1'b0;
    repeat (CfgSettle) step();
    cells = depth;
    while (cells > 0) begin
      int n;
      n = (cells > int'(MAX_CELLS)) ? int'(MAX_CELLS) : cells;
      send_spaced(directed_request($urandom_range(Ports - 1), 0, q % CLASSES,
                                   port_mask_t'(1) << (q / CLASSES), n));
      cells -= n;
    end
    hold_new = 1'b0;
  endtask

  // 1-cell frames into the watched queue, each returned at once. Returns
  // the refusals (or marks) against the fraction the model expects.
  task automatic wred_trials_run(input int q, input int unsigned count, input bit in_band,
                                 input string what);
    real sigma;
    real diff;
    wred_trials   = 0;
    wred_expected = 0.0;
    wred_variance = 0.0;
    wred_hits     = 0;
    quick_return  = 1'b1;
    for (int unsigned k = 0; k < count; k++) begin
      int p;
      p = $urandom_range(Ports - 1);
      send_request(p, directed_request(p, $urandom_range(PGS - 1), q % CLASSES,
                                       port_mask_t'(1) << (q / CLASSES), 1));
      for (int c = 0; c < Period; c++) begin
        if (c == 2) schedule_returns(100);
        step();
      end
    end
    repeat (RspLatency + 2) step();
    quick_return = 1'b0;
    sigma = $sqrt(wred_variance);
    diff  = real'(wred_hits) - wred_expected;
    if (!in_band) return;
    $display("%s: %0d of %0d trials, %.1f expected (sigma %.1f)", what, wred_hits, wred_trials,
             wred_expected, sigma);
    if (wred_trials < count / 2) fail($sformatf("%s: too few trials in the WRED band", what));
    if (diff > 4.0 * sigma + 0.01 * real'(wred_trials) + 3.0 ||
        -diff > 4.0 * sigma + 0.01 * real'(wred_trials) + 3.0) begin
      fail($sformatf("%s: %0d hits, expected %.1f", what, wred_hits, wred_expected));
    end
  endtask

  // Every trial frame must have the given outcome
  task automatic wred_all(input int q, input int unsigned count, input bit admitted,
                          input bit marked, input string what);
    int unsigned admits_before;
    int unsigned marks_before;
    admits_before = admits;
    marks_before  = marks;
    wred_trials_run(q, count, 1'b0, what);
    if ((admits - admits_before) != (admitted ? count : 0)) begin
      fail($sformatf("%s: %0d of %0d admitted", what, admits - admits_before, count));
    end
    if ((marks - marks_before) != (marked ? count : 0)) begin
      fail($sformatf("%s: %0d of %0d marked", what, marks - marks_before, count));
    end
  endtask

  task automatic wred_run(input bit ecn);
    int q;
    config_default();
    for (int g = 0; g < PGS; g++) cfg.pg_min[g] = 16'd0;
    for (int c = 0; c < CLASSES; c++) cfg.queue_dt_shift[c] = 3'd0;
    cfg.wred_weight = 4'd1;
    cfg.class_ecn   = ecn ? 8'h02 : 8'h00;
    q               = 2 * CLASSES + 1;
    watch_queue     = q;
    repeat (CfgSettle) step();

    wred_depth(q, 50);
    cfg.wred_min[1]   = 16'd100;
    cfg.wred_max[1]   = 16'd400;
    cfg.wred_slope[1] = 16'd218;
    repeat (40 * Queues) step();
    wred_all(q, 200, 1'b1, 1'b0, "below WRED_MIN");

    wred_depth(q, 125);
    cfg.wred_max[1] = 16'd400;
    repeat (40 * Queues) step();
    wred_trials_run(q, 1200, 1'b1, "average 175, about 25%");

    wred_depth(q, 150);
    cfg.wred_max[1] = 16'd400;
    repeat (40 * Queues) step();
    wred_trials_run(q, 1200, 1'b1, "average 325, about 75%");

    wred_depth(q, 150);
    cfg.wred_max[1] = 16'd400;
    repeat (40 * Queues) step();
    wred_all(q, 200, 1'b0, 1'b0, "above WRED_MAX");
    if (reason_seen[DROP_WRED] == 0) fail("no WRED refusal reported");

    watch_queue = -1;
    drain();
  endtask

  task automatic test_wred();
    wred_run(1'b0);
  endtask

  task automatic test_ecn();
    wred_run(1'b1);
    if (marks == 0) fail("no frame marked");
  endtask

  // Two queues of other ports and classes in the WRED band, one with a
  // saturated probability and one with probability zero, probed in turn. The
  // probabilities come from the sweep, so a probability kept for the wrong
  // queue or taken with the wrong class shows here.
  task automatic test_wred_queues();
    int          hot;
    int          cold;
    int unsigned admits_before;
    int unsigned hot_admits;
    config_default();
    for (int g = 0; g < PGS; g++) cfg.pg_min[g] = 16'd0;
    for (int c = 0; c < CLASSES; c++) cfg.queue_dt_shift[c] = 3'd0;
    cfg.wred_weight = 4'd1;
    cfg.class_ecn   = 8'h00;
    hot             = 2 * CLASSES + 1;
    cold            = 3 * CLASSES + 2;
    repeat (CfgSettle) step();

    wred_depth(hot, 150);
    wred_depth(cold, 150);
    for (int c = 1; c <= 2; c++) begin
      cfg.wred_min[c] = 16'd100;
      cfg.wred_max[c] = 16'd400;
    end
    cfg.wred_slope[1] = 16'hFFFF;
    cfg.wred_slope[2] = 16'd0;
    repeat (40 * Queues) step();

    hot_admits = 0;
    for (int k = 0; k < 100; k++) begin
      wred_all(cold, 1, 1'b1, 1'b0, "probability zero");
      admits_before = admits;
      wred_trials_run(hot, 1, 1'b0, "probability saturated");
      hot_admits += admits - admits_before;
    end
    $display("saturated queue: %0d of 100 admitted", hot_admits);
    if (hot_admits > 1) fail($sformatf("%0d of 100 admitted at a saturated probability", hot_admits));
    drain();
  endtask

  // Usage of one group and the pool total, once the counters have settled
  task automatic expect_usage(input int i, input int g, input string what);
    int used;
    repeat (CountAhead + CountBehind) step();
    used = model_min_used[i][g] + model_shared_used[i][g] + model_headroom_used[i][g];
    if (pg_usage[i][g].used !== CellCountW'(used) ||
        pg_usage[i][g].headroom !== CellCountW'(model_headroom_used[i][g]) ||
        shared_used_total !== CellCountW'(model_shared_total)) begin
      fail($sformatf("%s: used %0d headroom %0d total %0d, model %0d %0d %0d", what,
                     pg_usage[i][g].used, pg_usage[i][g].headroom, shared_used_total, used,
                     model_headroom_used[i][g], model_shared_total));
    end
  endtask

  // Walker frees beside bank releases of the same group. A lossless group is
  // filled into headroom and emptied by cycles of 16 releases and 16 walker
  // frees, across the headroom and shared borrows, then random traffic frees
  // through both paths.
  task automatic test_walker_frees();
    config_default();
    cfg.class_lossless = 8'h20;
    cfg.pg_min[5]      = 16'd20;
    cfg.pg_dt_shift[5] = 3'd0;
    cfg.shared_size    = CellCountW'(300);
    hold_new           = 1'b1;
    keep_whole         = 1'b1;
    repeat (CfgSettle + 2) step();

    for (int k = 0; k < 5; k++) send_spaced(directed_request(3, 5, 5, port_mask_t'(1) << 9, 72));
    send_spaced(directed_request(3, 5, 5, port_mask_t'(1) << 9, 10));
    if (admits_headroom == 0 || admits_min == 0) fail("group not filled into headroom and minimum");
    expect_usage(3, 5, "filled group");
    expect_xoff(3, 5, 1'b1, "group in headroom");

    free_mixed(3, 5, 2 * Banks);
    expect_usage(3, 5, "one cycle of releases and walker frees");
    free_staggered(3, 5);
    expect_usage(3, 5, "walker frees a cycle ahead of releases");

    // Across the end of headroom, then the end of shared use
    free_mixed(3, 5, model_headroom_used[3][5] + 5);
    expect_usage(3, 5, "headroom emptied within a cycle");
    if (model_headroom_used[3][5] != 0) fail("headroom not emptied");
    free_mixed(3, 5, model_shared_used[3][5] + 3);
    expect_usage(3, 5, "shared use emptied within a cycle");
    repeat (XoffLimit) step();
    expect_xoff(3, 5, 1'b0, "group back in its minimum");
    keep_whole = 1'b0;
    drain();
    if (walker_meets == 0) fail("no walker free met a release of its group");
    if (release_frees == 0) fail("no release free of the walker");

    // Random traffic with half the buffer-only frees from the walker
    walker_pct = 50;
    for (int round = 0; round < 3; round++) begin
      config_random();
      repeat (4) step();
      spaced_traffic(400, 4, 60);
      drain();
      cfg.shared_size = CellCountW'($urandom_range(2000, 12000));
      dense_burst(3000);
    end
    $display("walker_frees: %0d walker frees, %0d cycles meeting a release of their group",
             walker_frees, walker_meets);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  task automatic run_one(input string name);
    test_name   = name;
    cycle       = 0;
    cycle_limit = 400000;
    decisions   = 0;
    admits      = 0;
    admits_min  = 0;
    admits_headroom = 0;
    partial_admits  = 0;
    mcast_admits    = 0;
    marks           = 0;
    xoff_rises      = 0;
    xoff_falls      = 0;
    walker_frees    = 0;
    walker_meets    = 0;
    release_frees   = 0;
    walker_pct      = 0;
    keep_whole      = 1'b0;
    watch_queue     = -1;
    quick_return    = 1'b0;
    hold_new        = 1'b0;
    split_exact     = 1'b1;
    cfg_changed_at  = 0;
    exact_edges = 0;
    loose_flips = 0;
    loose_mode  = 1'b0;
    for (int r = 0; r < 8; r++) reason_seen[r] = 0;
    config_default();
    apply_reset(4);
    case (name)
      "rules":         test_rules();
      "reasons":       test_reasons();
      "spaced_random": test_spaced_random();
      "burst":         test_burst();
      "dense_random":  test_dense_random();
      "returns":       test_returns();
      "reset":         test_reset();
      "headroom_xoff": test_headroom_xoff();
      "xon_hysteresis": test_xon_hysteresis();
      "xon_small_point": test_xon_small_point();
      "xoff_zero_point": test_xoff_zero_point();
      "desc_reserve":  test_desc_reserve();
      "port_limit":    test_port_limit();
      "mcast_prune":   test_mcast_prune();
      "wred":          test_wred();
      "ecn":           test_ecn();
      "wred_queues":   test_wred_queues();
      "walker_frees":  test_walker_frees();
      default:         fail("unknown test");
    endcase
    if (decisions == 0 || (name != "reasons" && admits == 0)) fail("no decisions checked");
    $display("%s: %0d decisions, %0d admitted (%0d multicast, %0d pruned, %0d marked), %0d on an edge, %0d within slack, XOFF %0d rises",
             name, decisions, admits, mcast_admits, partial_admits, marks, exact_edges, loose_flips,
             xoff_rises);
    $display("TEST %s PASS", name);
  endtask

  initial begin
    string names[$];
    string name;
    names = '{
        "rules",
        "reasons",
        "spaced_random",
        "burst",
        "dense_random",
        "returns",
        "reset",
        "headroom_xoff",
        "xon_hysteresis",
        "xon_small_point",
        "xoff_zero_point",
        "desc_reserve",
        "port_limit",
        "mcast_prune",
        "wred",
        "ecn",
        "walker_frees"
    };
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", name)) name = "all";
    rst_n    = 1'b0;
    in_reset = 1'b1;
    cycle_limit = 1000;
    config_default();
    clear_drive();
    model_reset();
    @(negedge clk);
    if (name == "all") begin
      foreach (names[i]) run_one(names[i]);
    end else begin
      run_one(name);
    end
    $finish;
  end

endmodule
