// =============================================================================
// dtm_egress_shaper.sv : token bucket of one class or port
// =============================================================================

module dtm_egress_shaper #(
    parameter int unsigned LevelW = 26
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [dtm_pkg::RATE_W-1:0]  rate,
    input  logic [dtm_pkg::BURST_W-1:0] burst,
    input  logic                        charge,
    input  logic [ dtm_pkg::LEN_W-1:0]  charge_len,
    output logic                        active,
    output logic                        ready
);

  localparam int unsigned FracW = dtm_pkg::RATE_FRAC_W;

  typedef logic signed [LevelW-1:0] level_t;

  // The level saturates here so that a minimum bucket charged far beyond its
  // rate cannot wrap.
  localparam level_t Floor = level_t'(-(64'sd1 <<< (LevelW - 2)));
  localparam level_t Top = level_t'((64'sd1 <<< (LevelW - 1)) - 1);

  if (LevelW < dtm_pkg::LEN_W + 4 || LevelW < dtm_pkg::BURST_W + 4) begin : g_width_check
    $error("LevelW %0d is too narrow for the burst and the frame length", LevelW);
  end

  level_t                level;
  logic   [ FracW-1:0]   fraction;
  logic                  carry;
  level_t                limit_even;
  level_t                limit_odd;
  logic                  full;
  level_t                whole;
  level_t                charged;
  level_t                summed;
  level_t                clipped;
  level_t                level_next;
  logic   [   FracW:0]   fraction_sum;

  assign active = rate != '0;
  assign ready  = !level[LevelW-1];

  // ---------------------------------------------------------------------------
  // Clip thresholds
  // ---------------------------------------------------------------------------

  // The bucket reaches its burst when level + gain >= burst. The two limits
  // are registered from the configuration so the compare is a single carry
  // chain. After a commit they lag by one cycle, which only delays the clip.
  // They leave reset at the top of the range, so the first cycle never clips.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_even <= Top;
      limit_odd  <= Top;
    end else begin
      limit_even <= level_t'(burst) - whole;
      limit_odd  <= level_t'(burst) - whole - level_t'(1);
    end
  end

  assign full = carry ? (level >= limit_odd) : (level >= limit_even);

  // ---------------------------------------------------------------------------
  // Level update
  // ---------------------------------------------------------------------------

  // An off shaper holds its bucket at the reset value and is not charged, so
  // turning it on later starts from 0 rather than from the debt of the
  // traffic it let through.

  // The fraction carry is added to the whole bytes one cycle later, so the
  // rate accumulates exactly with two short carry chains.
  assign fraction_sum = {1'b0, fraction} + {1'b0, rate[FracW-1:0]};
  assign whole        = level_t'(rate[dtm_pkg::RATE_W-1:FracW]);
  assign charged      = charge ? level_t'(charge_len) : '0;
  assign summed       = level + whole + level_t'(carry) - charged;
  assign clipped      = level_t'(burst) - charged;

  always_comb begin
    level_next = full ? clipped : summed;
    if (level_next[LevelW-1:LevelW-2] == 2'b10) begin
      level_next = Floor;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level    <= '0;
      fraction <= '0;
      carry    <= 1'b0;
    end else if (!active) begin
      level    <= '0;
      fraction <= '0;
      carry    <= 1'b0;
    end else begin
      level <= level_next;
      if (full) begin
        fraction <= '0;
        carry    <= 1'b0;
      end else begin
        fraction <= fraction_sum[FracW-1:0];
        carry    <= fraction_sum[FracW];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_floor :
  assert property (@(posedge clk) disable iff (!rst_n) level >= Floor)
  else $error("bucket level below its floor");

  // The limits lag a commit by one cycle, so the clip is checked once the
  // configuration has been stable for two cycles.
  a_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n)
      $stable(burst) && $stable(rate) && $past($stable(burst) && $stable(rate))
      |=> level <= level_t'($past(burst)))
  else $error("bucket level above its burst");
`endif

endmodule
