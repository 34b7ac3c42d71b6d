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
  // Append in bank order while there is room
  // ---------------------------------------------------------------------------

  // Reports of one cycle take consecutive entries, lowest bank first. Those
  // that find the log full are lost and only counted.
  always_comb begin
    hits = '0;
    for (int b = 0; b < Banks; b++) begin
      rank[b] = hits;
      hits    = hits + HitW'(hit[b]);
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
