// =============================================================================
// dtm_control.sv : AXI4-Lite registers, counters and interrupt
// =============================================================================

module dtm_control #(
    parameter  dtm_pkg::cfg_t CFG          = dtm_pkg::FULL_CFG,
    parameter  type           port_event_t = logic,
    parameter  type           drop_event_t = logic,
    parameter  type           ecc_report_t = logic,
    parameter  type           rt_cfg_t     = logic,
    localparam int unsigned   Ports        = CFG.ports,
    localparam int unsigned   Banks        = CFG.banks,
    localparam int unsigned   Queues       = dtm_pkg::queues(CFG),
    localparam int unsigned   CellCountW   = dtm_pkg::cell_count_w(CFG)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   s_axil_awvalid,
    output logic                                   s_axil_awready,
    input  logic        [dtm_pkg::AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic        [                     2:0] s_axil_awprot,
    input  logic                                   s_axil_wvalid,
    output logic                                   s_axil_wready,
    input  logic        [dtm_pkg::AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic        [                     3:0] s_axil_wstrb,
    output logic                                   s_axil_bvalid,
    input  logic                                   s_axil_bready,
    output logic        [                     1:0] s_axil_bresp,
    input  logic                                   s_axil_arvalid,
    output logic                                   s_axil_arready,
    input  logic        [dtm_pkg::AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic        [                     2:0] s_axil_arprot,
    output logic                                   s_axil_rvalid,
    input  logic                                   s_axil_rready,
    output logic        [dtm_pkg::AXIL_DATA_W-1:0] s_axil_rdata,
    output logic        [                     1:0] s_axil_rresp,
    output rt_cfg_t                                cfg,
    input  port_event_t                            rx_event      [ Ports],
    input  port_event_t                            tx_event      [ Ports],
    input  drop_event_t                            drop_event    [ Ports],
    input  ecc_report_t                            ecc_report    [ Banks],
    input  logic        [          CellCountW-1:0] queue_cells   [Queues],
    input  logic        [          CellCountW-1:0] free_cells,
    output logic                                   irq
);

  localparam int unsigned AddrW = dtm_pkg::AXIL_ADDR_W;
  localparam int unsigned DataW = dtm_pkg::AXIL_DATA_W;
  localparam int unsigned Classes = dtm_pkg::CLASSES;
  localparam int unsigned Pgs = dtm_pkg::PGS;
  localparam int unsigned QueueW = dtm_pkg::queue_w(CFG);
  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned PortCounters = 7;
  localparam int unsigned IndexW = 7;
  localparam int unsigned WordW = 4;
  localparam int unsigned SharedW = 17;
  localparam int unsigned IntBits = 4;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // ---------------------------------------------------------------------------
  // Register reset values
  // ---------------------------------------------------------------------------

  localparam logic [DataW-1:0] IdValue = 32'h4454_4D01;
  localparam logic [DataW-1:0] BuildValue = {16'(CFG.bank_rows), 8'(CFG.banks), 8'(CFG.ports)};
  localparam int unsigned TotalCells = dtm_pkg::total_cells(CFG);
  localparam int unsigned GuardCells = dtm_pkg::guard_cells(CFG);
  localparam int unsigned PgMinReset = 16;
  localparam int unsigned MinCells = Pgs * PgMinReset * Ports;
  localparam int unsigned SharedSizeReset = TotalCells - GuardCells - MinCells;
  localparam int unsigned SliceDescReset = CFG.slice_lanes * (CFG.lane_descs - 16);
  localparam int unsigned XonHystReset = 32;
  localparam int unsigned EgrCfgReset = 'h23;
  localparam int unsigned QuantumReset = 2048;
  localparam int unsigned QueueDtReset = 1;
  localparam int unsigned PgDtReset = 1;
  localparam int unsigned PgXoffReset = 1024;
  localparam int unsigned PgHeadroomReset = 420;
  localparam int unsigned PortCtStartReset = 2;

  // ---------------------------------------------------------------------------
  // Register file layout
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [SharedW-1:0]          shared_size;
    logic [15:0]                 slice_desc_limit;
    logic [15:0]                 xon_hyst;
    logic [7:0]                  egr_cfg;
    logic [Classes-1:0][2:0]     class_cfg;
    logic [Classes-1:0][15:0]    quantum;
    logic [Classes-1:0][2:0]     queue_dt;
    logic [Pgs-1:0][15:0]        pg_min;
    logic [Pgs-1:0][2:0]         pg_dt;
    logic [Pgs-1:0][15:0]        pg_xoff;
    logic [Pgs-1:0][15:0]        pg_headroom;
    logic [Ports-1:0][1:0]       port_speed;
    logic [Ports-1:0][Ports-1:0] port_ct;
    logic [Ports-1:0][6:0]       port_ct_start;
  } regs_t;

  localparam regs_t RegsReset = '{
      shared_size: SharedW'(SharedSizeReset),
      slice_desc_limit: 16'(SliceDescReset),
      xon_hyst: 16'(XonHystReset),
      egr_cfg: 8'(EgrCfgReset),
      class_cfg: '0,
      quantum: {Classes{16'(QuantumReset)}},
      queue_dt: {Classes{3'(QueueDtReset)}},
      pg_min: {Pgs{16'(PgMinReset)}},
      pg_dt: {Pgs{3'(PgDtReset)}},
      pg_xoff: {Pgs{16'(PgXoffReset)}},
      pg_headroom: {Pgs{16'(PgHeadroomReset)}},
      port_speed: '0,
      port_ct: '0,
      port_ct_start: {Ports{7'(PortCtStartReset)}}
  };

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_BUILD,
    REG_INT_STATUS,
    REG_INT_ENABLE,
    REG_FREE_CELLS,
    REG_ECC_SBE,
    REG_ECC_DBE,
    REG_SHARED_SIZE,
    REG_SLICE_DESC_LIMIT,
    REG_XON_HYST,
    REG_EGR_CFG,
    REG_CLASS,
    REG_PG,
    REG_PORT,
    REG_PORT_COUNT,
    REG_QUEUE
  } reg_group_e;

  typedef struct packed {
    reg_group_e        group;
    logic [IndexW-1:0] index;
    logic [WordW-1:0]  word;
  } reg_sel_t;

  function automatic reg_sel_t decode(logic [AddrW-1:0] addr);
    reg_sel_t sel;
    logic     aligned;
    logic     class_space;
    logic     pg_space;
    logic     port_space;
    logic     port_count_space;
    logic     queue_space;

    aligned = addr[1:0] == 2'b00;
    class_space = addr[15:8] == 8'h01 && !addr[7] && addr[3:2] != 2'd3;
    pg_space = addr[15:8] == 8'h02 && !addr[7];
    port_space = addr[15:8] == 8'h04 && 32'(addr[7:4]) < Ports && addr[3:2] != 2'd3;
    port_count_space = addr[15:10] == 6'h04 && 32'(addr[9:6]) < Ports
                     && 32'(addr[5:2]) < PortCounters;
    queue_space = addr[15:11] == 5'h04 && 32'(addr[10:4]) < Queues && !addr[3];

    sel = '{group: REG_NONE, index: '0, word: '0};

    // Scalars
    if (aligned && addr[15:8] == 8'h00) begin
      case (addr[7:0])
        8'h00:   sel.group = REG_ID;
        8'h04:   sel.group = REG_BUILD;
        8'h0C:   sel.group = REG_INT_STATUS;
        8'h10:   sel.group = REG_INT_ENABLE;
        8'h14:   sel.group = REG_FREE_CELLS;
        8'h18:   sel.group = REG_ECC_SBE;
        8'h1C:   sel.group = REG_ECC_DBE;
        8'h40:   sel.group = REG_SHARED_SIZE;
        8'h44:   sel.group = REG_SLICE_DESC_LIMIT;
        8'h48:   sel.group = REG_XON_HYST;
        8'h4C:   sel.group = REG_EGR_CFG;
        default: sel.group = REG_NONE;
      endcase
    end

    // Arrays, entries of the build only
    if (aligned && class_space) begin
      sel = '{group: REG_CLASS, index: IndexW'(addr[6:4]), word: WordW'(addr[3:2])};
    end
    if (aligned && pg_space) begin
      sel = '{group: REG_PG, index: IndexW'(addr[6:4]), word: WordW'(addr[3:2])};
    end
    if (aligned && port_space) begin
      sel = '{group: REG_PORT, index: IndexW'(addr[7:4]), word: WordW'(addr[3:2])};
    end
    if (aligned && port_count_space) begin
      sel = '{group: REG_PORT_COUNT, index: IndexW'(addr[9:6]), word: addr[5:2]};
    end
    if (aligned && queue_space) begin
      sel = '{group: REG_QUEUE, index: addr[10:4], word: WordW'(addr[2])};
    end

    return sel;
  endfunction

  function automatic logic [DataW-1:0] merge_bytes(logic [DataW-1:0] old, logic [DataW-1:0] data,
                                                   logic [3:0] strobe);
    logic [DataW-1:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  // ---------------------------------------------------------------------------
  // Counter bank
  // ---------------------------------------------------------------------------

  logic [DataW-1:0] port_count    [ Ports] [PortCounters];
  logic [DataW-1:0] queue_drop    [Queues];
  logic [DataW-1:0] ecc_sbe_count;
  logic [DataW-1:0] ecc_dbe_count;
  logic             sbe_seen;
  logic             dbe_seen;
  logic             tx_err_seen;

  dtm_control_counters #(
      .CFG         (CFG),
      .port_event_t(port_event_t),
      .drop_event_t(drop_event_t),
      .ecc_report_t(ecc_report_t)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_event     (rx_event),
      .tx_event     (tx_event),
      .drop_event   (drop_event),
      .ecc_report   (ecc_report),
      .port_count   (port_count),
      .queue_drop   (queue_drop),
      .ecc_sbe_count(ecc_sbe_count),
      .ecc_dbe_count(ecc_dbe_count),
      .sbe_seen     (sbe_seen),
      .dbe_seen     (dbe_seen),
      .tx_err_seen  (tx_err_seen)
  );

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------

  logic                   aw_held;
  logic     [  AddrW-1:0] aw_addr;
  logic                   w_held;
  logic     [  DataW-1:0] w_data;
  logic     [        3:0] w_strobe;
  logic                   write_fire;
  reg_sel_t               write_sel;

  regs_t                  regs;
  logic     [IntBits-1:0] int_status;
  logic     [IntBits-1:0] int_enable;
  logic     [IntBits-1:0] int_clear;
  logic     [IntBits-1:0] int_set;

  // The ready outputs are gated by the synchronized reset itself because they
  // must be low in reset and high in the first cycle after it, before any flop
  // has left its reset value.
  assign s_axil_awready = rst_n && !aw_held && !s_axil_bvalid;
  assign s_axil_wready  = rst_n && !w_held && !s_axil_bvalid;

  assign write_fire     = aw_held && w_held;
  assign write_sel      = decode(aw_addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held       <= 1'b0;
      w_held        <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RespOkay;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
      end
      if (write_fire) begin
        aw_held       <= 1'b0;
        w_held        <= 1'b0;
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= (write_sel.group == REG_NONE) ? RespSlverr : RespOkay;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data   <= s_axil_wdata;
      w_strobe <= s_axil_wstrb;
    end
  end

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs <= RegsReset;
    end else if (write_fire) begin
      case (write_sel.group)
        REG_SHARED_SIZE: begin
          regs.shared_size <= SharedW'(merge_bytes(DataW'(regs.shared_size), w_data, w_strobe));
        end
        REG_SLICE_DESC_LIMIT: begin
          regs.slice_desc_limit <=
              16'(merge_bytes(DataW'(regs.slice_desc_limit), w_data, w_strobe));
        end
        REG_XON_HYST: begin
          regs.xon_hyst <= 16'(merge_bytes(DataW'(regs.xon_hyst), w_data, w_strobe));
        end
        REG_EGR_CFG: begin
          regs.egr_cfg <= 8'(merge_bytes(DataW'(regs.egr_cfg), w_data, w_strobe));
        end
        REG_CLASS: begin
          case (write_sel.word)
            0:
            regs.class_cfg[write_sel.index[2:0]] <= 3'(merge_bytes(
                DataW'(regs.class_cfg[write_sel.index[2:0]]), w_data, w_strobe
            ));
            1:
            regs.quantum[write_sel.index[2:0]] <= 16'(merge_bytes(
                DataW'(regs.quantum[write_sel.index[2:0]]), w_data, w_strobe
            ));
            default:
            regs.queue_dt[write_sel.index[2:0]] <= 3'(merge_bytes(
                DataW'(regs.queue_dt[write_sel.index[2:0]]), w_data, w_strobe
            ));
          endcase
        end
        REG_PG: begin
          case (write_sel.word)
            0:
            regs.pg_min[write_sel.index[2:0]] <= 16'(merge_bytes(
                DataW'(regs.pg_min[write_sel.index[2:0]]), w_data, w_strobe
            ));
            1:
            regs.pg_dt[write_sel.index[2:0]] <= 3'(merge_bytes(
                DataW'(regs.pg_dt[write_sel.index[2:0]]), w_data, w_strobe
            ));
            2:
            regs.pg_xoff[write_sel.index[2:0]] <= 16'(merge_bytes(
                DataW'(regs.pg_xoff[write_sel.index[2:0]]), w_data, w_strobe
            ));
            default:
            regs.pg_headroom[write_sel.index[2:0]] <= 16'(merge_bytes(
                DataW'(regs.pg_headroom[write_sel.index[2:0]]), w_data, w_strobe
            ));
          endcase
        end
        REG_PORT: begin
          case (write_sel.word)
            0:
            regs.port_speed[write_sel.index[PortW-1:0]] <= 2'(merge_bytes(
                DataW'(regs.port_speed[write_sel.index[PortW-1:0]]), w_data, w_strobe
            ));
            1:
            regs.port_ct[write_sel.index[PortW-1:0]] <= Ports'(merge_bytes(
                DataW'(regs.port_ct[write_sel.index[PortW-1:0]]), w_data, w_strobe
            ));
            default:
            regs.port_ct_start[write_sel.index[PortW-1:0]] <= 7'(merge_bytes(
                DataW'(regs.port_ct_start[write_sel.index[PortW-1:0]]), w_data, w_strobe
            ));
          endcase
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------

  // A new event wins over a clear of the same bit in the same cycle. Bit 2
  // (lossless drop) has no source because headroom is not built.
  assign int_set = {tx_err_seen, 1'b0, dbe_seen, sbe_seen};
  assign int_clear = (write_fire && write_sel.group == REG_INT_STATUS && w_strobe[0])
                   ? w_data[IntBits-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status <= '0;
      int_enable <= '0;
      irq        <= 1'b0;
    end else begin
      int_status <= (int_status & ~int_clear) | int_set;
      if (write_fire && write_sel.group == REG_INT_ENABLE) begin
        int_enable <= IntBits'(merge_bytes(DataW'(int_enable), w_data, w_strobe));
      end
      irq <= |(int_status & int_enable);
    end
  end

  // ---------------------------------------------------------------------------
  // Run-time configuration
  // ---------------------------------------------------------------------------

  function automatic rt_cfg_t to_cfg(regs_t r);
    rt_cfg_t result;
    result = '0;
    for (int p = 0; p < Ports; p++) begin
      result.port_speed[p] = r.port_speed[p];
      result.pair_ct[p]    = r.port_ct[p];
      result.ct_start[p]   = r.port_ct_start[p];
    end
    for (int c = 0; c < Classes; c++) begin
      result.class_lossless[c] = r.class_cfg[c][0];
      result.class_strict[c]   = r.class_cfg[c][1];
      result.class_ecn[c]      = r.class_cfg[c][2];
      result.class_quantum[c]  = r.quantum[c];
      result.queue_dt_shift[c] = r.queue_dt[c];
    end
    for (int g = 0; g < Pgs; g++) begin
      result.pg_min[g]      = r.pg_min[g];
      result.pg_dt_shift[g] = r.pg_dt[g];
      result.pg_xoff[g]     = r.pg_xoff[g];
      result.pg_headroom[g] = r.pg_headroom[g];
    end
    result.xon_hyst = r.xon_hyst;
    // A pool larger than the buffer is clamped rather than truncated
    result.shared_size      = (r.shared_size > SharedW'({CellCountW{1'b1}}))
                            ? '1 : CellCountW'(r.shared_size);
    result.slice_desc_limit = r.slice_desc_limit;
    result.egr_low_mark = r.egr_cfg[3:0];
    result.egr_start = r.egr_cfg[7:4];
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg <= to_cfg(RegsReset);
    end else begin
      cfg <= to_cfg(regs);
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------

  logic                   ar_held;
  logic       [AddrW-1:0] ar_addr;
  reg_sel_t               read_sel;
  logic       [DataW-1:0] config_word;

  logic                   stage_valid;
  reg_group_e             stage_group;
  logic       [DataW-1:0] stage_config;
  logic       [DataW-1:0] stage_port;
  logic       [DataW-1:0] stage_queue;

  assign s_axil_arready = rst_n && !ar_held && !stage_valid && !s_axil_rvalid;
  assign read_sel       = decode(ar_addr);

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr <= s_axil_araddr;
    end
  end

  // Scalar and configuration words
  always_comb begin
    logic [      2:0] entry;
    logic [PortW-1:0] port;
    entry       = read_sel.index[2:0];
    port        = read_sel.index[PortW-1:0];
    config_word = '0;
    case (read_sel.group)
      REG_ID:               config_word = IdValue;
      REG_BUILD:            config_word = BuildValue;
      REG_INT_STATUS:       config_word = DataW'(int_status);
      REG_INT_ENABLE:       config_word = DataW'(int_enable);
      REG_FREE_CELLS:       config_word = DataW'(free_cells);
      REG_ECC_SBE:          config_word = ecc_sbe_count;
      REG_ECC_DBE:          config_word = ecc_dbe_count;
      REG_SHARED_SIZE:      config_word = DataW'(regs.shared_size);
      REG_SLICE_DESC_LIMIT: config_word = DataW'(regs.slice_desc_limit);
      REG_XON_HYST:         config_word = DataW'(regs.xon_hyst);
      REG_EGR_CFG:          config_word = DataW'(regs.egr_cfg);
      REG_CLASS: begin
        case (read_sel.word)
          0:       config_word = DataW'(regs.class_cfg[entry]);
          1:       config_word = DataW'(regs.quantum[entry]);
          default: config_word = DataW'(regs.queue_dt[entry]);
        endcase
      end
      REG_PG: begin
        case (read_sel.word)
          0:       config_word = DataW'(regs.pg_min[entry]);
          1:       config_word = DataW'(regs.pg_dt[entry]);
          2:       config_word = DataW'(regs.pg_xoff[entry]);
          default: config_word = DataW'(regs.pg_headroom[entry]);
        endcase
      end
      REG_PORT: begin
        case (read_sel.word)
          0:       config_word = DataW'(regs.port_speed[port]);
          1:       config_word = DataW'(regs.port_ct[port]);
          default: config_word = DataW'(regs.port_ct_start[port]);
        endcase
      end
      default:              config_word = '0;
    endcase
  end

  // Selection is split over two stages to keep the 128-way counter muxes in
  // a cycle of their own.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held       <= 1'b0;
      stage_valid   <= 1'b0;
      stage_group   <= REG_NONE;
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= RespOkay;
      s_axil_rdata  <= '0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held <= 1'b1;
      end

      stage_valid <= ar_held;
      if (ar_held) begin
        ar_held     <= 1'b0;
        stage_group <= read_sel.group;
      end

      if (stage_valid) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rresp  <= (stage_group == REG_NONE) ? RespSlverr : RespOkay;
        case (stage_group)
          REG_PORT_COUNT: s_axil_rdata <= stage_port;
          REG_QUEUE:      s_axil_rdata <= stage_queue;
          default:        s_axil_rdata <= stage_config;
        endcase
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_held) begin
      stage_config <= config_word;
      stage_port <= port_count[read_sel.index[PortW-1:0]][read_sel.word[2:0]];
      stage_queue  <= read_sel.word[0] ? queue_drop[read_sel.index[QueueW-1:0]]
                                       : DataW'(queue_cells[read_sel.index[QueueW-1:0]]);
    end
  end

  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response changed while stalled");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("read response changed while stalled");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !aw_held && !w_held)
  else $error("second write accepted before the response");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ar_held, stage_valid, s_axil_rvalid}
  ))
  else $error("second read accepted before the response");

  a_slverr_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rresp == RespSlverr |-> s_axil_rdata == '0)
  else $error("error response with nonzero data");

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(int_status & int_enable)))
  else $error("interrupt does not follow status and enable");
`endif

endmodule
