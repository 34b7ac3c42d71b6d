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
  // The XOFF point is min(PG_XOFF, pg_limit) and the clear level the point
  // less XON_HYST. Both are formed once per group and compared with the
  // shared use of every port. The thresholds are read in the same cycle
  // as the counters, because a registered point would let a return be seen
  // before the admits that lowered the point, and XOFF would drop for a
  // cycle. Headroom in use keeps a group in XOFF, so a group that turns
  // lossless again with cells still in its headroom raises XOFF at once. The
  // lossless mask is registered once more because the thresholds read as
  // zero for two cycles after reset.

  logic [PGS-1:0] raise[Ports];
  logic [PGS-1:0] calm[Ports];
  logic [PGS-1:0] lossless_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lossless_q <= '0;
    end else begin
      lossless_q <= class_lossless[PGS-1:0];
    end
  end

  // Point and clear level per group, shared by the ports
  level_t xoff_point[PGS];
  level_t xon_level [PGS];
  logic   xon_open  [PGS];

  always_comb begin
    logic [LevelW:0] clear;
    for (int pg = 0; pg < PGS; pg++) begin
      xoff_point[pg] = (level_t'(pg_xoff[pg]) < level_t'(pg_limit[pg])) ? level_t'(pg_xoff[pg]) :
          level_t'(pg_limit[pg]);
      clear = {1'b0, xoff_point[pg]} - (LevelW + 1)'(xon_hyst);
      xon_level[pg] = clear[LevelW-1:0];
      xon_open[pg] = !clear[LevelW];
    end
  end

  always_comb begin
    level_t used;
    for (int port = 0; port < Ports; port++) begin
      for (int pg = 0; pg < PGS; pg++) begin
        used = level_t'(shared_used[port][pg]);
        raise[port][pg] = headroom_admit[port][pg] || headroom_used[port][pg] != '0 ||
            used >= xoff_point[pg] || desc_low;
        calm[port][pg] = headroom_used[port][pg] == '0 && xon_open[pg] && used < xon_level[pg] &&
            !desc_low;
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
  logic           stray;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lossless_last <= '0;
    end else begin
      lossless_last <= lossless_q;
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

  a_xoff_lossless :
  assert property (@(posedge clk) disable iff (!rst_n) !stray)
  else $error("XOFF raised for a group that is not lossless");
`endif

endmodule
