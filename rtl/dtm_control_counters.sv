// =============================================================================
// dtm_control_counters.sv : statistics counter bank for the control unit
// =============================================================================

module dtm_control_counters #(
    parameter  dtm_pkg::cfg_t CFG          = dtm_pkg::FULL_CFG,
    parameter  type           port_event_t = logic,
    parameter  type           drop_event_t = logic,
    parameter  type           ecc_report_t = logic,
    localparam int unsigned   Ports        = CFG.ports,
    localparam int unsigned   Banks        = CFG.banks,
    localparam int unsigned   Queues       = dtm_pkg::queues(CFG),
    localparam int unsigned   PortCounters = 7,
    localparam int unsigned   CountW       = 32
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  port_event_t              rx_event     [ Ports],
    input  port_event_t              tx_event     [ Ports],
    input  drop_event_t              drop_event   [ Ports],
    input  ecc_report_t              ecc_report   [ Banks],
    output logic        [CountW-1:0] port_count   [ Ports][PortCounters],
    output logic        [CountW-1:0] queue_drop   [Queues],
    output logic        [CountW-1:0] ecc_sbe_count,
    output logic        [CountW-1:0] ecc_dbe_count,
    output logic                     sbe_seen,
    output logic                     dbe_seen,
    output logic                     tx_err_seen
);

  localparam int unsigned QueueW = dtm_pkg::queue_w(CFG);
  localparam int unsigned PortHitW = $clog2(Ports + 1);
  localparam int unsigned BankHitW = $clog2(Banks + 1);
  localparam int unsigned LenW = dtm_pkg::LEN_W;

  // Counter order inside a port, equal to the register word offset
  localparam int unsigned RxPkts = 0;
  localparam int unsigned RxBytes = 1;
  localparam int unsigned RxDrop = 2;
  localparam int unsigned RxErr = 3;
  localparam int unsigned TxPkts = 4;
  localparam int unsigned TxBytes = 5;
  localparam int unsigned TxErr = 6;

  typedef struct packed {
    logic            pkt;
    logic            err;
    logic            drop;
    logic [LenW-1:0] bytes;
  } event_t;

  event_t                rx_stage  [ Ports];
  event_t                tx_stage  [ Ports];
  logic   [   Ports-1:0] drop_hit;
  logic   [  QueueW-1:0] drop_queue[ Ports];
  logic   [PortHitW-1:0] drop_sum  [Queues];
  logic   [PortHitW-1:0] drop_count[Queues];
  logic   [   Banks-1:0] sbe_hit;
  logic   [   Banks-1:0] dbe_hit;
  logic   [BankHitW-1:0] sbe_count;
  logic   [BankHitW-1:0] dbe_count;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------

  // Only drops decided by the thresholds name a real target queue
  function automatic logic queue_drop_reason(dtm_pkg::drop_e reason);
    return reason inside {dtm_pkg::DROP_SHARED, dtm_pkg::DROP_QUEUE, dtm_pkg::DROP_DESC,
                          dtm_pkg::DROP_LOSSLESS};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        rx_stage[p]   <= '0;
        tx_stage[p]   <= '0;
        drop_queue[p] <= '0;
      end
      drop_hit <= '0;
      sbe_hit  <= '0;
      dbe_hit  <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        rx_stage[p]   <= '{rx_event[p].pkt, rx_event[p].err, rx_event[p].drop, rx_event[p].bytes};
        tx_stage[p]   <= '{tx_event[p].pkt, tx_event[p].err, tx_event[p].drop, tx_event[p].bytes};
        drop_hit[p]   <= drop_event[p].valid && queue_drop_reason(drop_event[p].reason);
        drop_queue[p] <= {drop_event[p].dst, drop_event[p].tc};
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        for (int k = 0; k < PortCounters; k++) begin
          port_count[p][k] <= '0;
        end
      end
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (rx_stage[p].pkt) begin
          port_count[p][RxPkts]  <= port_count[p][RxPkts] + 1'b1;
          port_count[p][RxBytes] <= port_count[p][RxBytes] + CountW'(rx_stage[p].bytes);
          if (rx_stage[p].drop) begin
            port_count[p][RxDrop] <= port_count[p][RxDrop] + 1'b1;
          end
          if (rx_stage[p].err) begin
            port_count[p][RxErr] <= port_count[p][RxErr] + 1'b1;
          end
        end
        if (tx_stage[p].pkt) begin
          port_count[p][TxPkts]  <= port_count[p][TxPkts] + 1'b1;
          port_count[p][TxBytes] <= port_count[p][TxBytes] + CountW'(tx_stage[p].bytes);
          if (tx_stage[p].err) begin
            port_count[p][TxErr] <= port_count[p][TxErr] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue drop counters
  // ---------------------------------------------------------------------------

  // Every port can drop into the same queue in one cycle, so the hits are
  // summed per queue in one stage and added to the counter in the next.
  always_comb begin
    for (int q = 0; q < Queues; q++) begin
      drop_sum[q] = '0;
      for (int p = 0; p < Ports; p++) begin
        drop_sum[q] = drop_sum[q] + PortHitW'(drop_hit[p] && drop_queue[p] == QueueW'(q));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < Queues; q++) begin
        drop_count[q] <= '0;
      end
    end else begin
      for (int q = 0; q < Queues; q++) begin
        drop_count[q] <= drop_sum[q];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < Queues; q++) begin
        queue_drop[q] <= '0;
      end
    end else begin
      for (int q = 0; q < Queues; q++) begin
        queue_drop[q] <= queue_drop[q] + CountW'(drop_count[q]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ECC counters and interrupt sources
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbe_count     <= '0;
      dbe_count     <= '0;
      ecc_sbe_count <= '0;
      ecc_dbe_count <= '0;
      sbe_seen      <= 1'b0;
      dbe_seen      <= 1'b0;
      tx_err_seen   <= 1'b0;
    end else begin
      sbe_count     <= BankHitW'($countones(sbe_hit));
      dbe_count     <= BankHitW'($countones(dbe_hit));
      ecc_sbe_count <= ecc_sbe_count + CountW'(sbe_count);
      ecc_dbe_count <= ecc_dbe_count + CountW'(dbe_count);
      sbe_seen      <= |sbe_hit;
      dbe_seen      <= |dbe_hit;
      tx_err_seen   <= 1'b0;
      for (int p = 0; p < Ports; p++) begin
        if (tx_stage[p].pkt && tx_stage[p].err) begin
          tx_err_seen <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [31:0] drop_hit_total;
  logic [31:0] drop_count_total;

  always_comb begin
    drop_hit_total   = 32'($countones(drop_hit));
    drop_count_total = '0;
    for (int q = 0; q < Queues; q++) begin
      drop_count_total = drop_count_total + 32'(drop_count[q]);
    end
  end

  a_drops_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) drop_count_total == $past(drop_hit_total))
  else $error("queue drop hits lost between stages");

  a_ecc_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (sbe_hit & dbe_hit) == '0)
  else $error("ECC report counted as both single and double");

  a_ecc_counted :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sbe_count) + 32'(dbe_count) == $past(
      32'($countones(sbe_hit | dbe_hit))
  ))
  else $error("ECC reports lost between stages");
`endif

endmodule
