// =============================================================================
// dtm_egress_sched.sv : per-port strict priority and DWRR scheduler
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
    input  logic    [dtm_pkg::CLASSES-1:0]                     pause,
    input  logic                                               egr_ready,
    output logic                                               deq_valid,
    output logic    [dtm_pkg::CLASS_W-1:0]                     deq_tc,
    input  rt_cfg_t                                            cfg
);

  localparam int unsigned Classes = dtm_pkg::CLASSES;
  localparam int unsigned ClassW = dtm_pkg::CLASS_W;
  localparam int unsigned DeficitW = 18;

  typedef logic [ClassW-1:0] class_t;
  typedef logic [DeficitW-1:0] deficit_t;

  logic     [Classes-1:0] pause_q;
  logic     [Classes-1:0] eligible;
  logic     [Classes-1:0] strict_eligible;
  logic     [Classes-1:0] round_eligible;
  logic                   decide;

  logic                   strict_found;
  class_t                 strict_class;

  class_t                 round_class;
  deficit_t               deficit         [Classes];
  deficit_t               credited        [Classes];
  deficit_t               round_deficit;
  logic     [ DeficitW:0] remainder;
  logic                   round_covered;
  logic                   next_found;
  class_t                 next_class;

  logic                   send_strict;
  logic                   send_round;
  logic                   advance;

  if (PORT >= CFG.ports) begin : g_port_check
    $error("PORT %0d is outside the build", PORT);
  end

  // Only the strict mask and the quanta are used here
  logic unused_cfg;
  assign unused_cfg = ^cfg;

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

  assign eligible        = q_ready & ~pause_q;
  assign strict_eligible = eligible & cfg.class_strict;
  assign round_eligible  = eligible & ~cfg.class_strict;

  // The slice shows the new head of a dequeued class one cycle after
  // deq_valid, so no decision is taken while deq_valid is high.
  assign decide          = egr_ready && !deq_valid;

  // ---------------------------------------------------------------------------
  // Strict classes, highest first
  // ---------------------------------------------------------------------------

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

  assign round_deficit = deficit[round_class];
  assign remainder     = {1'b0, round_deficit} - (DeficitW + 1)'(q_len[round_class]);
  assign round_covered = !remainder[DeficitW];

  // Next eligible class after the current one, wrapping back to itself
  always_comb begin
    class_t candidate;
    next_found = 1'b0;
    next_class = round_class;
    for (int step = 1; step <= Classes; step++) begin
      candidate = round_class + class_t'(step);
      if (!next_found && round_eligible[candidate]) begin
        next_found = 1'b1;
        next_class = candidate;
      end
    end
  end

  // A class that is paused while it still has credit keeps it, so the sum
  // saturates instead of wrapping after repeated pauses.
  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      logic [DeficitW:0] sum;
      sum = {1'b0, deficit[c]} + (DeficitW + 1)'(cfg.class_quantum[c]);
      credited[c] = sum[DeficitW] ? '1 : sum[DeficitW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  assign send_strict = decide && strict_found;
  assign send_round  = decide && !strict_found && round_eligible[round_class] && round_covered;
  assign advance     = decide && !strict_found && !send_round && next_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_valid <= 1'b0;
      deq_tc    <= '0;
    end else begin
      deq_valid <= send_strict || send_round;
      if (send_strict) begin
        deq_tc <= strict_class;
      end else if (send_round) begin
        deq_tc <= round_class;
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
        if (!q_ready[c]) begin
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
  logic [Classes-1:0] strict_past;
  logic               egr_ready_past;

  always_ff @(posedge clk) begin
    eligible_past  <= eligible;
    strict_past    <= strict_eligible;
    egr_ready_past <= egr_ready;
  end

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |=> !deq_valid)
  else $error("port %0d: dequeues in consecutive cycles", PORT);

  a_deq_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid |-> egr_ready_past && eligible_past[deq_tc])
  else $error("port %0d: dequeue of class %0d without a ready head", PORT, deq_tc);

  a_strict_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid && strict_past != '0 |-> strict_past[deq_tc] && (strict_past >> deq_tc) == 1)
  else $error("port %0d: strict class %0d passed over", PORT, deq_tc);

  a_one_action :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({send_strict, send_round, advance}))
  else $error("port %0d: more than one scheduler action", PORT);

`endif

endmodule
