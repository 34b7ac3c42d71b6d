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
    input  link_wr_t  link_wr       [Banks],
    input  bank_wr_t  bank_wr       [Banks],
    input  bank_rd_t  bank_rd       [Banks],
    output ptr_ret_t  ptr_ret       [Ports],
    input  logic      walk_valid    [Ports],
    input  walk_job_t walk_job      [Ports],
    output logic      walk_ready    [Ports],
    input  logic      single_valid  [Ports],
    input  walk_job_t single_job    [Ports],
    input  logic      rel_valid     [Banks],
    input  walk_job_t rel_job       [Banks],
    output logic      rel_ready     [Banks],
    output logic      wk_req_valid  [Banks],
    output rd_req_t   wk_req        [Banks],
    input  logic      wk_gnt        [Banks],
    output logic      wk_free_valid [Banks],
    output rd_req_t   wk_free       [Banks],
    output logic      rel_free_valid[Banks],
    output rd_req_t   rel_free      [Banks]
);

  localparam int unsigned Rows = CFG.bank_rows;
  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned CellIdW = $bits(cell_id_t);
  localparam int unsigned TagW = dtm_pkg::TAG_W;

  // ---------------------------------------------------------------------------
  // Link RAMs
  // ---------------------------------------------------------------------------
  // A row holds the next-cell pointer and the last-cell flag. The pointer
  // write of a cell clears the flag, and the commit of a last cell sets it.
  // Both can fall on one bank in one cycle, so the flag waits in a pending
  // slot of its bank and a read of a pending row takes the flag from there.
  // Each cell of a bank needs exactly one row write, and only the previous
  // cell of each ingress port can owe one from before a busy stretch of the
  // write port, so Ports slots never overflow.

  localparam int unsigned RowW = dtm_pkg::row_w(CFG);
  localparam int unsigned Slots = Ports;

  typedef logic [RowW-1:0] row_t;

  typedef struct packed {
    logic               last;
    logic [CellIdW-1:0] next;
  } link_row_t;

  typedef struct packed {
    logic             valid;
    logic             walker;
    logic [PortW-1:0] port;
    logic [TagW-1:0]  tag;
    logic             pending;
  } read_meta_t;

  read_meta_t               read_meta [Banks];
  link_row_t                ram_word  [Banks];
  logic       [CellIdW-1:0] ram_next  [Banks];
  logic                     ram_last  [Banks];
  logic       [  Slots-1:0] slot_valid[Banks];
  row_t                     slot_row  [Banks] [Slots];
  logic                     read_hit  [Banks];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic      [Slots-1:0] slot_read;
    logic      [Slots-1:0] slot_link;
    logic      [Slots-1:0] slot_drain;
    logic      [Slots-1:0] slot_fill;
    logic      [Slots-1:0] slot_open;
    logic                  flag_commit;
    logic                  link_busy;
    logic                  drain;
    logic                  direct;
    logic                  fill;
    row_t                  drain_row;
    logic                  wr_en;
    row_t                  wr_addr;
    link_row_t             wr_data;

    assign flag_commit = bank_wr[b].valid && bank_wr[b].last;
    assign link_busy   = link_wr[b].valid;

    always_comb begin
      for (int s = 0; s < Slots; s++) begin
        slot_read[s] = slot_valid[b][s] && slot_row[b][s] == row_t'(bank_rd[b].row);
        slot_link[s] = slot_valid[b][s] && slot_row[b][s] == row_t'(link_wr[b].row);
      end
    end

    // Lowest pending slot drains, lowest open slot fills
    assign slot_drain = slot_valid[b] & ~(slot_valid[b] - 1'b1);
    assign slot_open  = ~slot_valid[b] | (drain ? slot_drain : '0);
    assign slot_fill  = slot_open & ~(slot_open - 1'b1);

    always_comb begin
      drain_row = '0;
      for (int s = 0; s < Slots; s++) begin
        drain_row |= slot_drain[s] ? slot_row[b][s] : '0;
      end
    end

    assign drain  = !link_busy && slot_valid[b] != '0;
    assign direct = !link_busy && slot_valid[b] == '0 && flag_commit;
    assign fill   = flag_commit && !direct;

    // The pointer write goes first, then a pending flag, then a new one
    always_comb begin
      wr_en   = link_busy || drain || direct;
      wr_addr = row_t'(bank_wr[b].row);
      wr_data = '{last: 1'b1, next: '0};
      if (link_busy) begin
        wr_addr = row_t'(link_wr[b].row);
        wr_data = '{last: 1'b0, next: link_wr[b].next};
      end else if (drain) begin
        wr_addr = drain_row;
      end
    end

    // A pointer write to a pending row means the row was freed and taken by
    // a cell that is not last, so its old flag is dropped.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid[b] <= '0;
      end else begin
        slot_valid[b] <= (slot_valid[b] & ~(drain ? slot_drain : '0)
                          & ~(link_busy ? slot_link : '0)) | (fill ? slot_fill : '0);
      end
    end

    always_ff @(posedge clk) begin
      for (int s = 0; s < Slots; s++) begin
        if (fill && slot_fill[s]) begin
          slot_row[b][s] <= row_t'(bank_wr[b].row);
        end
      end
    end

    assign read_hit[b] = bank_rd[b].valid && slot_read != '0;

    dtm_ram_1r1w #(
        .DEPTH(Rows),
        .WIDTH($bits(link_row_t))
    ) u_link_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (bank_rd[b].valid),
        .rd_addr(bank_rd[b].row),
        .rd_data(ram_word[b])
    );

    assign ram_next[b] = ram_word[b].next;
    assign ram_last[b] = ram_word[b].last || read_meta[b].pending;

`ifndef SYNTHESIS
    a_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n) fill |-> slot_fill != '0)
    else $error("bank %0d: no pending slot for a last-cell flag", b);
    a_one_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_busy && flag_commit |-> link_wr[b].row != bank_wr[b].row)
    else $error("bank %0d: pointer and last-cell flag written to one row", b);
`endif
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < Banks; b++) begin
        read_meta[b] <= '0;
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        read_meta[b].valid   <= bank_rd[b].valid;
        read_meta[b].walker  <= bank_rd[b].walker;
        read_meta[b].port    <= bank_rd[b].port;
        read_meta[b].tag     <= bank_rd[b].tag;
        read_meta[b].pending <= read_hit[b];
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
  // Registered per bank, and the walker hands each return to the chain it
  // granted

  logic     walk_ret_valid[Banks];
  cell_id_t walk_ret_next [Banks];
  logic     walk_ret_last [Banks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < Banks; b++) begin
        walk_ret_valid[b] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        walk_ret_valid[b] <= read_meta[b].valid && read_meta[b].walker;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      walk_ret_next[b] <= ram_next[b];
      walk_ret_last[b] <= ram_last[b];
    end
  end

  // ---------------------------------------------------------------------------
  // Free walker
  // ---------------------------------------------------------------------------

  logic read_free[Banks];

  for (genvar b = 0; b < Banks; b++) begin : g_read_free
    assign read_free[b] = bank_rd[b].valid && bank_rd[b].free;
  end

  dtm_free_walker #(
      .CFG       (CFG),
      .cell_id_t (cell_id_t),
      .walk_job_t(walk_job_t),
      .rd_req_t  (rd_req_t)
  ) u_free_walker (
      .clk           (clk),
      .rst_n         (rst_n),
      .walk_valid    (walk_valid),
      .walk_job      (walk_job),
      .walk_ready    (walk_ready),
      .single_valid  (single_valid),
      .single_job    (single_job),
      .rel_valid     (rel_valid),
      .rel_job       (rel_job),
      .rel_ready     (rel_ready),
      .wk_req_valid  (wk_req_valid),
      .wk_req        (wk_req),
      .wk_gnt        (wk_gnt),
      .ptr_valid     (walk_ret_valid),
      .ptr_next      (walk_ret_next),
      .ptr_last      (walk_ret_last),
      .read_free     (read_free),
      .wk_free_valid (wk_free_valid),
      .wk_free       (wk_free),
      .rel_free_valid(rel_free_valid),
      .rel_free      (rel_free)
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
`endif

endmodule
