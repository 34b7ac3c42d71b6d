// =============================================================================
// dtm_replicator_port.sv : target resolution for one ingress port
// =============================================================================

module dtm_replicator_port #(
    parameter  dtm_pkg::cfg_t CFG         = dtm_pkg::FULL_CFG,
    parameter  type           hdr_req_t   = logic,
    parameter  type           adm_req_t   = logic,
    parameter  type           port_mask_t = logic,
    parameter  int unsigned   PORT        = 0,
    localparam int unsigned   Ports       = CFG.ports,
    localparam int unsigned   GroupW      = dtm_pkg::group_w(CFG)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    hdr_valid,
    input  hdr_req_t                hdr,
    input  port_mask_t              ct_allow,
    input  logic                    table_wr_en,
    input  logic       [GroupW-1:0] table_wr_index,
    input  port_mask_t              table_wr_bitmap,
    output logic                    adm_req_valid,
    output adm_req_t                adm_req
);

  localparam int unsigned PortW = dtm_pkg::port_w(CFG);

  typedef struct packed {
    dtm_pkg::sideband_t sb;
    port_mask_t         ct_allow;
    logic               group;
  } stage_t;

  // ===========================================================================
  // Group table replica
  // ===========================================================================
  // The port has a replica of its own, so a group header reads in the cycle of
  // its hdr_valid whatever the headers of the other ports do.

  logic                    rd_en;
  logic       [GroupW-1:0] rd_index;
  port_mask_t              rd_data;

  assign rd_en    = hdr_valid && hdr.sb.mcast;
  assign rd_index = hdr.sb.dest[GroupW-1:0];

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
  // Header stage
  // ===========================================================================

  logic   stage_valid;
  stage_t stage;
  stage_t stage_in;

  always_comb begin
    stage_in.sb       = hdr.sb;
    stage_in.ct_allow = ct_allow;
    stage_in.group    = hdr.sb.mcast;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= hdr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_valid) begin
      stage <= stage_in;
    end
  end

  // ===========================================================================
  // Target set and request
  // ===========================================================================

  port_mask_t targets;
  adm_req_t   req_next;
  logic       req_valid;
  adm_req_t   req;

  always_comb begin
    if (stage.group) begin
      targets = rd_data;
    end else begin
      targets = stage.sb.dest[Ports-1:0];
    end

    req_next = '0;
    req_next.src = PortW'(PORT);
    req_next.targets = targets;
    req_next.tc = stage.sb.tc;
    req_next.pg = stage.sb.pg;
    req_next.len = stage.sb.len;
    req_next.cells = dtm_pkg::len_to_cells(stage.sb.len);
    req_next.mcast = (targets & (targets - 1'b1)) != '0;
    req_next.ct = (targets != '0) && ((targets & ~stage.ct_allow) == '0);
    req_next.bad_len = (stage.sb.len == '0) || (stage.sb.len > dtm_pkg::LEN_W'(dtm_pkg::MAX_FRAME));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else begin
      req_valid <= stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      req <= req_next;
    end
  end

  assign adm_req_valid = req_valid;
  assign adm_req       = req;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Read history kept apart from the RAM enable, so a header that skips its
  // read is caught at resolution
  logic              read_done;
  logic [GroupW-1:0] read_index;
  logic              group_resolve;
  logic              group_read_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done <= 1'b0;
    end else begin
      read_done <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    read_index <= rd_index;
  end

  assign group_resolve = stage_valid && stage.group;
  assign group_read_ok = read_done && (read_index == stage.sb.dest[GroupW-1:0]);

  a_group_read :
  assert property (@(posedge clk) disable iff (!rst_n) group_resolve |-> group_read_ok)
  else $error("port %0d resolved a group header without its table read", PORT);

  a_read_header :
  assert property (@(posedge clk) disable iff (!rst_n) read_done |-> group_resolve)
  else $error("port %0d read the group table with no group header", PORT);
`endif

endmodule
