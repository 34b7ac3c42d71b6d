// =============================================================================
// dtm_desc_pool.sv : one lane's descriptor RAMs and free list
// =============================================================================

module dtm_desc_pool #(
    parameter  dtm_pkg::cfg_t CFG    = dtm_pkg::FULL_CFG,
    parameter  type           desc_t = logic,
    localparam int unsigned   Descs  = CFG.lane_descs,
    localparam int unsigned   IdxW   = dtm_pkg::desc_idx_w(CFG),
    localparam int unsigned   CountW = $clog2(CFG.lane_descs + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic               alloc_valid,
    output logic  [  IdxW-1:0] alloc_idx,
    input  logic               alloc_taken,
    input  logic               desc_wr_en,
    input  logic  [  IdxW-1:0] desc_wr_idx,
    input  desc_t              desc_wr_data,
    input  logic               link_wr_en,
    input  logic  [  IdxW-1:0] link_wr_idx,
    input  logic  [  IdxW-1:0] link_wr_next,
    input  logic               read_en,
    input  logic  [  IdxW-1:0] read_idx,
    output desc_t              read_desc,
    output logic  [  IdxW-1:0] read_next,
    input  logic               free_en,
    input  logic  [  IdxW-1:0] free_idx,
    output logic  [CountW-1:0] free_count
);

  localparam int unsigned DescW = $bits(desc_t);
  localparam int unsigned ReadyDepth = 4;
  localparam int unsigned ReadyCountW = $clog2(ReadyDepth + 1);

  // ---------------------------------------------------------------------------
  // Descriptor and next-descriptor RAMs
  // ---------------------------------------------------------------------------

  dtm_ram_1r1w #(
      .DEPTH(Descs),
      .WIDTH(DescW)
  ) u_desc_ram (
      .clk    (clk),
      .wr_en  (desc_wr_en),
      .wr_addr(desc_wr_idx),
      .wr_data(desc_wr_data),
      .rd_en  (read_en),
      .rd_addr(read_idx),
      .rd_data(read_desc)
  );

  dtm_ram_1r1w #(
      .DEPTH(Descs),
      .WIDTH(IdxW)
  ) u_next_ram (
      .clk    (clk),
      .wr_en  (link_wr_en),
      .wr_addr(link_wr_idx),
      .wr_data(link_wr_next),
      .rd_en  (read_en),
      .rd_addr(read_idx),
      .rd_data(read_next)
  );

  // ---------------------------------------------------------------------------
  // Free-list FIFO RAM
  // ---------------------------------------------------------------------------

  logic [  IdxW-1:0] list_wr_ptr;
  logic [  IdxW-1:0] list_rd_ptr;
  logic [CountW-1:0] list_count;
  logic [  IdxW-1:0] list_rd_data;
  logic              list_rd_en;

  function automatic logic [IdxW-1:0] list_step(logic [IdxW-1:0] ptr);
    return (ptr == IdxW'(Descs - 1)) ? '0 : ptr + 1'b1;
  endfunction

  dtm_ram_1r1w #(
      .DEPTH(Descs),
      .WIDTH(IdxW)
  ) u_list_ram (
      .clk    (clk),
      .wr_en  (free_en),
      .wr_addr(list_wr_ptr),
      .wr_data(free_idx),
      .rd_en  (list_rd_en),
      .rd_addr(list_rd_ptr),
      .rd_data(list_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_wr_ptr <= '0;
      list_rd_ptr <= '0;
      list_count  <= '0;
    end else begin
      if (free_en) begin
        list_wr_ptr <= list_step(list_wr_ptr);
      end
      if (list_rd_en) begin
        list_rd_ptr <= list_step(list_rd_ptr);
      end
      list_count <= list_count + CountW'(free_en) - CountW'(list_rd_en);
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch into the ready FIFO
  // ---------------------------------------------------------------------------

  // Fresh indices are used up before the free list is read. Both sources take
  // one cycle, and at most one fetch is in flight.
  logic [     CountW-1:0] fresh_next;
  logic                   fresh_left;
  logic                   fetch_en;
  logic                   fetch_fresh;
  logic                   fetch_list;
  logic [       IdxW-1:0] fetch_idx;
  logic                   fetch_in_flight;
  logic [ReadyCountW-1:0] ready_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   ready_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       IdxW-1:0] ready_data;

  assign fresh_left = fresh_next != CountW'(Descs);
  assign fetch_in_flight = fetch_fresh || fetch_list;
  assign fetch_en        = (ReadyCountW + 1)'(ready_count) + (ReadyCountW + 1)'(fetch_in_flight)
      < (ReadyCountW + 1)'(ReadyDepth);
  assign list_rd_en = fetch_en && !fresh_left && list_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_next  <= '0;
      fetch_fresh <= 1'b0;
      fetch_list  <= 1'b0;
    end else begin
      fetch_fresh <= fetch_en && fresh_left;
      fetch_list  <= list_rd_en;
      if (fetch_en && fresh_left) begin
        fresh_next <= fresh_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_en && fresh_left) begin
      fetch_idx <= fresh_next[IdxW-1:0];
    end
  end

  assign ready_data = fetch_fresh ? fetch_idx : list_rd_data;

  // ---------------------------------------------------------------------------
  // Ready FIFO, two interleaved halves
  // ---------------------------------------------------------------------------

  // The descriptor offered in one cycle is popped in the next, when the
  // arbiter reports it taken on alloc_taken. The entry behind it is offered
  // meanwhile, which the two halves make visible.
  localparam int unsigned HalfDepth = ReadyDepth / 2;
  localparam int unsigned HalfCountW = $clog2(HalfDepth + 1);

  logic                  push_odd;
  logic                  pop_odd;
  logic [           1:0] half_push;
  logic [           1:0] half_pop;
  logic [      IdxW-1:0] half_head  [2];
  logic [           1:0] half_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [           1:0] half_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HalfCountW-1:0] half_count [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_odd <= 1'b0;
      pop_odd  <= 1'b0;
    end else begin
      push_odd <= push_odd ^ fetch_in_flight;
      pop_odd  <= pop_odd ^ alloc_taken;
    end
  end

  assign half_push = {push_odd, !push_odd} & {2{fetch_in_flight}};
  assign half_pop  = {pop_odd, !pop_odd} & {2{alloc_taken}};

  for (genvar h = 0; h < 2; h++) begin : g_half
    dtm_fifo #(
        .T    (logic [IdxW-1:0]),
        .DEPTH(HalfDepth)
    ) u_ready_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (half_push[h]),
        .push_data(ready_data),
        .pop      (half_pop[h]),
        .head     (half_head[h]),
        .empty    (half_empty[h]),
        .full     (half_full[h]),
        .count    (half_count[h])
    );
  end

  // Offer
  logic offer_odd;

  assign ready_count = ReadyCountW'(half_count[0]) + ReadyCountW'(half_count[1]);
  assign ready_full = ready_count == ReadyCountW'(ReadyDepth);
  assign offer_odd = pop_odd ^ alloc_taken;
  assign alloc_idx = half_head[offer_odd];
  assign alloc_valid = !half_empty[offer_odd];

  // A descriptor being popped was taken in the previous cycle
  assign free_count = CountW'(Descs) - fresh_next + list_count + CountW'(ready_count)
      + CountW'(fetch_in_flight) - CountW'(alloc_taken);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Allocation map kept from the port events alone
  logic [Descs-1:0] held;
  logic             offered_valid;
  logic [ IdxW-1:0] offered_idx;
  logic             taking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_valid <= 1'b0;
    end else begin
      offered_valid <= alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    offered_idx <= alloc_idx;
  end

  // A taken descriptor counts as held from the cycle of alloc_taken
  assign taking = alloc_taken && offered_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (alloc_taken) begin
        held[offered_idx] <= 1'b1;
      end
      if (free_en) begin
        held[free_idx] <= 1'b0;
      end
    end
  end

  a_alloc_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_taken |-> offered_valid && !held[offered_idx])
  else $error("allocation of a descriptor already in use");

  a_offer_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      offered_valid && !alloc_taken |-> alloc_valid && alloc_idx == offered_idx)
  else $error("offered descriptor changed before it was taken");

  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_en |-> held[free_idx] && !(taking && offered_idx == free_idx))
  else $error("free of a descriptor not in use");

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_wr_en |-> held[desc_wr_idx] || (taking && offered_idx == desc_wr_idx))
  else $error("descriptor write to a free index");

  a_link_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_wr_en |-> held[link_wr_idx] && (held[link_wr_next] || (taking && offered_idx == link_wr_next)))
  else $error("next-descriptor write touches a free index");

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> held[read_idx])
  else $error("read of a free descriptor");

  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count) + $countones(
      held
  ) + int'(alloc_taken) == int'(Descs))
  else $error("free plus used descriptors differ from %0d", Descs);

  a_ready_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_in_flight |-> !ready_full || alloc_taken)
  else $error("ready FIFO overflow");

  a_list_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_en |-> list_count != CountW'(Descs) || list_rd_en)
  else $error("free-list FIFO overflow");
`endif

endmodule
