// =============================================================================
// dtm_pnr_qm_slice_lanes.sv : descriptor pools of two slice lanes
// =============================================================================

module dtm_pnr_qm_slice_lanes
  import dtm_pnr_pkg::*;
#(
    localparam int unsigned PoolLanes = 2,
    localparam int unsigned IdxW      = dtm_pkg::desc_idx_w(CFG),
    localparam int unsigned CountW    = $clog2(CFG.lane_descs + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    output logic  [PoolLanes-1:0]            alloc_valid,
    output logic  [PoolLanes-1:0][IdxW-1:0]  alloc_idx,
    input  logic  [PoolLanes-1:0]            alloc_taken,
    input  logic  [PoolLanes-1:0]            desc_wr_en,
    input  logic  [PoolLanes-1:0][IdxW-1:0]  desc_wr_idx,
    input  desc_t [PoolLanes-1:0]            desc_wr_data,
    input  logic  [PoolLanes-1:0]            link_wr_en,
    input  logic  [PoolLanes-1:0][IdxW-1:0]  link_wr_idx,
    input  logic  [PoolLanes-1:0][IdxW-1:0]  link_wr_next,
    input  logic  [PoolLanes-1:0]            read_en,
    input  logic  [PoolLanes-1:0][IdxW-1:0]  read_idx,
    output desc_t [PoolLanes-1:0]            read_desc,
    output logic  [PoolLanes-1:0][IdxW-1:0]  read_next,
    input  logic  [PoolLanes-1:0]            free_en,
    input  logic  [PoolLanes-1:0][IdxW-1:0]  free_idx
);

  // ---------------------------------------------------------------------------
  // Pools
  // ---------------------------------------------------------------------------
  // The slice takes this partition four times, for lanes 0 and 1 up to lanes
  // 6 and 7. The pools carry no lane number, so every copy is the same layout.

  for (genvar lane = 0; lane < PoolLanes; lane++) begin : g_lane
    // Read only by the slice's assertions
    /* verilator lint_off UNUSEDSIGNAL */
    logic [CountW-1:0] free_count;
    /* verilator lint_on UNUSEDSIGNAL */

    dtm_desc_pool #(
        .CFG   (CFG),
        .desc_t(desc_t)
    ) u_pool (
        .clk         (clk),
        .rst_n       (rst_n),
        .alloc_valid (alloc_valid[lane]),
        .alloc_idx   (alloc_idx[lane]),
        .alloc_taken (alloc_taken[lane]),
        .desc_wr_en  (desc_wr_en[lane]),
        .desc_wr_idx (desc_wr_idx[lane]),
        .desc_wr_data(desc_wr_data[lane]),
        .link_wr_en  (link_wr_en[lane]),
        .link_wr_idx (link_wr_idx[lane]),
        .link_wr_next(link_wr_next[lane]),
        .read_en     (read_en[lane]),
        .read_idx    (read_idx[lane]),
        .read_desc   (read_desc[lane]),
        .read_next   (read_next[lane]),
        .free_en     (free_en[lane]),
        .free_idx    (free_idx[lane]),
        .free_count  (free_count)
    );
  end

endmodule
