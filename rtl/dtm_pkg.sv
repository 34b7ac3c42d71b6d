// =============================================================================
// dtm_pkg.sv : configuration struct, constants and fixed types
// =============================================================================

package dtm_pkg;

  // ---------------------------------------------------------------------------
  // Build configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned ports;
    int unsigned banks;
    int unsigned bank_rows;
    int unsigned mc_groups;
    int unsigned slice_lanes;
    int unsigned lane_descs;
  } cfg_t;

  localparam cfg_t FULL_CFG = '{
      ports: 16,
      banks: 16,
      bank_rows: 2048,
      mc_groups: 4096,
      slice_lanes: 8,
      lane_descs: 2048
  };

  localparam cfg_t REDUCED_CFG = '{
      ports: 4,
      banks: 4,
      bank_rows: 256,
      mc_groups: 256,
      slice_lanes: 8,
      lane_descs: 64
  };

  // ---------------------------------------------------------------------------
  // Fixed sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned BEAT_BYTES = 32;
  localparam int unsigned BEAT_W = 8 * BEAT_BYTES;
  localparam int unsigned KEEP_W = BEAT_BYTES;
  localparam int unsigned CELL_BEATS = 4;
  localparam int unsigned CELL_BYTES = BEAT_BYTES * CELL_BEATS;
  localparam int unsigned CELL_W = 8 * CELL_BYTES;
  localparam int unsigned ECC_WORDS = CELL_W / 64;
  localparam int unsigned ECC_WORD_W = 72;
  localparam int unsigned ECC_CHECK_W = 8;
  localparam int unsigned CLASSES = 8;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned PGS = 8;
  localparam int unsigned PG_W = 3;
  localparam int unsigned MAX_FRAME = 9216;
  localparam int unsigned MAX_CELLS = MAX_FRAME / CELL_BYTES;
  localparam int unsigned LEN_W = 14;
  localparam int unsigned CELLS_W = 7;
  localparam int unsigned DEST_W = 16;
  localparam int unsigned GROUP_IDX_W = 12;
  localparam int unsigned SPEED_W = 2;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned EGR_FIFO_CELLS = 8;
  localparam int unsigned TAG_W = 5;
  localparam int unsigned HELD_W = 2;
  localparam int unsigned RD_DATA_LAT = 4;
  localparam int unsigned PTR_RET_LAT = 2;
  localparam int unsigned ADM_LAT_MAX = 8;
  // First beat to the first grant of a packet of 2 cells or more, fewest cycles
  localparam int unsigned AGE_LEAD = 11;
  localparam int unsigned MC_START_CELLS = 4;
  localparam int unsigned PROGRESS_AGE_W = 9;
  localparam int unsigned RATE_W = 32;
  localparam int unsigned RATE_FRAC_W = 20;
  localparam int unsigned BURST_W = 16;
  localparam int unsigned WRED_W = 16;
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;

  // Port speeds, register encoding
  typedef enum logic [SPEED_W-1:0] {
    SPEED_100G = 2'd0,
    SPEED_50G  = 2'd1,
    SPEED_25G  = 2'd2,
    SPEED_10G  = 2'd3
  } speed_e;

  // Admission drop reasons
  typedef enum logic [3:0] {
    DROP_NONE     = 4'd0,
    DROP_EMPTY    = 4'd1,
    DROP_SHARED   = 4'd2,
    DROP_QUEUE    = 4'd3,
    DROP_DESC     = 4'd4,
    DROP_LOSSLESS = 4'd5,
    DROP_LENGTH   = 4'd6,
    DROP_WRED     = 4'd7
  } drop_e;

  // ---------------------------------------------------------------------------
  // Ingress sideband (tuser), valid on the first beat except err
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic               mcast;
    logic [DEST_W-1:0]  dest;
    logic [PG_W-1:0]    pg;
    logic [CLASS_W-1:0] tc;
    logic [LEN_W-1:0]   len;
  } sideband_t;

  typedef struct packed {
    logic      err;
    sideband_t sb;
  } in_user_t;

  localparam int unsigned IN_USER_W = $bits(in_user_t);

  typedef struct packed {
    logic ecn;
    logic err;
  } out_user_t;

  localparam int unsigned OUT_USER_W = $bits(out_user_t);

  // Cell payload and tag as written by an ingress
  typedef struct packed {
    logic last;
    logic err;
  } cell_tag_t;

  typedef struct packed {
    cell_tag_t         tag;
    logic [CELL_W-1:0] data;
  } cell_t;

  // ---------------------------------------------------------------------------
  // Derived widths
  // ---------------------------------------------------------------------------

  function automatic int unsigned clog2_min1(int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

  function automatic int unsigned port_w(cfg_t cfg);
    return clog2_min1(cfg.ports);
  endfunction

  function automatic int unsigned bank_w(cfg_t cfg);
    return clog2_min1(cfg.banks);
  endfunction

  function automatic int unsigned row_w(cfg_t cfg);
    return clog2_min1(cfg.bank_rows);
  endfunction

  function automatic int unsigned slices(cfg_t cfg);
    return cfg.ports / 2;
  endfunction

  function automatic int unsigned slice_w(cfg_t cfg);
    return clog2_min1(cfg.ports / 2);
  endfunction

  function automatic int unsigned lane_w(cfg_t cfg);
    return clog2_min1(cfg.slice_lanes);
  endfunction

  function automatic int unsigned desc_idx_w(cfg_t cfg);
    return clog2_min1(cfg.lane_descs);
  endfunction

  function automatic int unsigned queues(cfg_t cfg);
    return cfg.ports * CLASSES;
  endfunction

  function automatic int unsigned queue_w(cfg_t cfg);
    return clog2_min1(cfg.ports * CLASSES);
  endfunction

  function automatic int unsigned group_w(cfg_t cfg);
    return clog2_min1(cfg.mc_groups);
  endfunction

  function automatic int unsigned total_cells(cfg_t cfg);
    return cfg.banks * cfg.bank_rows;
  endfunction

  function automatic int unsigned cell_count_w(cfg_t cfg);
    return $clog2(cfg.banks * cfg.bank_rows + 1);
  endfunction

  // Shared-pool guard: one maximum frame per port
  function automatic int unsigned guard_cells(cfg_t cfg);
    return cfg.ports * MAX_CELLS;
  endfunction

  function automatic int unsigned slice_descs(cfg_t cfg);
    return cfg.slice_lanes * cfg.lane_descs;
  endfunction

  // Free walker chains of each job source. A port can have 7 chain jobs of
  // frames of at most MAX_CELLS cells in flight at one beat per cycle.
  localparam int unsigned WALK_PORT_CHAINS = 7;
  localparam int unsigned WALK_BANK_CHAINS = 2;

  // Release chains shared by the banks, one per bank
  function automatic int unsigned walk_pool_chains(cfg_t cfg);
    return cfg.banks;
  endfunction

  function automatic int unsigned walk_chains(cfg_t cfg);
    return cfg.ports * WALK_PORT_CHAINS + cfg.banks * WALK_BANK_CHAINS + walk_pool_chains(cfg);
  endfunction

  // Owners of the chains: the ports, then the banks, then the pool
  function automatic int unsigned walk_owners(cfg_t cfg);
    return cfg.ports + cfg.banks + 1;
  endfunction

  // First chain of owner s
  function automatic int unsigned walk_source_base(cfg_t cfg, int unsigned source);
    return (source < cfg.ports) ? source * WALK_PORT_CHAINS
                                : cfg.ports * WALK_PORT_CHAINS + (source - cfg.ports) * WALK_BANK_CHAINS;
  endfunction

  function automatic int unsigned walk_source_chains(cfg_t cfg, int unsigned source);
    return (source < cfg.ports)             ? WALK_PORT_CHAINS
         : (source < cfg.ports + cfg.banks) ? WALK_BANK_CHAINS
                                            : walk_pool_chains(cfg);
  endfunction

  // Hsiao (72,64) parity-check column of a data bit
  function automatic logic [ECC_CHECK_W-1:0] secded_column(int unsigned index);
    logic        [ECC_CHECK_W-1:0] vector;
    int unsigned                   found;
    vector = '0;
    found  = 0;
    if (index >= 56) begin
      vector = 8'h1F;
      for (int unsigned shift = 0; shift < index - 56; shift++) begin
        vector = {vector[ECC_CHECK_W-2:0], vector[ECC_CHECK_W-1]};
      end
    end else begin
      for (int unsigned value = 0; value < 256; value++) begin
        if ($countones(value[ECC_CHECK_W-1:0]) == 3) begin
          if (found == index) begin
            vector = value[ECC_CHECK_W-1:0];
          end
          found++;
        end
      end
    end
    return vector;
  endfunction

  // Cells occupied by a frame of len bytes
  function automatic logic [CELLS_W-1:0] len_to_cells(logic [LEN_W-1:0] len);
    logic [LEN_W:0] rounded;
    rounded = {1'b0, len} + (LEN_W + 1)'(CELL_BYTES - 1);
    return CELLS_W'(rounded >> $clog2(CELL_BYTES));
  endfunction

endpackage
