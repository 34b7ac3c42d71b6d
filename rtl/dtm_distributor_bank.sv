// =============================================================================
// dtm_distributor_bank.sv : free-row list and prefetch of one bank
// =============================================================================

module dtm_distributor_bank #(
    parameter  int unsigned Rows          = 2048,
    parameter  int unsigned PrefetchDepth = 4,
    localparam int unsigned RowW          = (Rows <= 2) ? 1 : $clog2(Rows),
    localparam int unsigned OccW          = $clog2(Rows + 1)
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            pop,
    input  logic            committed,
    input  logic            free_valid,
    input  logic [RowW-1:0] free_row,
    input  logic            walk_free_valid,
    input  logic [RowW-1:0] walk_free_row,
    output logic            avail,
    output logic            avail_two,
    output logic [RowW-1:0] head_row,
    output logic [OccW-1:0] occupancy
);

  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);

  // ===========================================================================
  // Sources of free rows
  // ===========================================================================

  logic [          OccW-1:0] fresh_row;
  logic                      fresh_left;
  logic [          RowW-1:0] list_wr_ptr;
  logic [          RowW-1:0] list_rd_ptr;
  logic [          OccW-1:0] list_count;
  logic                      list_read_q;
  logic [          RowW-1:0] list_rd_data;
  logic [          RowW-1:0] walk_list_wr_ptr;
  logic [          RowW-1:0] walk_list_rd_ptr;
  logic [          OccW-1:0] walk_list_count;
  logic                      walk_list_read_q;
  logic [          RowW-1:0] walk_list_rd_data;
  logic                      walk_list_first;

  logic                      prefetch_push;
  logic [          RowW-1:0] prefetch_push_row;
  logic                      prefetch_empty;
  logic                      prefetch_full;
  logic [PrefetchCountW-1:0] prefetch_count;

  logic                      take_fresh;
  logic                      bypass_open;
  logic                      bypass_free;
  logic                      bypass_walk;
  logic                      list_write;
  logic                      walk_list_write;
  logic                      list_room;
  logic                      list_read;
  logic                      walk_list_read;

  assign fresh_left = (fresh_row != OccW'(Rows));

  // Fresh rows go first. Once they are used up the two list RAMs refill the
  // prefetch, and a freed row skips the RAMs when both are empty and idle.
  // Only one free can skip in a cycle, the read free ahead of the walker free.
  assign take_fresh = fresh_left && !prefetch_full;
  assign bypass_open = !fresh_left && !list_read_q && !walk_list_read_q && (list_count == '0) &&
                       (walk_list_count == '0) && !prefetch_full;
  assign bypass_free = free_valid && bypass_open;
  assign bypass_walk = walk_free_valid && bypass_open && !free_valid;
  assign list_write = free_valid && !bypass_free;
  assign walk_list_write = walk_free_valid && !bypass_walk;

  // One list read per cycle, issued only if its row has room when it lands,
  // even with no pop. The lists take turns while both hold rows.
  assign list_room = !fresh_left &&
                     ({1'b0, prefetch_count} +
                      (PrefetchCountW + 1)'(list_read_q || walk_list_read_q) <
                      (PrefetchCountW + 1)'(PrefetchDepth));
  assign list_read = list_room && (list_count != '0) &&
                     (!walk_list_first || (walk_list_count == '0));
  assign walk_list_read = list_room && (walk_list_count != '0) &&
                          (walk_list_first || (list_count == '0));

  assign prefetch_push = list_read_q || walk_list_read_q || take_fresh || bypass_free ||
                         bypass_walk;
  assign prefetch_push_row = list_read_q      ? list_rd_data :
                             walk_list_read_q ? walk_list_rd_data :
                             take_fresh       ? fresh_row[RowW-1:0] :
                             bypass_free      ? free_row : walk_free_row;

  function automatic logic [RowW-1:0] ptr_inc(logic [RowW-1:0] ptr);
    return (ptr == RowW'(Rows - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_row   <= '0;
      list_wr_ptr <= '0;
      list_rd_ptr <= '0;
      list_count  <= '0;
      list_read_q <= 1'b0;
    end else begin
      if (take_fresh) begin
        fresh_row <= fresh_row + 1'b1;
      end
      if (list_write) begin
        list_wr_ptr <= ptr_inc(list_wr_ptr);
      end
      if (list_read) begin
        list_rd_ptr <= ptr_inc(list_rd_ptr);
      end
      list_count  <= list_count + OccW'(list_write) - OccW'(list_read);
      list_read_q <= list_read;
    end
  end

  // Walker free list and turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_list_wr_ptr <= '0;
      walk_list_rd_ptr <= '0;
      walk_list_count  <= '0;
      walk_list_read_q <= 1'b0;
      walk_list_first  <= 1'b0;
    end else begin
      if (walk_list_write) begin
        walk_list_wr_ptr <= ptr_inc(walk_list_wr_ptr);
      end
      if (walk_list_read) begin
        walk_list_rd_ptr <= ptr_inc(walk_list_rd_ptr);
      end
      if (list_read || walk_list_read) begin
        walk_list_first <= list_read;
      end
      walk_list_count  <= walk_list_count + OccW'(walk_list_write) - OccW'(walk_list_read);
      walk_list_read_q <= walk_list_read;
    end
  end

  // ===========================================================================
  // Free-row list RAMs
  // ===========================================================================
  // Either list may hold every row of the bank, so both are Rows deep.

  dtm_ram_1r1w #(
      .DEPTH(Rows),
      .WIDTH(RowW)
  ) u_list (
      .clk    (clk),
      .wr_en  (list_write),
      .wr_addr(list_wr_ptr),
      .wr_data(free_row),
      .rd_en  (list_read),
      .rd_addr(list_rd_ptr),
      .rd_data(list_rd_data)
  );

  dtm_ram_1r1w #(
      .DEPTH(Rows),
      .WIDTH(RowW)
  ) u_walk_list (
      .clk    (clk),
      .wr_en  (walk_list_write),
      .wr_addr(walk_list_wr_ptr),
      .wr_data(walk_free_row),
      .rd_en  (walk_list_read),
      .rd_addr(walk_list_rd_ptr),
      .rd_data(walk_list_rd_data)
  );

  // ===========================================================================
  // Prefetched rows
  // ===========================================================================

  dtm_fifo #(
      .T    (logic [RowW-1:0]),
      .DEPTH(PrefetchDepth)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (prefetch_push),
      .push_data(prefetch_push_row),
      .pop      (pop),
      .head     (head_row),
      .empty    (prefetch_empty),
      .full     (prefetch_full),
      .count    (prefetch_count)
  );

  assign avail     = !prefetch_empty;
  assign avail_two = (prefetch_count > PrefetchCountW'(1));

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + OccW'(committed) - OccW'(free_valid) - OccW'(walk_free_valid);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Every free row is fresh, listed, in flight or prefetched, and a row
  // popped last cycle is counted by occupancy one cycle later.
  logic [OccW+2:0] free_rows;

  assign free_rows = (OccW + 3)'(OccW'(Rows) - fresh_row) + (OccW + 3)'(list_count) +
                     (OccW + 3)'(list_read_q) + (OccW + 3)'(walk_list_count) +
                     (OccW + 3)'(walk_list_read_q) + (OccW + 3)'(prefetch_count);

  a_row_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_rows + (OccW + 3)'(committed) + (OccW + 3)'(occupancy) == (OccW + 3)'(Rows))
  else $error("bank rows not conserved");
  a_pop_avail :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> avail)
  else $error("grant from a bank with no prefetched row");
  a_free_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      (OccW + 1)'(free_valid) + (OccW + 1)'(walk_free_valid) <= (OccW + 1)'(occupancy))
  else $error("free into a bank with no allocated row");
  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (OccW + 1)'(list_count) + (OccW + 1)'(walk_list_count) <= (OccW + 1)'(Rows))
  else $error("free-row list overflow");
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_push |-> !prefetch_full)
  else $error("push into a full prefetch");

  // Fewer than two prefetched rows
  // With more free rows than the prefetch holds, the lists are never empty
  // when the prefetch has room, so it gains a row in every cycle without a
  // write. It then stays below two rows only shortly after the bank was that
  // short, or while the bank is written in every cycle since then or since
  // reset. A bank with no prefetched row cannot be written, so such a cycle
  // keeps the run.
  logic       rows_short;
  logic [1:0] rows_short_q;
  logic       write_run;

  assign rows_short = (free_rows <= (OccW + 3)'(PrefetchDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_short_q <= '1;
      write_run    <= 1'b1;
    end else begin
      rows_short_q <= {rows_short_q[0], rows_short};
      write_run    <= rows_short || (write_run && (pop || !avail));
    end
  end

  a_two_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      !avail_two |-> rows_short || (rows_short_q != '0) || write_run)
  else $error("bank below two prefetched rows with free rows and a cycle without a write");

  // List and prefetch pointers against their counts
  localparam int unsigned PrefetchPtrW = (PrefetchDepth <= 2) ? 1 : $clog2(PrefetchDepth);

  a_list_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_wr_ptr == RowW'((int'(list_rd_ptr) + int'(list_count)) % Rows))
  else $error("free-row list pointers disagree with its count");
  a_walk_list_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_list_wr_ptr == RowW'((int'(walk_list_rd_ptr) + int'(walk_list_count)) % Rows))
  else $error("walker free-row list pointers disagree with its count");
  a_list_after_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_read_q || walk_list_read_q |-> !fresh_left)
  else $error("free-row list read while fresh rows are left");
  a_one_list_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(list_read_q && walk_list_read_q))
  else $error("both free-row lists read in one cycle");
  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(prefetch_count) + int'(list_read_q) + int'(walk_list_read_q) <= PrefetchDepth)
  else $error("list read in flight without room in the prefetch");
  a_prefetch_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_prefetch.wr_ptr ==
      PrefetchPtrW'((int'(u_prefetch.rd_ptr) + int'(prefetch_count)) % PrefetchDepth))
  else $error("prefetch pointers disagree with its count");

  // Free rows held in more than one place
  logic free_seen[Rows];
  logic free_repeated;

  always_comb begin
    automatic logic [PrefetchPtrW-1:0] prefetch_slot;
    automatic logic [        RowW-1:0] list_slot;
    free_repeated = 1'b0;
    for (int row = 0; row < Rows; row++) begin
      free_seen[row] = (int'(fresh_row) <= row);
    end
    if (list_read_q) begin
      free_repeated = free_repeated || free_seen[list_rd_data];
      free_seen[list_rd_data] = 1'b1;
    end
    if (walk_list_read_q) begin
      free_repeated = free_repeated || free_seen[walk_list_rd_data];
      free_seen[walk_list_rd_data] = 1'b1;
    end
    for (int index = 0; index < PrefetchDepth; index++) begin
      prefetch_slot = PrefetchPtrW'((int'(u_prefetch.rd_ptr) + index) % PrefetchDepth);
      if (index < int'(prefetch_count)) begin
        free_repeated = free_repeated || free_seen[u_prefetch.store[prefetch_slot]];
        free_seen[u_prefetch.store[prefetch_slot]] = 1'b1;
      end
    end
    for (int index = 0; index < Rows; index++) begin
      list_slot = RowW'((int'(list_rd_ptr) + index) % Rows);
      if (index < int'(list_count)) begin
        free_repeated = free_repeated || free_seen[u_list.mem[list_slot]];
        free_seen[u_list.mem[list_slot]] = 1'b1;
      end
    end
    for (int index = 0; index < Rows; index++) begin
      list_slot = RowW'((int'(walk_list_rd_ptr) + index) % Rows);
      if (index < int'(walk_list_count)) begin
        free_repeated = free_repeated || free_seen[u_walk_list.mem[list_slot]];
        free_seen[u_walk_list.mem[list_slot]] = 1'b1;
      end
    end
  end

  a_free_rows_once :
  assert property (@(posedge clk) disable iff (!rst_n) !free_repeated)
  else $error("free row held in two places");
`endif

`ifndef SYNTHESIS
  // Last free row handed out while a row comes back in the same cycle
  c_last_row_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
      pop && free_valid && free_rows == (OccW + 3)'(1));

  // Read free and walker free in one cycle
  c_two_frees :
  cover property (@(posedge clk) disable iff (!rst_n) free_valid && walk_free_valid);
`endif

endmodule
