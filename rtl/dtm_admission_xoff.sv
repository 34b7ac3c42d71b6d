// =============================================================================
// dtm_admission_xoff.sv : priority flow control state per group
// =============================================================================

module dtm_admission_xoff #(
    parameter  dtm_pkg::cfg_t CFG        = dtm_pkg::FULL_CFG,
    localparam int unsigned   Ports      = CFG.ports,
    localparam int unsigned   PGS        = dtm_pkg::PGS,
    localparam int unsigned   CellCountW = dtm_pkg::cell_count_w(CFG)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [           PGS-1:0]      headroom_admit[Ports],
    input  logic [    CellCountW-1:0]      shared_used   [Ports] [PGS],
    input  logic [    CellCountW-1:0]      headroom_used [Ports] [PGS],
    input  logic [    CellCountW-1:0]      pg_limit      [  PGS],
    input  logic                           desc_low,
    input  logic [dtm_pkg::CLASSES-1:0]    class_lossless,
    input  logic [           PGS-1:0][15:0] pg_xoff,
    input  logic [              15:0]      xon_hyst,
    output logic [           PGS-1:0]      xoff          [Ports]
);

  localparam int unsigned LevelW = ((CellCountW > 16) ? CellCountW : 16) + 2;

  typedef logic [LevelW-1:0] level_t;

  // ===========================================================================
  // Set and clear
  // ===========================================================================
  // The XOFF point is min(PG_XOFF, pg_limit) and the clear level the point
  // less XON_HYST, so shared use is compared with both terms of the minimum
  // after adding the hysteresis. The thresholds are read in the same cycle
  // as the counters, because a registered point would let a return be seen
  // before the admits that lowered the point, and XOFF would drop for a
  // cycle. Headroom in use keeps a group in XOFF, so a group that turns
  // lossless again with cells still in its headroom raises XOFF at once. The
  // lossless mask is registered once more because the thresholds read as
  // zero for two cycles after reset.

  logic [PGS-1:0] raise[Ports];
  logic [PGS-1:0] calm [Ports];
  logic [PGS-1:0] lossless_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lossless_q <= '0;
    end else begin
      lossless_q <= class_lossless[PGS-1:0];
    end
  end

  always_comb begin
    level_t used;
    level_t eased;
    for (int port = 0; port < Ports; port++) begin
      for (int pg = 0; pg < PGS; pg++) begin
        used  = level_t'(shared_used[port][pg]);
        eased = used + level_t'(xon_hyst);
        raise[port][pg] = headroom_admit[port][pg] || headroom_used[port][pg] != '0 ||
            used >= level_t'(pg_xoff[pg]) || used >= level_t'(pg_limit[pg]) || desc_low;
        calm[port][pg] = headroom_used[port][pg] == '0 && eased < level_t'(pg_xoff[pg]) &&
            eased < level_t'(pg_limit[pg]) && !desc_low;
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
