// =============================================================================
// dtm_control_counters.sv : port, group and ECC counters
// =============================================================================

module dtm_control_counters #(
    parameter  dtm_pkg::cfg_t CFG          = dtm_pkg::FULL_CFG,
    parameter  type           port_event_t = logic,
    parameter  type           adm_event_t  = logic,
    parameter  type           ecc_report_t = logic,
    localparam int unsigned   Ports        = CFG.ports,
    localparam int unsigned   Banks        = CFG.banks,
    localparam int unsigned   PortW        = dtm_pkg::port_w(CFG)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  port_event_t                   rx_event     [Ports],
    input  port_event_t                   tx_event     [Ports],
    input  adm_event_t                    adm_event    [Ports],
    input  ecc_report_t                   ecc_report   [Banks],
    input  logic                          rd_sample,
    input  logic        [      PortW-1:0] rd_port,
    input  logic        [dtm_pkg::PG_W-1:0] rd_pg,
    input  logic        [            3:0] rd_counter,
    output logic        [           63:0] rd_value,
    output logic        [           31:0] ecc_sbe_count,
    output logic        [           31:0] ecc_dbe_count,
    output logic                          sbe_seen,
    output logic                          dbe_seen,
    output logic                          lossless_seen,
    output logic                          underrun_seen
);

  localparam int unsigned Pgs = dtm_pkg::PGS;
  localparam int unsigned LenW = dtm_pkg::LEN_W;
  localparam int unsigned BankHitW = $clog2(Banks + 1);

  // Counter numbers, in register order
  localparam int unsigned RxPkts = 0;
  localparam int unsigned RxBytes = 1;
  localparam int unsigned RxDrop = 2;
  localparam int unsigned RxErr = 3;
  localparam int unsigned TxPkts = 4;
  localparam int unsigned TxBytes = 5;
  localparam int unsigned WideCounters = 6;
  localparam int unsigned TxErr = 6;
  localparam int unsigned TxUnderrun = 7;
  localparam int unsigned TxDiscard = 8;
  localparam int unsigned LosslessDrop = 9;
  localparam int unsigned NarrowCounters = 3;

  typedef struct packed {
    logic            rx_pkt;
    logic            rx_err;
    logic [LenW-1:0] rx_bytes;
    logic            rx_drop;
    logic            tx_pkt;
    logic            tx_err;
    logic            tx_underrun;
    logic            tx_discard;
    logic [LenW-1:0] tx_bytes;
    logic            lossless;
    logic [dtm_pkg::PG_W-1:0] pg;
  } port_hit_t;

  port_hit_t              hit        [Ports];
  logic      [LenW-1:0]   wide_inc   [Ports] [WideCounters];
  logic      [    31:0]   wide_low   [Ports] [WideCounters];
  logic      [    31:0]   wide_high  [Ports] [WideCounters];
  logic                   wide_carry [Ports] [WideCounters];
  logic      [    31:0]   narrow     [Ports] [NarrowCounters];
  logic      [    31:0]   pg_drop    [Ports] [Pgs];
  logic      [ Banks-1:0] sbe_hit;
  logic      [ Banks-1:0] dbe_hit;
  logic      [BankHitW-1:0] sbe_sum;
  logic      [BankHitW-1:0] dbe_sum;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        hit[p] <= '0;
      end
      sbe_hit <= '0;
      dbe_hit <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        hit[p].rx_pkt      <= rx_event[p].pkt;
        hit[p].rx_err      <= rx_event[p].pkt && rx_event[p].err;
        hit[p].rx_bytes    <= rx_event[p].pkt ? rx_event[p].bytes : '0;
        hit[p].rx_drop     <= adm_event[p].valid && adm_event[p].frame_drop;
        hit[p].tx_pkt      <= tx_event[p].pkt;
        hit[p].tx_err      <= tx_event[p].pkt && tx_event[p].err;
        hit[p].tx_underrun <= tx_event[p].underrun;
        hit[p].tx_discard  <= tx_event[p].drop;
        hit[p].tx_bytes    <= tx_event[p].pkt ? tx_event[p].bytes : '0;
        hit[p].lossless    <= adm_event[p].valid && adm_event[p].refused != '0
                           && adm_event[p].reason == dtm_pkg::DROP_LOSSLESS;
        hit[p].pg          <= adm_event[p].pg;
      end
      for (int b = 0; b < Banks; b++) begin
        sbe_hit[b] <= ecc_report[b].valid && !ecc_report[b].dbe;
        dbe_hit[b] <= ecc_report[b].valid && ecc_report[b].dbe;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port counters
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < Ports; p++) begin : g_port
    assign wide_inc[p][RxPkts]  = LenW'(hit[p].rx_pkt);
    assign wide_inc[p][RxBytes] = hit[p].rx_bytes;
    assign wide_inc[p][RxDrop]  = LenW'(hit[p].rx_drop);
    assign wide_inc[p][RxErr]   = LenW'(hit[p].rx_err);
    assign wide_inc[p][TxPkts]  = LenW'(hit[p].tx_pkt);
    assign wide_inc[p][TxBytes] = hit[p].tx_bytes;

    for (genvar k = 0; k < WideCounters; k++) begin : g_wide
      dtm_control_wide_counter #(
          .IncW(LenW)
      ) u_count (
          .clk  (clk),
          .rst_n(rst_n),
          .inc  (wide_inc[p][k]),
          .low  (wide_low[p][k]),
          .high (wide_high[p][k]),
          .carry(wide_carry[p][k])
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int k = 0; k < NarrowCounters; k++) begin
          narrow[p][k] <= '0;
        end
        for (int g = 0; g < Pgs; g++) begin
          pg_drop[p][g] <= '0;
        end
      end else begin
        narrow[p][TxErr-WideCounters]      <= narrow[p][TxErr-WideCounters] + 32'(hit[p].tx_err);
        narrow[p][TxUnderrun-WideCounters] <= narrow[p][TxUnderrun-WideCounters]
                                            + 32'(hit[p].tx_underrun);
        narrow[p][TxDiscard-WideCounters]  <= narrow[p][TxDiscard-WideCounters]
                                            + 32'(hit[p].tx_discard);
        if (hit[p].lossless) begin
          pg_drop[p][hit[p].pg] <= pg_drop[p][hit[p].pg] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  // The counter is sampled once, in the sample stage of the read, and held
  // until the answer, so the sampling cycle does not move with the read
  // latency.

  logic [31:0] read_low;
  logic [31:0] read_high;
  logic        read_carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_low   <= '0;
      read_high  <= '0;
      read_carry <= 1'b0;
      rd_value   <= '0;
    end else begin
      if (rd_sample) begin
        read_high  <= '0;
        read_carry <= 1'b0;
        if (32'(rd_counter) < WideCounters) begin
          read_low   <= wide_low[rd_port][rd_counter[2:0]];
          read_high  <= wide_high[rd_port][rd_counter[2:0]];
          read_carry <= wide_carry[rd_port][rd_counter[2:0]];
        end else if (32'(rd_counter) == LosslessDrop) begin
          read_low <= pg_drop[rd_port][rd_pg];
        end else if (32'(rd_counter) < LosslessDrop) begin
          read_low <= narrow[rd_port][32'(rd_counter)-WideCounters];
        end else begin
          read_low <= '0;
        end
      end
      rd_value <= {read_high + 32'(read_carry), read_low};
    end
  end

  // ---------------------------------------------------------------------------
  // ECC counters and interrupt sources
  // ---------------------------------------------------------------------------

  // The bank counts are built from explicit gates, a carry-save tree of full
  // adders and one prefix adder, so that their depth does not depend on the
  // mapper.

  // Full-adder levels that reduce the terms to two rows
  function automatic int unsigned tree_levels(int unsigned terms);
    int unsigned rows;
    int unsigned levels;
    rows   = terms;
    levels = 0;
    while (rows > 2) begin
      rows   = 2 * (rows / 3) + rows % 3;
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int unsigned TreeLevels = tree_levels(Banks);
  localparam int unsigned PrefixLevels = $clog2(BankHitW);

  typedef logic [BankHitW-1:0] count_t;

  // Sklansky prefix adder
  function automatic count_t prefix_add(count_t a, count_t b);
    count_t group_generate;
    count_t group_propagate;
    count_t next_generate;
    count_t next_propagate;
    group_generate  = a & b;
    group_propagate = a ^ b;
    for (int level = 0; level < PrefixLevels; level++) begin
      next_generate  = group_generate;
      next_propagate = group_propagate;
      for (int i = 0; i < BankHitW; i++) begin
        if (((i >> level) & 1) == 1) begin
          next_generate[i]  = group_generate[i] |
              (group_propagate[i] & group_generate[((i >> level) << level) - 1]);
          next_propagate[i] = group_propagate[i] & group_propagate[((i >> level) << level) - 1];
        end
      end
      group_generate  = next_generate;
      group_propagate = next_propagate;
    end
    return (a ^ b) ^ {group_generate[BankHitW-2:0], 1'b0};
  endfunction

  // Carry-save tree over the banks, rows past the live ones being zero
  function automatic count_t bank_count(logic [Banks-1:0] bits);
    count_t rows[Banks];
    count_t next[Banks];
    for (int i = 0; i < Banks; i++) begin
      rows[i] = BankHitW'(bits[i]);
    end
    for (int level = 0; level < TreeLevels; level++) begin
      for (int i = 0; i < Banks; i++) begin
        next[i] = '0;
      end
      for (int t = 0; t < Banks / 3; t++) begin
        count_t a;
        count_t b;
        count_t c;
        a           = rows[3*t];
        b           = rows[3*t+1];
        c           = rows[3*t+2];
        next[2*t]   = a ^ b ^ c;
        next[2*t+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end
      for (int r = 0; r < Banks % 3; r++) begin
        next[2*(Banks/3)+r] = rows[3*(Banks/3)+r];
      end
      rows = next;
    end
    if (Banks == 1) begin
      return rows[0];
    end
    return prefix_add(rows[0], rows[1]);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbe_sum       <= '0;
      dbe_sum       <= '0;
      ecc_sbe_count <= '0;
      ecc_dbe_count <= '0;
      sbe_seen      <= 1'b0;
      dbe_seen      <= 1'b0;
      lossless_seen <= 1'b0;
      underrun_seen <= 1'b0;
    end else begin
      sbe_sum       <= bank_count(sbe_hit);
      dbe_sum       <= bank_count(dbe_hit);
      ecc_sbe_count <= ecc_sbe_count + 32'(sbe_sum);
      ecc_dbe_count <= ecc_dbe_count + 32'(dbe_sum);
      sbe_seen      <= |sbe_hit;
      dbe_seen      <= |dbe_hit;
      lossless_seen <= 1'b0;
      underrun_seen <= 1'b0;
      for (int p = 0; p < Ports; p++) begin
        if (hit[p].lossless) begin
          lossless_seen <= 1'b1;
        end
        if (hit[p].tx_underrun) begin
          underrun_seen <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ecc_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (sbe_hit & dbe_hit) == '0)
  else $error("ECC report counted as both single and double");

  a_ecc_counted :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sbe_sum) + 32'(dbe_sum) == $past(
      32'($countones(sbe_hit | dbe_hit))
  ))
  else $error("ECC reports lost between stages");

  for (genvar p = 0; p < Ports; p++) begin : g_check
    a_discard_not_sent :
    assert property (@(posedge clk) disable iff (!rst_n) !(hit[p].tx_discard && hit[p].tx_pkt))
    else $error("port %0d: frame both sent and discarded", p);

    a_underrun_flagged :
    assert property (@(posedge clk) disable iff (!rst_n) hit[p].tx_underrun |-> hit[p].tx_err)
    else $error("port %0d: underrun without the error flag", p);
  end
`endif

endmodule
