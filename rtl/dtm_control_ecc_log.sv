// =============================================================================
// dtm_control_ecc_log.sv : log of the oldest ECC error reports
// =============================================================================

module dtm_control_ecc_log #(
    parameter  dtm_pkg::cfg_t CFG          = dtm_pkg::FULL_CFG,
    parameter  type           ecc_report_t = logic,
    localparam int unsigned   Banks        = CFG.banks
) (
    input  logic              clk,
    input  logic              rst_n,
    input  ecc_report_t       ecc_report[Banks],
    input  logic              pop,
    output logic       [31:0] status,
    output logic       [31:0] entry,
    output logic              overflow
);

  localparam int unsigned Entries = 16;
  localparam int unsigned PtrW = $clog2(Entries);
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned HitW = $clog2(Banks + 1);
  localparam int unsigned LostW = 16;
  localparam int unsigned RowW = dtm_pkg::row_w(CFG);
  localparam int unsigned BankW = dtm_pkg::bank_w(CFG);

  typedef logic [31:0] word_t;

  if (RowW > 14 || BankW > 4) begin : g_width_check
    $error("row or bank too wide for a log entry");
  end

  logic  [    Banks-1:0] hit;
  word_t                 report   [  Banks];
  logic  [     HitW-1:0] rank     [  Banks];
  logic  [     HitW-1:0] hits;
  logic  [   CountW-1:0] room;
  logic  [     HitW-1:0] taken;
  logic  [     HitW-1:0] dropped;
  word_t                 log_word [Entries];
  logic  [     PtrW-1:0] head;
  logic  [     PtrW-1:0] tail;
  logic  [   CountW-1:0] count;
  logic  [    LostW-1:0] lost;
  logic  [     HitW-1:0] lost_add;
  logic                  lost_clear;
  logic  [      LostW:0] lost_sum;
  logic                  popped;

  // ---------------------------------------------------------------------------
  // Reports, packed as log entries
  // ---------------------------------------------------------------------------

  function automatic word_t pack(logic dbe, logic [4:0] word, logic [7:0] syndrome,
                                 logic [BankW-1:0] bank, logic [RowW-1:0] row);
    word_t result;
    result        = '0;
    result[0]     = dbe;
    result[5:1]   = word;
    result[13:6]  = syndrome;
    result[17:14] = 4'(bank);
    result[31:18] = 14'(row);
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit <= '0;
      for (int b = 0; b < Banks; b++) begin
        report[b] <= '0;
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        hit[b]    <= ecc_report[b].valid;
        report[b] <= pack(ecc_report[b].dbe, ecc_report[b].word, ecc_report[b].syndrome,
                          ecc_report[b].bank, ecc_report[b].row);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Report count
  // ---------------------------------------------------------------------------

  // The total is built from explicit gates, a carry-save tree of full adders
  // and one prefix adder, because a chain of adds leaves its depth to the
  // mapper and the count update behind it does not fit the cycle.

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
  localparam int unsigned PrefixLevels = $clog2(HitW);

  typedef logic [HitW-1:0] count_t;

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
      for (int i = 0; i < HitW; i++) begin
        if (((i >> level) & 1) == 1) begin
          next_generate[i]  = group_generate[i] |
              (group_propagate[i] & group_generate[((i >> level) << level) - 1]);
          next_propagate[i] = group_propagate[i] & group_propagate[((i >> level) << level) - 1];
        end
      end
      group_generate  = next_generate;
      group_propagate = next_propagate;
    end
    return (a ^ b) ^ {group_generate[HitW-2:0], 1'b0};
  endfunction

  // Carry-save tree over the banks, rows past the live ones being zero
  function automatic count_t bank_count(logic [Banks-1:0] bits);
    count_t rows[Banks];
    count_t next[Banks];
    for (int i = 0; i < Banks; i++) begin
      rows[i] = HitW'(bits[i]);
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

  assign hits = bank_count(hit);

  // ---------------------------------------------------------------------------
  // Append in bank order while there is room
  // ---------------------------------------------------------------------------

  // Reports of one cycle take consecutive entries, lowest bank first. Those
  // that find the log full are lost and only counted.
  always_comb begin
    rank[0] = '0;
    for (int b = 1; b < Banks; b++) begin
      rank[b] = rank[b-1] + HitW'(hit[b-1]);
    end
  end

  assign room    = CountW'(Entries) - count;
  assign taken   = (32'(hits) > 32'(room)) ? HitW'(room) : hits;
  assign dropped = hits - taken;
  assign popped  = pop && count != '0;

  always_ff @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      if (hit[b] && 32'(rank[b]) < 32'(room)) begin
        log_word[tail+PtrW'(rank[b])] <= report[b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head     <= '0;
      tail     <= '0;
      count    <= '0;
      overflow <= 1'b0;
    end else begin
      tail     <= tail + PtrW'(taken);
      head     <= head + PtrW'(popped);
      count    <= count + CountW'(taken) - CountW'(popped);
      overflow <= dropped != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Lost count
  // ---------------------------------------------------------------------------

  // The drops of a cycle are registered before they reach the lost count,
  // which keeps the room test and the saturating add in separate cycles. The
  // count therefore follows the log by one cycle.
  assign lost_sum = {1'b0, lost} + (LostW + 1)'(lost_add);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_add   <= '0;
      lost_clear <= 1'b0;
      lost       <= '0;
    end else begin
      lost_add   <= dropped;
      lost_clear <= popped && count == CountW'(Entries);
      if (lost_clear) begin
        lost <= LostW'(lost_add);
      end else if (lost_sum[LostW]) begin
        lost <= '1;
      end else begin
        lost <= lost_sum[LostW-1:0];
      end
    end
  end

  assign status = {lost, 11'd0, count};
  assign entry  = (count != '0) ? log_word[head] : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= Entries)
  else $error("ECC log holds more than %0d entries", Entries);

  a_ring :
  assert property (@(posedge clk) disable iff (!rst_n) PtrW'(count) == PtrW'(tail - head))
  else $error("ECC log pointers disagree with its count");
`endif

endmodule
