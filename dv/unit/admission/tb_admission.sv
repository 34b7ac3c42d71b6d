// =============================================================================
// tb_admission.sv : admission unit testbench
// =============================================================================

module tb_admission;

  localparam dtm_pkg::cfg_t CFG = dtm_pkg::FULL_CFG;
  import dtm_pkg::*;
  `include "dtm_types.svh"

  localparam int unsigned RspLatency = 4;
  localparam int unsigned DropWindow = 8;
  localparam int unsigned CountAhead = 5;
  localparam int unsigned CountBehind = 6;
  localparam int unsigned History = 16;
  localparam int unsigned Period = 8;
  localparam int unsigned SlackCells = Ports * MAX_CELLS;
  localparam int unsigned SlackDescs = Ports;
  localparam int unsigned TotalCells = Banks * Rows;

  // ---------------------------------------------------------------------------
  // Clock, reset and unit
  // ---------------------------------------------------------------------------

  logic                         clk;
  logic                         rst_n;
  logic                         adm_req_valid[ Ports];
  adm_req_t                     adm_req      [ Ports];
  logic                         adm_rsp_valid[ Ports];
  adm_rsp_t                     adm_rsp      [ Ports];
  release_t                     release_cell [ Banks];
  charge_ret_t                  charge_ret   [ Ports];
  logic                         deq_valid    [ Ports];
  drop_event_t                  drop_event   [ Ports];
  logic        [CellCountW-1:0] queue_cells  [Queues];
  logic        [       PGS-1:0] xoff         [ Ports];
  rt_cfg_t                      cfg;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  dtm_admission #(
      .CFG         (CFG),
      .adm_req_t   (adm_req_t),
      .adm_rsp_t   (adm_rsp_t),
      .release_t   (release_t),
      .charge_ret_t(charge_ret_t),
      .drop_event_t(drop_event_t),
      .rt_cfg_t    (rt_cfg_t)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adm_req_valid(adm_req_valid),
      .adm_req      (adm_req),
      .adm_rsp_valid(adm_rsp_valid),
      .adm_rsp      (adm_rsp),
      .release_cell (release_cell),
      .charge_ret   (charge_ret),
      .deq_valid    (deq_valid),
      .drop_event   (drop_event),
      .queue_cells  (queue_cells),
      .xoff         (xoff),
      .cfg          (cfg)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned earliest;
    int unsigned latest;
    drop_e       reason;
    bit          has_target;
    int unsigned dst;
    int unsigned tc;
  } pending_drop_t;

  // Admitted packet still holding charges
  typedef struct {
    int unsigned src;
    int unsigned pg;
    int unsigned tc;
    int unsigned dst;
    int unsigned reserved;
    int unsigned written;
    bit          errored;
    bit          ret_due;
    bit          deq_due;
    int unsigned frees_left;
    int unsigned ready_at;
  } packet_t;

  string         test_name;
  int unsigned   seed;
  int unsigned   cycle;
  int unsigned   cycle_limit;
  bit            in_reset;
  bit            loose_mode;

  pending_drop_t drop_queue      [  Ports] [     $];
  packet_t       packets         [      $];

  // Stimulus for the current cycle
  bit            req_drive       [  Ports];
  adm_req_t      req_data        [  Ports];
  release_t      rel_drive       [  Banks];
  charge_ret_t   ret_drive       [  Ports];
  bit            deq_drive       [  Ports];

  // Queue counter history for the lagged comparison
  int unsigned   queue_hist      [History] [Queues];
  int unsigned   seen_hist       [History] [Queues];
  int unsigned   hist_valid_from;

  // Statistics
  int unsigned   decisions;
  int unsigned   admits;
  int unsigned   admits_min;
  int unsigned   exact_edges;
  int unsigned   loose_flips;
  int unsigned   reason_seen     [      8];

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
    cfg.shared_size      = CellCountW'(TotalCells - guard_cells(CFG) - 8 * 16 * Ports);
    cfg.slice_desc_limit = 16'(Lanes * (CFG.lane_descs - 16));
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
    for (int g = 0; g < PGS; g++) begin
      cfg.pg_min[g]      = 16'($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 100));
      cfg.pg_dt_shift[g] = 3'($urandom_range(0, 4));
    end
    cfg.shared_size      = CellCountW'($urandom_range(200, 3000));
    cfg.slice_desc_limit = 16'($urandom_range(2, 40));
  endtask

  // ---------------------------------------------------------------------------
  // Request construction
  // ---------------------------------------------------------------------------

  function automatic adm_req_t make_request(input int p, input int kind, input int unsigned len);
    adm_req_t request;
    request         = '0;
    request.src     = PortW'(p);
    request.tc      = CLASS_W'($urandom);
    request.pg      = PG_W'($urandom);
    request.len     = LEN_W'(len);
    request.cells   = len_to_cells(LEN_W'(len));
    request.targets = port_mask_t'(1) << $urandom_range(Ports - 1);
    case (kind)
      1:       request.targets = '0;
      2: begin
        request.targets = '0;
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
    if (roll < 6) return 2;
    if (roll < 9) return 3;
    return 0;
  endfunction

  task automatic send_request(input int p, input adm_req_t request);
    req_drive[p] = 1'b1;
    req_data[p]  = request;
  endtask

  // ---------------------------------------------------------------------------
  // Returns
  // ---------------------------------------------------------------------------

  // Adds an admitted packet with a random fate: good and read, short, or errored
  task automatic add_packet(input adm_req_t request);
    packet_t packet;
    int unsigned fate;
    packet.src      = request.src;
    packet.pg       = request.pg;
    packet.tc       = request.tc;
    packet.dst      = $clog2(request.targets);
    packet.reserved = request.cells;
    packet.written  = request.cells;
    packet.errored  = 1'b0;
    packet.ret_due  = 1'b0;
    packet.deq_due  = 1'b1;
    packet.ready_at = cycle + $urandom_range(2, 40);
    fate            = $urandom_range(9);
    if (fate == 0) begin
      packet.written = $urandom_range(0, request.cells - 1);
      packet.ret_due = 1'b1;
      if (packet.written == 0) packet.written = 1;
      if (packet.written >= packet.reserved) packet.ret_due = 1'b0;
    end else if (fate == 1) begin
      packet.written = $urandom_range(0, request.cells);
      packet.errored = 1'b1;
      packet.ret_due = 1'b1;
      packet.deq_due = 1'b0;
    end
    packet.frees_left = packet.written;
    packets.push_back(packet);
  endtask

  // Picks return events for this cycle within the per-bank and per-port limits
  task automatic schedule_returns(input int unsigned intensity);
    bit bank_busy[Banks];
    bit port_ret_busy[Ports];
    for (int b = 0; b < Banks; b++) bank_busy[b] = 1'b0;
    for (int p = 0; p < Ports; p++) port_ret_busy[p] = 1'b0;
    for (int k = packets.size() - 1; k >= 0; k--) begin
      if (packets[k].ready_at > cycle || $urandom_range(99) >= intensity) continue;

      // End-of-packet return comes first
      if (packets[k].ret_due) begin
        if (port_ret_busy[packets[k].src]) continue;
        port_ret_busy[packets[k].src] = 1'b1;
        ret_drive[packets[k].src].valid = 1'b1;
        ret_drive[packets[k].src].src = PortW'(packets[k].src);
        ret_drive[packets[k].src].pg = PG_W'(packets[k].pg);
        ret_drive[packets[k].src].tc = CLASS_W'(packets[k].tc);
        ret_drive[packets[k].src].targets = port_mask_t'(1) << packets[k].dst;
        ret_drive[packets[k].src].buf_cells = CELLS_W'(packets[k].reserved - packets[k].written);
        ret_drive[packets[k].src].queue_cells = packets[k].errored ?
            CELLS_W'(packets[k].reserved) : CELLS_W'(packets[k].reserved - packets[k].written);
        ret_drive[packets[k].src].desc = packets[k].errored;
        packets[k].ret_due = 1'b0;
        continue;
      end

      // Dequeue of a good packet, then reads of its cells
      if (packets[k].deq_due) begin
        if (deq_drive[packets[k].dst]) continue;
        deq_drive[packets[k].dst] = 1'b1;
        packets[k].deq_due = 1'b0;
        continue;
      end
      if (packets[k].frees_left > 0) begin
        int b;
        b = $urandom_range(Banks - 1);
        if (bank_busy[b]) continue;
        bank_busy[b]            = 1'b1;
        rel_drive[b].valid      = 1'b1;
        rel_drive[b].buf_cell   = 1'b1;
        rel_drive[b].queue_cell = !packets[k].errored;
        rel_drive[b].src        = PortW'(packets[k].src);
        rel_drive[b].pg         = PG_W'(packets[k].pg);
        rel_drive[b].dst        = PortW'(packets[k].dst);
        rel_drive[b].tc         = CLASS_W'(packets[k].tc);
        packets[k].frees_left--;
      end
      if (packets[k].frees_left == 0 && !packets[k].ret_due && !packets[k].deq_due) begin
        packets.delete(k);
      end
    end

    // Multicast-style reads that free no cell and return nothing
    for (int b = 0; b < Banks; b++) begin
      if (!bank_busy[b] && $urandom_range(99) < 3) begin
        rel_drive[b].valid = 1'b1;
        rel_drive[b].src   = PortW'($urandom);
        rel_drive[b].dst   = PortW'($urandom);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle checks
  // ---------------------------------------------------------------------------

  task automatic check_outputs();
    for (int p = 0; p < Ports; p++) begin
      if (xoff[p] !== '0)
        fail($sformatf("xoff[%0d] = %b, not built and must stay low", p, xoff[p]));

      // Responses, exactly RspLatency cycles after the request
      if ($isunknown(adm_rsp_valid[p])) fail($sformatf("adm_rsp_valid[%0d] unknown", p));
      if (rsp_queue[p].size() > 0 && rsp_queue[p][0].due < cycle) begin
        fail($sformatf("port %0d response missing %0d cycles after request", p, RspLatency));
      end
      if (adm_rsp_valid[p]) begin
        pending_rsp_t expected;
        adm_rsp_t     seen;
        if (rsp_queue[p].size() == 0 || rsp_queue[p][0].due != cycle) begin
          fail($sformatf("port %0d response without a request %0d cycles earlier", p, RspLatency));
        end
        expected = rsp_queue[p].pop_front();
        seen     = adm_rsp[p];
        judge_response(p, expected, seen);
      end

      // Drop events
      if ($isunknown(drop_event[p].valid)) fail($sformatf("drop_event[%0d] unknown", p));
      if (drop_queue[p].size() > 0 && drop_queue[p][0].latest < cycle) begin
        fail($sformatf("drop_event of port %0d missing", p));
      end
      if (drop_event[p].valid) begin
        pending_drop_t expected;
        if (drop_queue[p].size() == 0 || drop_queue[p][0].earliest > cycle) begin
          fail($sformatf("drop_event on port %0d without a drop", p));
        end
        expected = drop_queue[p].pop_front();
        if (drop_event[p].reason !== expected.reason) begin
          fail($sformatf(
               "drop_event[%0d] reason %s, response said %s",
               p,
               drop_event[p].reason.name(),
               expected.reason.name()
               ));
        end
        if (expected.has_target && (drop_event[p].dst !== PortW'(expected.dst) ||
                                    drop_event[p].tc !== CLASS_W'(expected.tc))) begin
          fail($sformatf(
               "drop_event[%0d] queue %0d/%0d, expected %0d/%0d",
               p,
               drop_event[p].dst,
               drop_event[p].tc,
               expected.dst,
               expected.tc
               ));
        end
      end
    end
  endtask

  task automatic judge_response(input int p, input pending_rsp_t expected, input adm_rsp_t seen);
    decision_t exact;
    exact = expected.exact;
    if ($isunknown(seen)) fail($sformatf("port %0d response has unknown bits", p));
    if (seen.ecn !== 1'b0) fail($sformatf("port %0d response marked ECN, not built", p));

    if (seen.accept !== exact.accept) begin
      if (!expected.loose || !exact.near_edge) begin
        fail($sformatf(
             "port %0d %s, model %s (len %0d cells %0d pg %0d tc %0d targets %h)",
             p,
             seen.accept ? "admitted" : "dropped",
             exact.accept ? "admits" : {"drops (", reason_text(
                 exact.reasons
             ), ")"},
             expected.request.len,
             expected.request.cells,
             expected.request.pg,
             expected.request.tc,
             expected.request.targets
             ));
      end
      loose_flips++;
    end

    if (seen.accept) begin
      if (seen.targets !== expected.request.targets) begin
        fail($sformatf(
             "port %0d admitted targets %h, requested %h", p, seen.targets, expected.request.targets
             ));
      end
      if (seen.reason !== DROP_NONE)
        fail($sformatf("port %0d admitted with reason %s", p, seen.reason.name()));
      model_charge(expected.request);
      add_packet(expected.request);
      admits++;
    end else begin
      byte unsigned allowed;
      allowed = (seen.accept === exact.accept) ? exact.reasons : loose_reasons();
      if (expected.loose && !exact.request_only) allowed = loose_reasons();
      if (seen.targets !== '0) fail($sformatf("port %0d dropped with targets %h", p, seen.targets));
      if (!allowed[seen.reason]) begin
        fail($sformatf(
             "port %0d drop reason %s, model allows %s", p, seen.reason.name(), reason_text(allowed)
             ));
      end
      reason_seen[seen.reason]++;
      begin
        pending_drop_t drop;
        drop.earliest   = cycle - RspLatency + 1;
        drop.latest     = cycle - RspLatency + DropWindow;
        drop.reason     = seen.reason;
        drop.has_target = (expected.request.targets != '0);
        drop.dst        = $clog2(expected.request.targets);
        drop.tc         = expected.request.tc;
        drop_queue[p].push_back(drop);
      end
    end
    decisions++;
  endtask

  // The unit's counters may run ahead of the model, which charges at the
  // response, or lag it, so each sample is judged a few cycles later against
  // the model values around it.
  task automatic check_queue_counts();
    for (int q = 0; q < Queues; q++) begin
      if ($isunknown(queue_cells[q])) fail($sformatf("queue_cells[%0d] unknown", q));
      if (int'(queue_cells[q]) > int'(TotalCells)) begin
        fail($sformatf("queue_cells[%0d] = %0d, counter went negative", q, queue_cells[q]));
      end
      seen_hist[cycle%History][q] = queue_cells[q];
    end
    if (cycle < hist_valid_from + CountAhead + CountBehind) return;
    for (int q = 0; q < Queues; q++) begin
      int unsigned sample;
      bit          match;
      sample = seen_hist[(cycle-CountAhead)%History][q];
      match  = 1'b0;
      for (int unsigned k = 0; k <= CountAhead + CountBehind; k++) begin
        if (queue_hist[(cycle-k)%History][q] == sample) match = 1'b1;
      end
      if (!match) begin
        fail($sformatf(
             "queue_cells[%0d] = %0d at cycle %0d, model %0d",
             q,
             sample,
             cycle - CountAhead,
             queue_hist[(cycle-CountAhead)%History][q]
             ));
      end
    end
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
    for (int b = 0; b < Banks; b++) rel_drive[b] = '0;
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
    for (int b = 0; b < Banks; b++) release_cell[b] = rel_drive[b];
    #3;
    if (in_reset) begin
      for (int p = 0; p < Ports; p++) begin
        if (adm_rsp_valid[p] !== 1'b0) fail($sformatf("response on port %0d in reset", p));
        if (drop_event[p].valid !== 1'b0) fail($sformatf("drop_event on port %0d in reset", p));
      end
    end else begin
      check_outputs();
      for (int p = 0; p < Ports; p++) begin
        if (req_drive[p]) begin
          pending_rsp_t entry;
          entry.due     = cycle + RspLatency;
          entry.request = req_data[p];
          entry.exact   = model_decide(req_data[p]);
          entry.loose   = loose_mode;
          if (entry.exact.on_edge) exact_edges++;
          rsp_queue[p].push_back(entry);
        end
      end
      for (int b = 0; b < Banks; b++) model_release(rel_drive[b]);
      for (int p = 0; p < Ports; p++) begin
        model_return(ret_drive[p]);
        if (deq_drive[p]) model_dequeue(p);
      end
      for (int q = 0; q < Queues; q++) queue_hist[cycle%History][q] = model_queue_cells(q);
      check_queue_counts();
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
    for (int p = 0; p < Ports; p++) begin
      rsp_queue[p].delete();
      drop_queue[p].delete();
    end
    packets.delete();
    model_reset();
    hist_valid_from = cycle;
    for (int h = 0; h < History; h++) begin
      for (int q = 0; q < Queues; q++) queue_hist[h][q] = 0;
    end
  endtask

  // Lets every response arrive and every packet return its charges
  task automatic drain();
    int unsigned guard;
    guard = 0;
    while (packets.size() > 0 || outstanding() > 0) begin
      schedule_returns(loose_mode ? 60 : ((cycle % Period == Period / 2) ? 80 : 0));
      step();
      guard++;
      if (guard > 20000) fail("returns never drained");
    end
    repeat (CountAhead + CountBehind + 2) step();
    for (int q = 0; q < Queues; q++) begin
      if (queue_cells[q] !== '0)
        fail($sformatf("queue_cells[%0d] = %0d after all returns", q, queue_cells[q]));
    end
    if (!model_empty()) fail("testbench model not empty after all returns");
  endtask

  function automatic int unsigned outstanding();
    int unsigned count;
    count = 0;
    for (int p = 0; p < Ports; p++) count += rsp_queue[p].size() + drop_queue[p].size();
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
      if (reason_seen[r] == 0 && !(r == int'(DROP_SHARED) && reason_seen[DROP_LOSSLESS] > 0)) begin
        drop_e reason;
        reason = drop_e'(r);
        fail($sformatf("drop reason %s never produced", reason.name()));
      end
    end
    drain();
  endtask

  // Request-alone drops: length, empty target set, multicast
  task automatic test_reasons();
    config_default();
    repeat (4) step();
    for (int round = 0; round < 200; round++) begin
      int p;
      p = $urandom_range(Ports - 1);
      send_request(p, make_request(p, 1 + round % 3, random_len()));
      repeat (1 + $urandom_range(2)) step();
    end
    drain();
    if (reason_seen[DROP_LENGTH] == 0 || reason_seen[DROP_EMPTY] == 0 ||
        reason_seen[DROP_MCAST] == 0) begin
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

  // Requests every cycle with returns in any cycle, judged within the slack
  task automatic test_dense_random();
    for (int round = 0; round < 4; round++) begin
      config_random();
      cfg.shared_size = CellCountW'($urandom_range(2000, 12000));
      repeat (4) step();
      loose_mode = 1'b1;
      for (int c = 0; c < 4000; c++) begin
        for (int p = 0; p < Ports; p++) begin
          if ($urandom_range(99) < 25)
            send_request(p, make_request(p, random_kind(), random_len()));
        end
        schedule_returns(10);
        step();
      end
      drain();
      loose_mode = 1'b0;

      // Counters must be exact again once the burst has drained
      spaced_traffic(100, 3, 40);
      drain();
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
        send_request(port, make_request(port, 0, random_len()));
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
      for (int c = 0; c < 600 + $urandom_range(600); c++) begin
        for (int p = 0; p < Ports; p++) begin
          if ($urandom_range(99) < 20)
            send_request(p, make_request(p, random_kind(), random_len()));
        end
        schedule_returns(10);
        step();
      end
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
      default:         fail("unknown test");
    endcase
    if (decisions == 0 || (name != "reasons" && admits == 0)) fail("no decisions checked");
    $display("%s: %0d decisions, %0d admitted, %0d on an edge, %0d within slack", name, decisions,
             admits, exact_edges, loose_flips);
    $display("TEST %s PASS", name);
  endtask

  initial begin
    string names[$];
    string name;
    names = '{"rules", "reasons", "spaced_random", "burst", "dense_random", "returns", "reset"};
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
