// =============================================================================
// dtm_control_watermarks.sv : queue, group and shared-pool watermarks
// =============================================================================

module dtm_control_watermarks #(
    parameter  dtm_pkg::cfg_t CFG        = dtm_pkg::FULL_CFG,
    parameter  type           pg_usage_t = logic,
    localparam int unsigned   Ports      = CFG.ports,
    localparam int unsigned   Queues     = dtm_pkg::queues(CFG),
    localparam int unsigned   QueueW     = dtm_pkg::queue_w(CFG),
    localparam int unsigned   CellCountW = dtm_pkg::cell_count_w(CFG)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [CellCountW-1:0] queue_cells [Queues],
    input  pg_usage_t             pg_usage    [ Ports] [dtm_pkg::PGS],
    input  logic [CellCountW-1:0] shared_used,
    input  logic                  reset_queue,
    input  logic                  reset_group,
    input  logic                  reset_headroom,
    input  logic                  reset_shared,
    input  logic [QueueW-1:0]     reset_index,
    input  logic [QueueW-1:0]     rd_index,
    output logic [CellCountW-1:0] rd_depth,
    output logic [CellCountW-1:0] rd_queue_mark,
    output logic [CellCountW-1:0] rd_group_mark,
    output logic [CellCountW-1:0] rd_headroom_mark,
    output logic [CellCountW-1:0] shared_mark
);

  localparam int unsigned Pgs = dtm_pkg::PGS;
  localparam int unsigned Groups = Ports * Pgs;

  typedef logic [CellCountW-1:0] count_t;

  count_t used         [Groups];
  count_t headroom     [Groups];
  count_t queue_mark   [Queues];
  count_t group_mark   [Groups];
  count_t headroom_mark[Groups];

  // The inputs come from admission flops, so they are compared as they
  // arrive and need no copy here.
  for (genvar n = 0; n < Groups; n++) begin : g_group
    assign used[n]     = pg_usage[n/Pgs][n%Pgs].used;
    assign headroom[n] = pg_usage[n/Pgs][n%Pgs].headroom;
  end

  // ---------------------------------------------------------------------------
  // Highest values, set to the present value by a write
  // ---------------------------------------------------------------------------

  function automatic count_t raise(count_t mark, count_t now, logic restart);
    return (restart || now > mark) ? now : mark;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < Queues; q++) begin
        queue_mark[q] <= '0;
      end
      for (int n = 0; n < Groups; n++) begin
        group_mark[n]    <= '0;
        headroom_mark[n] <= '0;
      end
      shared_mark <= '0;
    end else begin
      for (int q = 0; q < Queues; q++) begin
        queue_mark[q] <= raise(queue_mark[q], queue_cells[q],
                               reset_queue && reset_index == QueueW'(q));
      end
      for (int n = 0; n < Groups; n++) begin
        group_mark[n] <= raise(group_mark[n], used[n], reset_group && reset_index == QueueW'(n));
        headroom_mark[n] <= raise(headroom_mark[n], headroom[n],
                                  reset_headroom && reset_index == QueueW'(n));
      end
      shared_mark <= raise(shared_mark, shared_used, reset_shared);
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_depth         <= '0;
      rd_queue_mark    <= '0;
      rd_group_mark    <= '0;
      rd_headroom_mark <= '0;
    end else begin
      rd_depth         <= queue_cells[rd_index];
      rd_queue_mark    <= queue_mark[rd_index];
      rd_group_mark    <= group_mark[rd_index];
      rd_headroom_mark <= headroom_mark[rd_index];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar q = 0; q < Queues; q++) begin : g_check
    count_t depth_seen;

    always_ff @(posedge clk) begin
      depth_seen <= queue_cells[q];
    end

    a_mark_covers_depth :
    assert property (@(posedge clk) disable iff (!rst_n) queue_mark[q] >= depth_seen)
    else $error("queue %0d: watermark below a past depth", q);
  end
`endif

endmodule
