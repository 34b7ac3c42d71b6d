// =============================================================================
// dtm_types.svh : types passed between units, sized from CFG
// =============================================================================
// Included inside a module body after CFG is declared and dtm_pkg is
// imported. The top level declares these once and hands them to every unit as
// type parameters.

// -----------------------------------------------------------------------------
// Derived sizes
// -----------------------------------------------------------------------------

localparam int unsigned Ports      = CFG.ports;
localparam int unsigned Banks      = CFG.banks;
localparam int unsigned Rows       = CFG.bank_rows;
localparam int unsigned Slices     = dtm_pkg::slices(CFG);
localparam int unsigned Lanes      = CFG.slice_lanes;
localparam int unsigned Queues     = dtm_pkg::queues(CFG);
localparam int unsigned PortW      = dtm_pkg::port_w(CFG);
localparam int unsigned BankW      = dtm_pkg::bank_w(CFG);
localparam int unsigned RowW       = dtm_pkg::row_w(CFG);
localparam int unsigned SliceW     = dtm_pkg::slice_w(CFG);
localparam int unsigned QueueW     = dtm_pkg::queue_w(CFG);
localparam int unsigned GroupW     = dtm_pkg::group_w(CFG);
localparam int unsigned CellCountW = dtm_pkg::cell_count_w(CFG);
localparam int unsigned HeldLevels = 2 ** dtm_pkg::HELD_W;

// -----------------------------------------------------------------------------
// Common fields
// -----------------------------------------------------------------------------

typedef logic [Ports-1:0] port_mask_t;

typedef struct packed {
  logic [BankW-1:0] bank;
  logic [RowW-1:0]  row;
} cell_id_t;

// -----------------------------------------------------------------------------
// Header path: ingress -> replicator -> admission -> ingress
// -----------------------------------------------------------------------------

typedef struct packed {
  dtm_pkg::sideband_t sb;
} hdr_req_t;

typedef struct packed {
  logic [PortW-1:0]            src;
  port_mask_t                  targets;
  logic [dtm_pkg::CLASS_W-1:0] tc;
  logic [dtm_pkg::PG_W-1:0]    pg;
  logic [dtm_pkg::LEN_W-1:0]   len;
  logic [dtm_pkg::CELLS_W-1:0] cells;
  logic                        mcast;
  logic                        ct;
  logic                        bad_len;
} adm_req_t;

typedef struct packed {
  logic           accept;
  port_mask_t     targets;
  logic           ecn;
  logic           ct;
  dtm_pkg::drop_e reason;
} adm_rsp_t;

// Admitted frame charged by the decider to the admission counters
typedef struct packed {
  logic                        valid;
  logic                        to_min;
  logic                        to_headroom;
  logic [dtm_pkg::PG_W-1:0]    pg;
  logic [dtm_pkg::CLASS_W-1:0] tc;
  port_mask_t                  targets;
  logic [dtm_pkg::CELLS_W-1:0] cells;
} admit_t;

// -----------------------------------------------------------------------------
// Write path: ingress -> distributor -> buffer and link memory
// -----------------------------------------------------------------------------

// Copies is the number of admitted targets, carried on the first cell of a
// multicast packet to set its reference count.
typedef struct packed {
  logic             prev_valid;
  cell_id_t         prev;
  logic             first;
  logic             last;
  logic             mcast;
  logic             ct;
  logic [PortW:0]   copies;
} wr_req_t;

typedef struct packed {
  logic             valid;
  logic [PortW-1:0] port;
  logic [RowW-1:0]  row;
  logic             first;
  logic             last;
  logic             mcast;
  logic [PortW:0]   copies;
} bank_wr_t;

typedef struct packed {
  logic            valid;
  logic [RowW-1:0] row;
  cell_id_t        next;
} link_wr_t;

// -----------------------------------------------------------------------------
// Packet descriptor and enqueue stream
// -----------------------------------------------------------------------------

typedef struct packed {
  cell_id_t                    head;
  logic [dtm_pkg::LEN_W-1:0]   len;
  logic [dtm_pkg::CELLS_W-1:0] cells;
  logic [PortW-1:0]            src;
  logic [dtm_pkg::PG_W-1:0]    pg;
  logic [dtm_pkg::CLASS_W-1:0] tc;
  logic                        mcast;
  logic                        ct;
  logic                        ecn;
} desc_t;

typedef struct packed {
  desc_t      desc;
  port_mask_t targets;
} enq_req_t;

// -----------------------------------------------------------------------------
// Read path: egress -> read scheduler -> buffer, link memory, distributor
// -----------------------------------------------------------------------------

typedef struct packed {
  cell_id_t                    addr;
  logic [dtm_pkg::TAG_W-1:0]   tag;
  logic                        free;
  logic                        urgent;
  logic                        start;
  logic [dtm_pkg::HELD_W-1:0]  held;
  logic [Banks-1:0]            bank_onehot;
  logic [HeldLevels-1:0]       held_onehot;
  logic [PortW-1:0]            src;
  logic [dtm_pkg::PG_W-1:0]    pg;
  logic [dtm_pkg::CLASS_W-1:0] tc;
} rd_req_t;

typedef struct packed {
  logic                        valid;
  logic                        walker;
  logic [PortW-1:0]            port;
  logic [dtm_pkg::TAG_W-1:0]   tag;
  logic [RowW-1:0]             row;
  logic                        free;
  logic [PortW-1:0]            src;
  logic [dtm_pkg::PG_W-1:0]    pg;
  logic [dtm_pkg::CLASS_W-1:0] tc;
} bank_rd_t;

typedef struct packed {
  logic                      valid;
  logic [dtm_pkg::TAG_W-1:0] tag;
  cell_id_t                  next;
  logic                      last;
} ptr_ret_t;

// Cut-through progress of the packet an ingress is writing, named by its
// packet ID. A descriptor whose head differs describes a complete packet.
// The age counts the cycles since the grant of the packet's first cell.
typedef struct packed {
  logic                               valid;
  cell_id_t                           head;
  logic [dtm_pkg::CELLS_W-1:0]        committed;
  logic                               last_committed;
  logic [dtm_pkg::PROGRESS_AGE_W-1:0] age;
} progress_t;

typedef struct packed {
  logic                       valid;
  logic [dtm_pkg::TAG_W-1:0]  tag;
  dtm_pkg::cell_tag_t         cell_tag;
  logic                       dbe;
  logic [dtm_pkg::CELL_W-1:0] data;
} rd_data_t;

// -----------------------------------------------------------------------------
// Freeing and accounting
// -----------------------------------------------------------------------------

typedef struct packed {
  cell_id_t                    head;
  logic [dtm_pkg::CELLS_W-1:0] cells;
  logic [PortW-1:0]            src;
  logic [dtm_pkg::PG_W-1:0]    pg;
} walk_job_t;

typedef struct packed {
  logic                        valid;
  logic                        buf_cell;
  logic                        queue_cell;
  logic [PortW-1:0]            src;
  logic [dtm_pkg::PG_W-1:0]    pg;
  logic [PortW-1:0]            dst;
  logic [dtm_pkg::CLASS_W-1:0] tc;
} release_t;

typedef struct packed {
  logic                        valid;
  logic [PortW-1:0]            src;
  logic [dtm_pkg::PG_W-1:0]    pg;
  logic [dtm_pkg::CLASS_W-1:0] tc;
  port_mask_t                  targets;
  logic [dtm_pkg::CELLS_W-1:0] buf_cells;
  logic [dtm_pkg::CELLS_W-1:0] queue_cells;
  logic                        desc;
} charge_ret_t;

// -----------------------------------------------------------------------------
// ECC reports and statistics events
// -----------------------------------------------------------------------------

typedef struct packed {
  logic             valid;
  logic             dbe;
  logic [BankW-1:0] bank;
  logic [RowW-1:0]  row;
  logic [4:0]       word;
  logic [7:0]       syndrome;
} ecc_report_t;

typedef struct packed {
  logic                      pkt;
  logic                      err;
  logic                      drop;
  logic                      underrun;
  logic [dtm_pkg::LEN_W-1:0] bytes;
} port_event_t;

// One per decided frame. The reason is the first that failed in rule order
// over all refused targets, and the two masks mark the targets refused by a
// descriptor limit or by WRED after passing their queue threshold.
typedef struct packed {
  logic                        valid;
  logic                        frame_drop;
  port_mask_t                  refused;
  port_mask_t                  refused_desc;
  port_mask_t                  refused_wred;
  port_mask_t                  admitted;
  logic                        ecn;
  logic [dtm_pkg::CLASS_W-1:0] tc;
  logic [dtm_pkg::PG_W-1:0]    pg;
  dtm_pkg::drop_e              reason;
} adm_event_t;

// Admission usage per ingress port and group, for the watermarks
typedef struct packed {
  logic [CellCountW-1:0] used;
  logic [CellCountW-1:0] headroom;
} pg_usage_t;

// Multicast group table access from the control unit
typedef struct packed {
  logic              write;
  logic [GroupW-1:0] index;
  port_mask_t        bitmap;
} gt_req_t;

// -----------------------------------------------------------------------------
// Run-time configuration from the control unit
// -----------------------------------------------------------------------------

typedef struct packed {
  logic [Ports-1:0][dtm_pkg::SPEED_W-1:0]  port_speed;
  logic [Ports-1:0][Ports-1:0]             pair_ct;
  logic [Ports-1:0][dtm_pkg::CELLS_W-1:0]  ct_start;
  logic [dtm_pkg::CLASSES-1:0]             class_lossless;
  logic [dtm_pkg::CLASSES-1:0]             class_strict;
  logic [dtm_pkg::CLASSES-1:0]             class_ecn;
  logic [dtm_pkg::CLASSES-1:0][15:0]       class_quantum;
  logic [dtm_pkg::CLASSES-1:0][2:0]        queue_dt_shift;
  logic [dtm_pkg::CLASSES-1:0][dtm_pkg::WRED_W-1:0] wred_min;
  logic [dtm_pkg::CLASSES-1:0][dtm_pkg::WRED_W-1:0] wred_max;
  logic [dtm_pkg::CLASSES-1:0][dtm_pkg::WRED_W-1:0] wred_slope;
  logic [3:0]                              wred_weight;
  logic [dtm_pkg::PGS-1:0][15:0]           pg_min;
  logic [dtm_pkg::PGS-1:0][2:0]            pg_dt_shift;
  logic [dtm_pkg::PGS-1:0][15:0]           pg_xoff;
  logic [dtm_pkg::PGS-1:0][15:0]           pg_headroom;
  logic [15:0]                             xon_hyst;
  logic [CellCountW-1:0]                   shared_size;
  logic [15:0]                             slice_desc_limit;
  logic [15:0]                             port_desc_limit;
  logic [15:0]                             desc_reserve;
  logic [3:0]                              egr_low_mark;
  logic [3:0]                              egr_start;
  // Shapers, rates in bytes per cycle with RATE_FRAC_W fraction bits
  logic [Ports-1:0][dtm_pkg::CLASSES-1:0][dtm_pkg::RATE_W-1:0]  class_max_rate;
  logic [Ports-1:0][dtm_pkg::CLASSES-1:0][dtm_pkg::BURST_W-1:0] class_max_burst;
  logic [Ports-1:0][dtm_pkg::CLASSES-1:0][dtm_pkg::RATE_W-1:0]  class_min_rate;
  logic [Ports-1:0][dtm_pkg::CLASSES-1:0][dtm_pkg::BURST_W-1:0] class_min_burst;
  logic [Ports-1:0][dtm_pkg::RATE_W-1:0]   port_max_rate;
  logic [Ports-1:0][dtm_pkg::BURST_W-1:0]  port_max_burst;
  logic [Ports-1:0][dtm_pkg::RATE_W-1:0]   port_min_rate;
  logic [Ports-1:0][dtm_pkg::BURST_W-1:0]  port_min_burst;
} rt_cfg_t;
