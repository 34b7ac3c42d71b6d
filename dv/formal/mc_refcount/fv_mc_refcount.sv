// =============================================================================
// fv_mc_refcount.sv : formal wrapper of the multicast reference counts
// =============================================================================

module fv_mc_refcount (
    input logic         clk,
    input logic [511:0] free_bits
);

  localparam dtm_pkg::cfg_t CFG = '{
      ports: 3,
      banks: 1,
      bank_rows: 2,
      mc_groups: 4,
      slice_lanes: 2,
      lane_descs: 4
  };
  import dtm_pkg::*;
  `include "dtm_types.svh"

  // The unit reads only the packet ID of a job, so the jobs carry nothing else
  typedef struct packed {cell_id_t head;} job_t;

  localparam int unsigned CountW = PortW + 1;
  localparam int unsigned Packets = Banks * Rows;

  // ===========================================================================
  // Reset and unit
  // ===========================================================================

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  bank_wr_t [Banks-1:0] any_bank_wr;
  logic     [Ports-1:0] any_done_valid;
  job_t     [Ports-1:0] any_done;
  logic     [Banks-1:0] any_rel_ready;

  localparam int unsigned FreeUsed = $bits(
      any_bank_wr
  ) + $bits(
      any_done_valid
  ) + $bits(
      any_done
  ) + $bits(
      any_rel_ready
  );

  if (FreeUsed > $bits(free_bits)) begin : g_free_check
    $error("free input vector too narrow");
  end

  assign {any_bank_wr, any_done_valid, any_done, any_rel_ready} = free_bits[FreeUsed-1:0];

  bank_wr_t bank_wr      [Banks];
  logic     mc_done_valid[Ports];
  job_t     mc_done      [Ports];
  logic     mc_done_ready[Ports];
  logic     rel_valid    [Banks];
  job_t     rel_job      [Banks];
  logic     rel_ready    [Banks];

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_wr[b]   = any_bank_wr[b];
      rel_ready[b] = any_rel_ready[b];
    end
    for (int p = 0; p < Ports; p++) begin
      mc_done_valid[p] = any_done_valid[p];
      mc_done[p]       = any_done[p];
    end
  end

  dtm_mc_refcount #(
      .CFG       (CFG),
      .bank_wr_t (bank_wr_t),
      .walk_job_t(job_t)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .bank_wr      (bank_wr),
      .mc_done_valid(mc_done_valid),
      .mc_done      (mc_done),
      .mc_done_ready(mc_done_ready),
      .rel_valid    (rel_valid),
      .rel_job      (rel_job),
      .rel_ready    (rel_ready)
  );

  // ===========================================================================
  // Packet records
  // ===========================================================================
  // A packet is live from its set until its release job is taken. Its
  // completions are counted as they are offered, so the environment never
  // offers more than the copies of the set.

  logic              live    [Banks] [Rows];
  logic [CountW-1:0] copies  [Banks] [Rows];
  logic [CountW-1:0] accepted[Banks] [Rows];
  logic [CountW-1:0] offered [Banks] [Rows];
  logic [CountW-1:0] taken   [Banks] [Rows];
  logic              reused  [Banks] [Rows];
  logic              set     [Banks];
  logic              released[Banks] [Rows];

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      set[b] = bank_wr[b].valid && bank_wr[b].first && bank_wr[b].mcast;
      for (int r = 0; r < Rows; r++) begin
        offered[b][r]  = '0;
        taken[b][r]    = '0;
        released[b][r] = rel_valid[b] && rel_ready[b] && rel_job[b].head.row == RowW'(r);
      end
    end
    for (int p = 0; p < Ports; p++) begin
      // Widths allow a bank that the build lacks, whose completions stay queued
      if (mc_done_valid[p] && 32'(mc_done[p].head.bank) < Banks) begin
        offered[mc_done[p].head.bank][mc_done[p].head.row] += 1'b1;
        if (mc_done_ready[p]) begin
          taken[mc_done[p].head.bank][mc_done[p].head.row] += 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      for (int r = 0; r < Rows; r++) begin
        if (!rst_n) begin
          live[b][r]     <= 1'b0;
          accepted[b][r] <= '0;
          reused[b][r]   <= 1'b0;
        end else if (set[b] && bank_wr[b].row == RowW'(r)) begin
          live[b][r]     <= 1'b1;
          copies[b][r]   <= CountW'(bank_wr[b].copies);
          accepted[b][r] <= '0;
        end else begin
          if (released[b][r]) begin
            live[b][r]   <= 1'b0;
            reused[b][r] <= 1'b1;
          end
          accepted[b][r] <= accepted[b][r] + taken[b][r];
        end
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic done_waited[Ports];
  job_t done_held  [Ports];

  always_ff @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      done_waited[p] <= rst_n && mc_done_valid[p] && !mc_done_ready[p];
      done_held[p]   <= mc_done[p];
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int b = 0; b < Banks; b++) begin
        if (set[b]) begin
          assume (!live[b][bank_wr[b].row]);
          assume (bank_wr[b].copies >= 2 && bank_wr[b].copies <= Ports);
        end
        for (int r = 0; r < Rows; r++) begin
          assume (!offered[b][r] || live[b][r]);
          assume ({1'b0, accepted[b][r]} + offered[b][r] <= {1'b0, copies[b][r]});
        end
      end
      for (int p = 0; p < Ports; p++) begin
        if (done_waited[p]) begin
          assume (mc_done_valid[p] && mc_done[p] == done_held[p]);
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // A release names a live packet of its bank whose copies have all been
  // taken, so each set is released once and only after its last copy.

  always_comb begin
    if (rst_n) begin
      for (int b = 0; b < Banks; b++) begin
        if (rel_valid[b]) begin
          assert (rel_job[b].head.bank == BankW'(b));
          assert (live[b][rel_job[b].head.row]);
          assert (accepted[b][rel_job[b].head.row] == copies[b][rel_job[b].head.row]);
        end
        // A packet of every copy count released, and a released row set again
        for (int r = 0; r < Rows; r++) begin
          cover (released[b][r] && copies[b][r] == CountW'(Ports));
          cover (set[b] && bank_wr[b].row == RowW'(r) && reused[b][r]);
        end
      end
    end
  end

  // ===========================================================================
  // Helper invariants
  // ===========================================================================
  // Each live count equals the copies not yet taken plus the decrements still
  // queued for it in the inputs, the read stage and the modify stage.

  localparam int unsigned InDepth = 2;
  localparam int unsigned RelDepth = 4;
  localparam int unsigned SumW = CountW + 3;

  logic              in_slot_valid [   Ports] [InDepth];
  job_t              in_slot       [   Ports] [InDepth];
  logic              rel_slot_valid[RelDepth];
  job_t              rel_slot      [RelDepth];
  logic [  SumW-1:0] pending       [    Rows];
  logic [CountW-1:0] stored        [    Rows];

  for (genvar p = 0; p < Ports; p++) begin : g_in_slots
    for (genvar i = 0; i < InDepth; i++) begin : g_slot
      assign in_slot_valid[p][i] = 2'(1'(i - dut.g_in[p].u_in.rd_ptr)) < dut.g_in[p].u_in.count;
      assign in_slot[p][i] = dut.g_in[p].u_in.store[i];
    end

    always_comb begin
      if (rst_n) begin
        assert (dut.g_in[p].u_in.count <= 2'(InDepth));
        assert (dut.g_in[p].u_in.wr_ptr == 1'(dut.g_in[p].u_in.rd_ptr + dut.g_in[p].u_in.count));
      end
    end
  end

  for (genvar i = 0; i < RelDepth; i++) begin : g_rel_slots
    assign rel_slot_valid[i] = 2'(i - dut.g_bank[0].u_release.rd_ptr) <
                               dut.g_bank[0].u_release.count;
    assign rel_slot[i] = dut.g_bank[0].u_release.store[i];
  end

  for (genvar r = 0; r < Rows; r++) begin : g_stored
    assign stored[r] = dut.g_bank[0].u_counts.mem[r];
  end

  always_comb begin
    for (int r = 0; r < Rows; r++) begin
      pending[r] = '0;
      for (int p = 0; p < Ports; p++) begin
        for (int i = 0; i < InDepth; i++) begin
          if (in_slot_valid[p][i] && in_slot[p][i].head == cell_id_t'({BankW'(0), RowW'(r)})) begin
            pending[r] = pending[r] + 1'b1;
          end
        end
      end
      if (dut.g_bank[0].read_valid && dut.g_bank[0].read_row == RowW'(r)) begin
        pending[r] = pending[r] + SumW'(dut.g_bank[0].read_amount);
      end
      if (dut.g_bank[0].mod_valid && dut.g_bank[0].mod_row == RowW'(r)) begin
        pending[r] = pending[r] + SumW'(dut.g_bank[0].mod_amount);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // FIFO pointers
      assert (dut.g_bank[0].u_release.wr_ptr ==
              2'(dut.g_bank[0].u_release.rd_ptr + dut.g_bank[0].u_release.count));

      // Queued completions name live packets
      for (int p = 0; p < Ports; p++) begin
        for (int i = 0; i < InDepth; i++) begin
          if (in_slot_valid[p][i] && in_slot[p][i].head.bank == BankW'(0)) begin
            assert (live[0][in_slot[p][i].head.row]);
          end
        end
      end

      // Read and modify stages
      if (dut.g_bank[0].read_valid) begin
        assert (live[0][dut.g_bank[0].read_row]);
        assert (dut.g_bank[0].read_amount != '0);
        assert (dut.g_bank[0].read_job.head == cell_id_t'({BankW'(0), dut.g_bank[0].read_row}));
      end
      if (dut.g_bank[0].mod_valid) begin
        assert (live[0][dut.g_bank[0].mod_row]);
        assert (dut.g_bank[0].mod_amount != '0);
        assert (dut.g_bank[0].mod_job.head == cell_id_t'({BankW'(0), dut.g_bank[0].mod_row}));
        assert (dut.g_bank[0].mod_old == stored[dut.g_bank[0].mod_row]);
      end

      // Counts of live packets
      for (int r = 0; r < Rows; r++) begin
        if (live[0][r]) begin
          assert (SumW'(accepted[0][r]) + SumW'(stored[r]) == SumW'(copies[0][r]) + pending[r]);
        end
      end

      // Release jobs name distinct live packets with no copies left
      for (int i = 0; i < RelDepth; i++) begin
        if (rel_slot_valid[i]) begin
          assert (rel_slot[i].head.bank == BankW'(0));
          assert (live[0][rel_slot[i].head.row]);
          assert (stored[rel_slot[i].head.row] == '0);
          for (int j = i + 1; j < RelDepth; j++) begin
            if (rel_slot_valid[j]) begin
              assert (rel_slot[i].head.row != rel_slot[j].head.row);
            end
          end
        end
      end
    end
  end

endmodule
