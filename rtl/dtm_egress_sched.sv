// =============================================================================
// dtm_egress_sched.sv : per-port shaped, strict and DWRR scheduler
// =============================================================================

module dtm_egress_sched #(
    parameter dtm_pkg::cfg_t CFG      = dtm_pkg::FULL_CFG,
    parameter int unsigned   PORT     = 0,
    parameter type           rt_cfg_t = logic
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic    [dtm_pkg::CLASSES-1:0]                     q_ready,
    input  logic    [dtm_pkg::CLASSES-1:0][dtm_pkg::LEN_W-1:0] q_len,
    input  logic    [dtm_pkg::CLASSES-1:0]                     q_backlog,
    input  logic    [dtm_pkg::CLASSES-1:0]                     pause,
    input  logic                                               egr_ready,
    output logic                                               deq_valid,
    output logic    [dtm_pkg::CLASS_W-1:0]                     deq_tc,
    output logic                                               port_urgent,
    input  logic                                               cfg_commit,
    input  rt_cfg_t                                            cfg
);

  localparam int unsigned Classes = dtm_pkg::CLASSES;
  localparam int unsigned ClassW = dtm_pkg::CLASS_W;
  localparam int unsigned DeficitW = 18;
  localparam int unsigned LenW = dtm_pkg::LEN_W;
  localparam int unsigned QuantumW = 16;
  localparam int unsigned MinQuantum = 64;

  typedef logic [ClassW-1:0] class_t;
  typedef logic [DeficitW-1:0] deficit_t;
  typedef logic [QuantumW-1:0] quantum_t;

  logic     [Classes-1:0] pause_q;
  logic     [Classes-1:0] class_max_active;
  logic     [Classes-1:0] class_max_ready;
  logic     [Classes-1:0] class_min_active;
  logic     [Classes-1:0] class_min_ready;
  logic                   port_max_active;
  logic                   port_max_ready;
  logic                   port_min_active;
  logic                   port_min_ready;
  logic     [Classes-1:0] shaped;
  logic     [Classes-1:0] eligible;
  logic     [Classes-1:0] min_eligible;
  logic     [Classes-1:0] strict_eligible;
  logic     [Classes-1:0] round_eligible;
  logic     [Classes-1:0] round_shown;
  logic                   decide;

  logic                   min_found;
  class_t                 min_class;
  logic                   strict_found;
  class_t                 strict_class;

  class_t                 round_class;
  logic                   round_here;
  logic                   round_head;
  quantum_t               quantum         [Classes];
  deficit_t               deficit         [Classes];
  deficit_t               credited        [Classes];
  deficit_t               round_deficit;
  logic     [ DeficitW:0] remainder;
  logic                   round_covered;
  logic                   round_wait;
  logic                   next_found;
  class_t                 next_class;

  logic                   send_min;
  logic                   send_strict;
  logic                   send_round;
  logic                   advance;
  logic     [   LenW-1:0] deq_len;

  if (PORT >= CFG.ports) begin : g_port_check
    $error("PORT %0d is outside the build", PORT);
  end

  // Only this port's shapers, the strict mask and the quanta are used here
  logic unused_cfg;
  assign unused_cfg = ^cfg;

  // ---------------------------------------------------------------------------
  // Shapers
  // ---------------------------------------------------------------------------

  // A choice at t is charged in t+1 with deq_valid, so the next choice at t+2
  // already sees the charged buckets.
  for (genvar c = 0; c < Classes; c++) begin : g_class
    dtm_egress_shaper u_max (
        .clk       (clk),
        .rst_n     (rst_n),
        .rate      (cfg.class_max_rate[PORT][c]),
        .burst     (cfg.class_max_burst[PORT][c]),
        .charge    (deq_valid && deq_tc == class_t'(c)),
        .charge_len(deq_len),
        .active    (class_max_active[c]),
        .ready     (class_max_ready[c])
    );

    dtm_egress_shaper u_min (
        .clk       (clk),
        .rst_n     (rst_n),
        .rate      (cfg.class_min_rate[PORT][c]),
        .burst     (cfg.class_min_burst[PORT][c]),
        .charge    (deq_valid && deq_tc == class_t'(c)),
        .charge_len(deq_len),
        .active    (class_min_active[c]),
        .ready     (class_min_ready[c])
    );
  end

  dtm_egress_shaper u_port_max (
      .clk       (clk),
      .rst_n     (rst_n),
      .rate      (cfg.port_max_rate[PORT]),
      .burst     (cfg.port_max_burst[PORT]),
      .charge    (deq_valid),
      .charge_len(deq_len),
      .active    (port_max_active),
      .ready     (port_max_ready)
  );

  dtm_egress_shaper u_port_min (
      .clk       (clk),
      .rst_n     (rst_n),
      .rate      (cfg.port_min_rate[PORT]),
      .burst     (cfg.port_min_burst[PORT]),
      .charge    (deq_valid),
      .charge_len(deq_len),
      .active    (port_min_active),
      .ready     (port_min_ready)
  );

  // Buckets follow the burst every cycle, so a commit needs no action of its
  // own. It is kept for the clip check below.
  logic unused_commit;
  assign unused_commit = cfg_commit;

  // Port below its minimum. The flag only marks the port's read requests,
  // which exist only while a packet is in progress, so it needs no queue
  // state. The heads shown by the slice would drop it after every dequeue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_urgent <= 1'b0;
    end else begin
      port_urgent <= port_min_active && port_min_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Eligibility
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_q <= '0;
    end else begin
      pause_q <= pause;
    end
  end

  assign shaped          = (~class_max_active | class_max_ready)
                         & {Classes{!port_max_active || port_max_ready}};
  assign eligible        = q_backlog & ~pause_q & shaped;
  assign min_eligible    = eligible & class_min_active & class_min_ready;
  assign strict_eligible = eligible & cfg.class_strict;
  assign round_eligible  = eligible & ~cfg.class_strict;
  assign round_shown     = round_eligible & q_ready;

  // The slice shows the new head of a dequeued class one cycle after
  // deq_valid, so no decision is taken while deq_valid is high. A class is
  // eligible while its queue is not empty. The highest class below its
  // minimum and the highest strict class hold the decision until their head
  // arrives, which the slice bounds to 16 cycles.
  assign decide          = egr_ready && !deq_valid;

  // ---------------------------------------------------------------------------
  // Classes below their minimum, then strict classes, highest first
  // ---------------------------------------------------------------------------

  always_comb begin
    min_found = 1'b0;
    min_class = '0;
    for (int c = 0; c < Classes; c++) begin
      if (min_eligible[c]) begin
        min_found = 1'b1;
        min_class = class_t'(c);
      end
    end
  end

  always_comb begin
    strict_found = 1'b0;
    strict_class = '0;
    for (int c = 0; c < Classes; c++) begin
      if (strict_eligible[c]) begin
        strict_found = 1'b1;
        strict_class = class_t'(c);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Deficit round robin
  // ---------------------------------------------------------------------------

  assign round_here    = round_eligible[round_class];
  assign round_head    = q_ready[round_class];
  assign round_deficit = deficit[round_class];
  assign remainder     = {1'b0, round_deficit} - (DeficitW + 1)'(q_len[round_class]);
  assign round_covered = !remainder[DeficitW];

  // A class in the middle of its visit waits for its next head while any
  // credit is left, because that head may be as short as one byte. Without
  // credit its visit is over whatever the head turns out to be.
  assign round_wait    = round_here && !round_head && round_deficit != '0;

  // Next class after the current one that shows a head, wrapping back to
  // itself. A class still fetching its head is passed over without a
  // quantum, as a paused one is, and keeps its deficit.
  always_comb begin
    class_t candidate;
    next_found = 1'b0;
    next_class = round_class;
    for (int step = 1; step <= Classes; step++) begin
      candidate = round_class + class_t'(step);
      if (!next_found && round_shown[candidate]) begin
        next_found = 1'b1;
        next_class = candidate;
      end
    end
  end

  // Quanta below a minimum frame count as one. Every advance of the round
  // costs a decision cycle, so a smaller quantum could not keep a port at
  // line rate.
  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      quantum[c] = (cfg.class_quantum[c] < quantum_t'(MinQuantum))
                 ? quantum_t'(MinQuantum) : cfg.class_quantum[c];
    end
  end

  // A class that is paused while it still has credit keeps it, so the sum
  // saturates instead of wrapping after repeated pauses.
  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      logic [DeficitW:0] sum;
      sum = {1'b0, deficit[c]} + (DeficitW + 1)'(quantum[c]);
      credited[c] = sum[DeficitW] ? '1 : sum[DeficitW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  assign send_min    = decide && min_found && q_ready[min_class];
  assign send_strict = decide && !min_found && strict_found && q_ready[strict_class];
  assign send_round  = decide && !min_found && !strict_found && round_here && round_head
                     && round_covered;
  assign advance     = decide && !min_found && !strict_found && next_found
                     && !(round_here && round_head && round_covered) && !round_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_valid <= 1'b0;
      deq_tc    <= '0;
      deq_len   <= '0;
    end else begin
      deq_valid <= send_min || send_strict || send_round;
      if (send_min) begin
        deq_tc  <= min_class;
        deq_len <= q_len[min_class];
      end else if (send_strict) begin
        deq_tc  <= strict_class;
        deq_len <= q_len[strict_class];
      end else if (send_round) begin
        deq_tc  <= round_class;
        deq_len <= q_len[round_class];
      end
    end
  end

  // The first round starts at class 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_class <= class_t'(Classes - 1);
    end else if (advance) begin
      round_class <= next_class;
    end
  end

  // Deficit of an empty queue is cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Classes; c++) begin
        deficit[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Classes; c++) begin
        if (!q_backlog[c]) begin
          deficit[c] <= '0;
        end else if (send_round && round_class == class_t'(c)) begin
          deficit[c] <= remainder[DeficitW-1:0];
        end else if (advance && next_class == class_t'(c)) begin
          deficit[c] <= credited[c];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [Classes-1:0] eligible_past;
  logic [Classes-1:0] ready_past;
  logic [Classes-1:0] strict_past;
  logic [Classes-1:0] min_past;
  logic [Classes-1:0] shaped_past;
  logic               egr_ready_past;

  always_ff @(posedge clk) begin
    eligible_past  <= eligible;
    ready_past     <= q_ready;
    strict_past    <= strict_eligible;
    min_past       <= min_eligible;
    shaped_past    <= shaped;
    egr_ready_past <= egr_ready;
  end

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |=> !deq_valid)
  else $error("port %0d: dequeues in consecutive cycles", PORT);

  a_deq_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid |-> egr_ready_past && eligible_past[deq_tc] && ready_past[deq_tc])
  else $error("port %0d: dequeue of class %0d without a ready head", PORT, deq_tc);

  for (genvar c = 0; c < Classes; c++) begin : g_deficit_checks
    a_deficit_empty :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(q_backlog[c]) |-> deficit[c] == '0)
    else $error("port %0d: class %0d keeps a deficit with its queue empty", PORT, c);
  end

  a_min_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid && min_past != '0 |-> min_past[deq_tc] && (min_past >> deq_tc) == 1)
  else $error("port %0d: class %0d below its minimum passed over", PORT, deq_tc);

  a_strict_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid && min_past == '0 && strict_past != '0
      |-> strict_past[deq_tc] && (strict_past >> deq_tc) == 1)
  else $error("port %0d: strict class %0d passed over", PORT, deq_tc);

  a_shaped :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> shaped_past[deq_tc])
  else $error("port %0d: class %0d chosen with a negative maximum bucket", PORT, deq_tc);

  a_one_action :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({send_min, send_strict, send_round, advance}))
  else $error("port %0d: more than one scheduler action", PORT);

  a_urgent_minimum :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_urgent |-> $past(cfg.port_min_rate[PORT] != '0))
  else $error("port %0d: urgent with its minimum shaper off", PORT);

`endif

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Pause bound
  // ---------------------------------------------------------------------------
  // A class paused at t dequeues nothing from t+2 on, the registered pause
  // bit and the registered choice each taking one cycle.

  logic [Classes-1:0] pause_one_ago;
  logic [Classes-1:0] pause_two_ago;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_one_ago <= '0;
      pause_two_ago <= '0;
    end else begin
      pause_one_ago <= pause;
      pause_two_ago <= pause_one_ago;
    end
  end

  a_pause_bound :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> !pause_two_ago[deq_tc])
  else $error("port %0d: class %0d dequeued 2 cycles into its pause", PORT, deq_tc);

  c_pause_late_choice :
  cover property (@(posedge clk) disable iff (!rst_n) deq_valid && pause_one_ago[deq_tc]);
`endif

endmodule
