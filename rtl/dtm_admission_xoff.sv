// =============================================================================
// dtm_admission_xoff.sv : priority flow control state per group
// =============================================================================

module dtm_admission_xoff #(
    parameter  dtm_pkg::cfg_t CFG        = dtm_pkg::FULL_CFG,
    localparam int unsigned   Ports      = CFG.ports,
    localparam int unsigned   PGS        = dtm_pkg::PGS,
    localparam int unsigned   CellCountW = dtm_pkg::cell_count_w(CFG)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [             PGS-1:0]       headroom_admit[Ports],
    input  logic [      CellCountW-1:0]       shared_used   [Ports][PGS],
    input  logic [      CellCountW-1:0]       headroom_used [Ports][PGS],
    input  logic [      CellCountW-1:0]       pg_limit      [  PGS],
    input  logic                              desc_low,
    input  logic [dtm_pkg::CLASSES-1:0]       class_lossless,
    input  logic [             PGS-1:0][15:0] pg_xoff,
    input  logic [                15:0]       xon_hyst,
    output logic [             PGS-1:0]       xoff          [Ports]
);

  localparam int unsigned LevelW = ((CellCountW > 16) ? CellCountW : 16) + 2;

  typedef logic [LevelW-1:0] level_t;

  // ===========================================================================
  // Set and clear
  // ===========================================================================
  // The XOFF point is min(PG_XOFF, pg_limit) and the XON level the point
  // less XON_HYST, both held at 1 or more so that a group holding no cells is
  // never raised by the point and can always clear. Both are formed once per
  // group and compared with the shared use of every port. The thresholds are
  // read in the same cycle as the counters, because a registered point would
  // let a return be seen before the admits that lowered the point, and XOFF
  // would drop for a cycle. Headroom in use keeps a group in XOFF, so a group
  // that turns lossless again with cells still in its headroom raises XOFF at
  // once. The lossless mask is registered once more because the thresholds
  // read as zero for two cycles after reset.

  logic [PGS-1:0] raise           [Ports];
  logic [PGS-1:0] calm            [Ports];
  logic [PGS-1:0] lossless_q;
  logic [PGS-1:0] headroom_admit_q[Ports];

  // A headroom admit reaches headroom_used two cycles later. The admit is
  // held for one more cycle, because otherwise a group below its XON level
  // would drop XOFF for one cycle between the two.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lossless_q <= '0;
      for (int port = 0; port < Ports; port++) begin
        headroom_admit_q[port] <= '0;
      end
    end else begin
      lossless_q       <= class_lossless[PGS-1:0];
      headroom_admit_q <= headroom_admit;
    end
  end

  // Point and XON level per group, shared by the ports
  level_t point_raw [PGS];
  level_t xoff_point[PGS];
  level_t xon_level [PGS];

  // The XON level is taken from the unclamped point, which gives the same
  // value and keeps the clamp of the point off the subtract path.
  always_comb begin
    logic [LevelW:0] clear;
    for (int pg = 0; pg < PGS; pg++) begin
      point_raw[pg] = (level_t'(pg_xoff[pg]) < level_t'(pg_limit[pg])) ? level_t'(pg_xoff[pg]) :
          level_t'(pg_limit[pg]);
      xoff_point[pg] = (point_raw[pg] == '0) ? level_t'(1) : point_raw[pg];
      clear = {1'b0, point_raw[pg]} - (LevelW + 1)'(xon_hyst);
      xon_level[pg] = (clear[LevelW] || clear[LevelW-1:0] == '0) ? level_t'(1) : clear[LevelW-1:0];
    end
  end

  always_comb begin
    level_t used;
    for (int port = 0; port < Ports; port++) begin
      for (int pg = 0; pg < PGS; pg++) begin
        used = level_t'(shared_used[port][pg]);
        raise[port][pg] = headroom_admit[port][pg] || headroom_admit_q[port][pg] ||
            headroom_used[port][pg] != '0 || used >= xoff_point[pg] || desc_low;
        calm[port][pg] = headroom_used[port][pg] == '0 && used < xon_level[pg] && !desc_low;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        xoff[port] <= '0;
      end
    end else begin
      for (int port = 0; port < Ports; port++) begin
        for (int pg = 0; pg < PGS; pg++) begin
          xoff[port][pg] <= lossless_q[pg] && (raise[port][pg] ||
              (xoff[port][pg] && !calm[port][pg]));
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [PGS-1:0] lossless_last;
  logic [PGS-1:0] xoff_last     [Ports];
  logic [PGS-1:0] admit_last    [Ports];
  logic           stray;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lossless_last <= '0;
      for (int port = 0; port < Ports; port++) begin
        xoff_last[port]  <= '0;
        admit_last[port] <= '0;
      end
    end else begin
      lossless_last <= lossless_q;
      xoff_last     <= xoff;
      admit_last    <= headroom_admit;
    end
  end

  always_comb begin
    stray = 1'b0;
    for (int port = 0; port < Ports; port++) begin
      if ((xoff[port] & ~lossless_last) != '0) begin
        stray = 1'b1;
      end
    end
  end

  // Idle groups and permitted falls, formed without the point and level
  // signals above
  logic [PGS-1:0] idle       [Ports];
  logic [PGS-1:0] fall_ok    [Ports];
  logic [PGS-1:0] idle_q     [Ports];
  logic [PGS-1:0] fall_ok_q  [Ports];
  logic           idle_held;
  logic           early_fall;

  always_comb begin
    logic [LevelW:0] used_hyst;
    for (int port = 0; port < Ports; port++) begin
      for (int pg = 0; pg < PGS; pg++) begin
        used_hyst = (LevelW + 1)'(shared_used[port][pg]) + (LevelW + 1)'(xon_hyst);
        idle[port][pg] = !headroom_admit[port][pg] && !admit_last[port][pg] &&
            headroom_used[port][pg] == '0 && shared_used[port][pg] == '0 && !desc_low;
        fall_ok[port][pg] = !lossless_q[pg] || (!headroom_admit[port][pg] &&
            !admit_last[port][pg] && headroom_used[port][pg] == '0 && !desc_low &&
            (shared_used[port][pg] == '0 ||
            (used_hyst < (LevelW + 1)'(pg_xoff[pg]) && used_hyst < (LevelW + 1)'(pg_limit[pg]))));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        idle_q[port]    <= '0;
        fall_ok_q[port] <= '0;
      end
    end else begin
      idle_q    <= idle;
      fall_ok_q <= fall_ok;
    end
  end

  always_comb begin
    idle_held  = 1'b0;
    early_fall = 1'b0;
    for (int port = 0; port < Ports; port++) begin
      if ((xoff[port] & idle_q[port]) != '0) begin
        idle_held = 1'b1;
      end
      if ((xoff_last[port] & ~xoff[port] & ~fall_ok_q[port]) != '0) begin
        early_fall = 1'b1;
      end
    end
  end

  a_xoff_idle_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !idle_held)
  else $error("XOFF held for a group with no cells in use");

  a_xon_level :
  assert property (@(posedge clk) disable iff (!rst_n) !early_fall)
  else $error("XOFF fell before its group reached the XON level");

  a_xoff_lossless :
  assert property (@(posedge clk) disable iff (!rst_n) !stray)
  else $error("XOFF raised for a group that is not lossless");
`endif

endmodule
