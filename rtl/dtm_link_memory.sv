// =============================================================================
// dtm_link_memory.sv : next-cell pointers, last-cell flags and free walker
// =============================================================================

module dtm_link_memory #(
    parameter  dtm_pkg::cfg_t CFG        = dtm_pkg::FULL_CFG,
    parameter  type           cell_id_t  = logic,
    parameter  type           link_wr_t  = logic,
    parameter  type           bank_rd_t  = logic,
    parameter  type           bank_wr_t  = logic,
    parameter  type           ptr_ret_t  = logic,
    parameter  type           walk_job_t = logic,
    parameter  type           rd_req_t   = logic,
    localparam int unsigned   Ports      = CFG.ports,
    localparam int unsigned   Banks      = CFG.banks
) (
    input  logic      clk,
    input  logic      rst_n,
    input  link_wr_t  link_wr     [Banks],
    input  bank_wr_t  bank_wr     [Banks],
    input  bank_rd_t  bank_rd     [Banks],
    output ptr_ret_t  ptr_ret     [Ports],
    input  logic      walk_valid  [Ports],
    input  walk_job_t walk_job    [Ports],
    output logic      walk_ready  [Ports],
    input  logic      rel_valid   [Banks],
    input  walk_job_t rel_job     [Banks],
    output logic      rel_ready   [Banks],
    output logic      wk_req_valid[Banks],
    output rd_req_t   wk_req      [Banks],
    input  logic      wk_gnt      [Banks]
);

  localparam int unsigned Rows = CFG.bank_rows;
  localparam int unsigned Chains = dtm_pkg::WALK_CHAINS;
  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned CellIdW = $bits(cell_id_t);
  localparam int unsigned TagW = dtm_pkg::TAG_W;

  // ---------------------------------------------------------------------------
  // Next-cell and last-cell RAMs
  // ---------------------------------------------------------------------------
  // The flag of a row is written with its data row from bank_wr. A grant two
  // cycles after the commit reads the RAM one cycle after the flag write, so
  // the RAM needs no bypass.

  typedef struct packed {
    logic             valid;
    logic             walker;
    logic [PortW-1:0] port;
    logic [TagW-1:0]  tag;
  } read_meta_t;

  read_meta_t               read_meta[Banks];
  logic       [CellIdW-1:0] ram_next [Banks];
  logic                     ram_last [Banks];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    dtm_ram_1r1w #(
        .DEPTH(Rows),
        .WIDTH(CellIdW)
    ) u_next_ram (
        .clk    (clk),
        .wr_en  (link_wr[b].valid),
        .wr_addr(link_wr[b].row),
        .wr_data(link_wr[b].next),
        .rd_en  (bank_rd[b].valid),
        .rd_addr(bank_rd[b].row),
        .rd_data(ram_next[b])
    );

    dtm_ram_1r1w #(
        .DEPTH(Rows),
        .WIDTH(1)
    ) u_last_ram (
        .clk    (clk),
        .wr_en  (bank_wr[b].valid),
        .wr_addr(bank_wr[b].row),
        .wr_data(bank_wr[b].last),
        .rd_en  (bank_rd[b].valid),
        .rd_addr(bank_rd[b].row),
        .rd_data(ram_last[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < Banks; b++) begin
        read_meta[b] <= '0;
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        read_meta[b].valid  <= bank_rd[b].valid;
        read_meta[b].walker <= bank_rd[b].walker;
        read_meta[b].port   <= bank_rd[b].port;
        read_meta[b].tag    <= bank_rd[b].tag;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Egress pointer return
  // ---------------------------------------------------------------------------

  logic [  Banks-1:0] port_hit [Ports];
  logic               ret_valid[Ports];
  logic [   TagW-1:0] ret_tag  [Ports];
  logic [CellIdW-1:0] ret_next [Ports];
  logic               ret_last [Ports];

  // Banks merged by OR, one read per port
  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      ret_valid[p] = 1'b0;
      ret_tag[p]   = '0;
      ret_next[p]  = '0;
      ret_last[p]  = 1'b0;
      for (int b = 0; b < Banks; b++) begin
        port_hit[p][b] = read_meta[b].valid && !read_meta[b].walker
            && read_meta[b].port == PortW'(p);
        ret_valid[p] |= port_hit[p][b];
        ret_tag[p] |= port_hit[p][b] ? read_meta[b].tag : '0;
        ret_next[p] |= port_hit[p][b] ? ram_next[b] : '0;
        ret_last[p] |= port_hit[p][b] && ram_last[b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        ptr_ret[p] <= '0;
      end
    end else begin
      for (int p = 0; p < Ports; p++) begin
        ptr_ret[p].valid <= ret_valid[p];
        ptr_ret[p].tag   <= ret_tag[p];
        ptr_ret[p].next  <= ret_next[p];
        ptr_ret[p].last  <= ret_last[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walker pointer return
  // ---------------------------------------------------------------------------

  logic     [  Banks-1:0] chain_hit      [Chains];
  logic                   chain_hit_any  [Chains];
  logic     [CellIdW-1:0] chain_hit_next [Chains];
  logic                   chain_hit_last [Chains];
  logic                   chain_ptr_valid[Chains];
  cell_id_t               chain_ptr_next [Chains];
  logic                   chain_ptr_last [Chains];

  always_comb begin
    for (int i = 0; i < Chains; i++) begin
      chain_hit_any[i]  = 1'b0;
      chain_hit_next[i] = '0;
      chain_hit_last[i] = 1'b0;
      for (int b = 0; b < Banks; b++) begin
        chain_hit[i][b] = read_meta[b].valid && read_meta[b].walker && read_meta[b].tag == TagW'(i);
        chain_hit_any[i] |= chain_hit[i][b];
        chain_hit_next[i] |= chain_hit[i][b] ? ram_next[b] : '0;
        chain_hit_last[i] |= chain_hit[i][b] && ram_last[b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Chains; i++) begin
        chain_ptr_valid[i] <= 1'b0;
      end
    end else begin
      for (int i = 0; i < Chains; i++) begin
        chain_ptr_valid[i] <= chain_hit_any[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Chains; i++) begin
      chain_ptr_next[i] <= chain_hit_next[i];
      chain_ptr_last[i] <= chain_hit_last[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Free walker
  // ---------------------------------------------------------------------------

  dtm_free_walker #(
      .CFG       (CFG),
      .cell_id_t (cell_id_t),
      .walk_job_t(walk_job_t),
      .rd_req_t  (rd_req_t)
  ) u_free_walker (
      .clk         (clk),
      .rst_n       (rst_n),
      .walk_valid  (walk_valid),
      .walk_job    (walk_job),
      .walk_ready  (walk_ready),
      .rel_valid   (rel_valid),
      .rel_job     (rel_job),
      .rel_ready   (rel_ready),
      .wk_req_valid(wk_req_valid),
      .wk_req      (wk_req),
      .wk_gnt      (wk_gnt),
      .ptr_valid   (chain_ptr_valid),
      .ptr_next    (chain_ptr_next),
      .ptr_last    (chain_ptr_last)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar p = 0; p < Ports; p++) begin : g_port_checks
    a_one_return :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(port_hit[p]))
    else $error("two pointer returns for port %0d in one cycle", p);
  end

  for (genvar i = 0; i < Chains; i++) begin : g_chain_checks
    a_one_walk_return :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chain_hit[i]))
    else $error("two pointer returns for chain %0d in one cycle", i);
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank_checks
    a_walker_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_rd[b].valid && bank_rd[b].walker |-> 32'(bank_rd[b].tag) < Chains)
    else $error("walker read on bank %0d carries chain tag %0d", b, bank_rd[b].tag);
  end
`endif

endmodule
