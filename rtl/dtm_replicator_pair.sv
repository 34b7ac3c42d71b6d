// =============================================================================
// dtm_replicator_pair.sv : target resolution for one port pair
// =============================================================================

module dtm_replicator_pair #(
    parameter  dtm_pkg::cfg_t CFG         = dtm_pkg::FULL_CFG,
    parameter  type           hdr_req_t   = logic,
    parameter  type           adm_req_t   = logic,
    parameter  type           port_mask_t = logic,
    parameter  int unsigned   PAIR        = 0,
    localparam int unsigned   Ports       = CFG.ports,
    localparam int unsigned   GroupW      = dtm_pkg::group_w(CFG)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              hdr_valid     [2],
    input  hdr_req_t          hdr           [2],
    input  port_mask_t        ct_allow      [2],
    input  logic              table_wr_en,
    input  logic [GroupW-1:0] table_wr_index,
    input  port_mask_t        table_wr_bitmap,
    output logic              adm_req_valid [2],
    output adm_req_t          adm_req       [2]
);

  localparam int unsigned PortW = dtm_pkg::port_w(CFG);

  // A header waits in stage 1 for one cycle and, when slow, in stage 2 for
  // one more. Group is set when the target set comes from the table.
  typedef struct packed {
    dtm_pkg::sideband_t sb;
    port_mask_t         ct_allow;
    logic               group;
    logic               slow;
    logic               miss;
  } stage_t;

  // ===========================================================================
  // Read slot of the shared replica
  // ===========================================================================
  // The replica has one read per cycle. A new group header reads in its own
  // cycle (fast) or the next (slow). A port whose previous header is slow
  // keeps its next header slow, to keep its requests in order. When two
  // headers want one slot, the pair's preference bit picks one and flips. A
  // header that finds no slot in either cycle is resolved with no targets.
  // That needs a one-beat group frame on a port of the pair with another
  // frame right behind it, which back-to-back 64-byte frames never give.

  logic              stage1_valid[2];
  stage_t            stage1      [2];
  logic              stage2_valid[2];
  stage_t            stage2      [2];

  logic              locked      [2];
  logic              deferred    [2];
  logic              wants       [2];
  logic              candidate   [2];
  logic              fast        [2];
  logic              late        [2];
  logic              late_slot   [2];
  logic              prefer;
  logic              fast_tie;
  logic              late_tie;
  logic              slot_busy;

  logic              rd_en;
  logic [GroupW-1:0] rd_index;
  port_mask_t        rd_data;

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      locked[j]    = stage1_valid[j] && stage1[j].slow;
      deferred[j]  = locked[j] && stage1[j].group && !stage1[j].miss;
      wants[j]     = hdr_valid[j] && hdr[j].sb.mcast;
      candidate[j] = wants[j] && !locked[j];
    end
    slot_busy = deferred[0] || deferred[1];

    // Fast reads
    fast_tie = !slot_busy && candidate[0] && candidate[1];
    fast[0]  = !slot_busy && candidate[0] && (!candidate[1] || !prefer);
    fast[1]  = !slot_busy && candidate[1] && (!candidate[0] || prefer);

    // Slow reads in the next cycle
    for (int j = 0; j < 2; j++) begin
      late[j] = wants[j] && !fast[j];
    end
    late_tie     = late[0] && late[1];
    late_slot[0] = late[0] && (!late[1] || !prefer);
    late_slot[1] = late[1] && (!late[0] || prefer);

    // Read address
    rd_en    = slot_busy || fast[0] || fast[1];
    rd_index = '0;
    if (deferred[0]) begin
      rd_index = stage1[0].sb.dest[GroupW-1:0];
    end else if (deferred[1]) begin
      rd_index = stage1[1].sb.dest[GroupW-1:0];
    end else if (fast[0]) begin
      rd_index = hdr[0].sb.dest[GroupW-1:0];
    end else if (fast[1]) begin
      rd_index = hdr[1].sb.dest[GroupW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer <= 1'b0;
    end else if (fast_tie || late_tie) begin
      prefer <= !prefer;
    end
  end

  // ===========================================================================
  // Group table replica
  // ===========================================================================

  dtm_ram_1r1w #(
      .DEPTH(CFG.mc_groups),
      .WIDTH(Ports)
  ) u_table (
      .clk    (clk),
      .wr_en  (table_wr_en),
      .wr_addr(table_wr_index),
      .wr_data(table_wr_bitmap),
      .rd_en  (rd_en),
      .rd_addr(rd_index),
      .rd_data(rd_data)
  );

  // ===========================================================================
  // Resolution per port
  // ===========================================================================
  // The replica output belongs to whichever stage of the pair read it in the
  // previous cycle, so each port resolves from stage 2 when it holds a slow
  // header and from stage 1 otherwise.

  stage_t     stage_in    [2];
  logic       req_load    [2];
  stage_t     resolve     [2];
  port_mask_t targets     [2];
  adm_req_t   req_next    [2];
  logic       req_valid   [2];
  adm_req_t   req         [2];

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      stage_in[j].sb       = hdr[j].sb;
      stage_in[j].ct_allow = ct_allow[j];
      stage_in[j].group    = hdr[j].sb.mcast;
      stage_in[j].slow     = locked[j] || late[j];
      stage_in[j].miss     = late[j] && !late_slot[j];
    end
  end

  // Stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < 2; j++) begin
        stage1_valid[j] <= 1'b0;
        stage2_valid[j] <= 1'b0;
        req_valid[j]    <= 1'b0;
      end
    end else begin
      for (int j = 0; j < 2; j++) begin
        stage1_valid[j] <= hdr_valid[j];
        stage2_valid[j] <= stage1_valid[j] && stage1[j].slow;
        req_valid[j]    <= req_load[j];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < 2; j++) begin
      if (hdr_valid[j]) begin
        stage1[j] <= stage_in[j];
      end
      if (stage1_valid[j] && stage1[j].slow) begin
        stage2[j] <= stage1[j];
      end
      if (req_load[j]) begin
        req[j] <= req_next[j];
      end
    end
  end

  // Target set and request
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      req_load[j] = stage2_valid[j] || (stage1_valid[j] && !stage1[j].slow);
      resolve[j]  = stage2_valid[j] ? stage2[j] : stage1[j];

      if (!resolve[j].group) begin
        targets[j] = resolve[j].sb.dest[Ports-1:0];
      end else if (resolve[j].miss) begin
        targets[j] = '0;
      end else begin
        targets[j] = rd_data;
      end

      req_next[j]         = '0;
      req_next[j].src     = PortW'(2 * PAIR + j);
      req_next[j].targets = targets[j];
      req_next[j].tc      = resolve[j].sb.tc;
      req_next[j].pg      = resolve[j].sb.pg;
      req_next[j].len     = resolve[j].sb.len;
      req_next[j].cells   = dtm_pkg::len_to_cells(resolve[j].sb.len);
      req_next[j].mcast   = (targets[j] & (targets[j] - 1'b1)) != '0;
      req_next[j].ct      = (targets[j] != '0) && ((targets[j] & ~resolve[j].ct_allow) == '0);
      req_next[j].bad_len = (resolve[j].sb.len == '0) ||
          (resolve[j].sb.len > dtm_pkg::LEN_W'(dtm_pkg::MAX_FRAME));

      adm_req_valid[j] = req_valid[j];
      adm_req[j]       = req[j];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic deferred_both;
  logic fast_both;
  logic late_both;
  logic resolve_both [2];
  logic req_miss_0;
  logic req_miss_1;

  assign deferred_both   = deferred[0] && deferred[1];
  assign fast_both       = fast[0] && fast[1];
  assign late_both       = late_slot[0] && late_slot[1];
  assign resolve_both[0] = stage2_valid[0] && stage1_valid[0] && !stage1[0].slow;
  assign resolve_both[1] = stage2_valid[1] && stage1_valid[1] && !stage1[1].slow;
  assign req_miss_0      = req_load[0] && resolve[0].group && resolve[0].miss;
  assign req_miss_1      = req_load[1] && resolve[1].group && resolve[1].miss;

  a_one_deferred :
  assert property (@(posedge clk) disable iff (!rst_n) !deferred_both)
  else $error("two deferred group reads in one cycle");

  a_one_fast :
  assert property (@(posedge clk) disable iff (!rst_n) !fast_both && !(slot_busy && fast[0]) &&
      !(slot_busy && fast[1]))
  else $error("two group reads in one cycle");

  a_one_late :
  assert property (@(posedge clk) disable iff (!rst_n) !late_both)
  else $error("two group reads reserved for the next cycle");

  a_stage_order_0 :
  assert property (@(posedge clk) disable iff (!rst_n) !resolve_both[0])
  else $error("port %0d resolved two headers in one cycle", 2 * PAIR);

  a_stage_order_1 :
  assert property (@(posedge clk) disable iff (!rst_n) !resolve_both[1])
  else $error("port %0d resolved two headers in one cycle", 2 * PAIR + 1);

  c_group_miss_0 :
  cover property (@(posedge clk) disable iff (!rst_n) req_miss_0);

  c_group_miss_1 :
  cover property (@(posedge clk) disable iff (!rst_n) req_miss_1);
`endif

endmodule
