// =============================================================================
// fv_egress_sched.sv : formal wrapper of the egress scheduler
// =============================================================================

module fv_egress_sched (
    input logic          clk,
    input logic [4095:0] free_bits
);

  localparam dtm_pkg::cfg_t CFG = '{
      ports: 2,
      banks: 2,
      bank_rows: 4,
      mc_groups: 4,
      slice_lanes: 2,
      lane_descs: 4
  };
  import dtm_pkg::*;
  `include "dtm_types.svh"

  // A class paused at t dequeues nothing from t+2 on
  localparam int unsigned PauseDelay = 2;

  // ===========================================================================
  // Reset and unit
  // ===========================================================================

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  logic    [CLASSES-1:0]            q_ready;
  logic    [CLASSES-1:0][LEN_W-1:0] q_len;
  logic    [CLASSES-1:0]            q_backlog;
  logic    [CLASSES-1:0]            pause;
  logic                             egr_ready;
  logic                             cfg_commit;
  rt_cfg_t                          cfg;

  localparam int unsigned FreeUsed = $bits(
      q_ready
  ) + $bits(
      q_len
  ) + $bits(
      q_backlog
  ) + $bits(
      pause
  ) + 2 + $bits(
      cfg
  );

  if (FreeUsed > $bits(free_bits)) begin : g_free_check
    $error("free input vector too narrow");
  end

  assign {q_ready, q_len, q_backlog, pause, egr_ready, cfg_commit, cfg} = free_bits[FreeUsed-1:0];

  logic               deq_valid;
  logic [CLASS_W-1:0] deq_tc;
  logic               port_urgent;

  dtm_egress_sched #(
      .CFG     (CFG),
      .PORT    (0),
      .rt_cfg_t(rt_cfg_t)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .q_ready    (q_ready),
      .q_len      (q_len),
      .q_backlog  (q_backlog),
      .pause      (pause),
      .egr_ready  (egr_ready),
      .deq_valid  (deq_valid),
      .deq_tc     (deq_tc),
      .port_urgent(port_urgent),
      .cfg_commit (cfg_commit),
      .cfg        (cfg)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The slice shows a head only for a queue that is not empty

  always_comb begin
    if (rst_n) begin
      assume ((q_ready & ~q_backlog) == '0);
    end
  end

  // ===========================================================================
  // History
  // ===========================================================================

  logic [CLASSES-1:0] pause_history   [PauseDelay];
  logic [CLASSES-1:0] ready_past;
  logic               egr_ready_past;
  logic               deq_valid_past;
  logic               rst_n_past;
  logic               urgent_expected;

  always_ff @(posedge clk) begin
    rst_n_past       <= rst_n;
    urgent_expected  <= cfg.port_min_rate[0] != '0 && !dut.u_port_min.level[25];
    pause_history[0] <= rst_n ? pause : '0;
    for (int d = 1; d < PauseDelay; d++) begin
      pause_history[d] <= pause_history[d-1];
    end
    ready_past     <= q_ready;
    egr_ready_past <= egr_ready;
    deq_valid_past <= rst_n && deq_valid;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      if (deq_valid) begin
        assert (!pause_history[PauseDelay-1][deq_tc]);
        assert (ready_past[deq_tc]);
        assert (egr_ready_past);
      end
      assert (!(deq_valid && deq_valid_past));
    end
  end

  // ===========================================================================
  // Round and urgency
  // ===========================================================================
  // The round steps only onto a class that shows a head. It leaves a class
  // without a head at once when the class has no credit and another class
  // shows one. A class keeps its deficit while backlogged and not served or
  // credited. The port is urgent exactly while its minimum shaper was on
  // and not negative.

  logic [CLASSES-1:0] others_shown;
  logic               round_idle;

  always_comb begin
    others_shown = dut.round_shown;
    others_shown[dut.round_class] = 1'b0;
    round_idle = dut.decide && !dut.min_found && !dut.strict_found
        && !(dut.round_here && dut.round_head) && dut.deficit[dut.round_class] == '0;
    if (rst_n) begin
      if (dut.advance) begin
        assert (q_ready[dut.next_class]);
      end
      if (round_idle && others_shown != '0) begin
        assert (dut.advance);
      end
    end
    if (rst_n && rst_n_past) begin
      assert (port_urgent == urgent_expected);
    end
  end

  logic [CLASSES-1:0] deficit_touched_past;
  logic [CLASSES-1:0] backlog_past;
  logic [       17:0] deficit_past         [CLASSES];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      deficit_touched_past[c] <= (dut.send_round && dut.round_class == c)
          || (dut.advance && dut.next_class == c);
      backlog_past[c] <= q_backlog[c];
      deficit_past[c] <= dut.deficit[c];
    end
  end

  always_comb begin
    if (rst_n && rst_n_past) begin
      for (int c = 0; c < CLASSES; c++) begin
        if (!backlog_past[c]) begin
          assert (dut.deficit[c] == '0);
        end else if (!deficit_touched_past[c]) begin
          assert (dut.deficit[c] == deficit_past[c]);
        end
      end
    end
  end

endmodule
