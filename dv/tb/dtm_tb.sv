// =============================================================================
// dtm_tb.sv : top-level testbench of dtm_top
// =============================================================================


module dtm_tb
  import dtm_pkg::*;
  import dtm_tb_pkg::*;
;

`ifdef DTM_TB_REDUCED
  localparam cfg_t CFG = REDUCED_CFG;
  localparam reset_values_t RESET_VALUES = REDUCED_RESET;
`else
  localparam cfg_t CFG = FULL_CFG;
  localparam reset_values_t RESET_VALUES = FULL_RESET;
`endif
  localparam int unsigned P = CFG.ports;
  localparam int unsigned Q = P * CLASSES;
  localparam int unsigned TOTAL_CELLS = CFG.banks * CFG.bank_rows;
  localparam int unsigned HALF_PERIOD = 938;

  // ---------------------------------------------------------------------------
  // Clock, reset and signals
  // ---------------------------------------------------------------------------

  logic                                     clk;
  logic                                     rst_n;

  logic      [          P-1:0]              s_axis_tvalid;
  logic      [          P-1:0]              s_axis_tready;
  logic      [          P-1:0][ BEAT_W-1:0] s_axis_tdata;
  logic      [          P-1:0][ KEEP_W-1:0] s_axis_tkeep;
  logic      [          P-1:0]              s_axis_tlast;
  in_user_t  [          P-1:0]              s_axis_tuser;
  logic      [          P-1:0]              m_axis_tvalid;
  logic      [          P-1:0]              m_axis_tready;
  logic      [          P-1:0][ BEAT_W-1:0] m_axis_tdata;
  logic      [          P-1:0][ KEEP_W-1:0] m_axis_tkeep;
  logic      [          P-1:0]              m_axis_tlast;
  out_user_t [          P-1:0]              m_axis_tuser;
  logic      [          P-1:0][CLASSES-1:0] pause_rx;
  logic      [          P-1:0][CLASSES-1:0] xoff_tx;

  logic                                     s_axil_awvalid;
  logic                                     s_axil_awready;
  logic      [AXIL_ADDR_W-1:0]              s_axil_awaddr;
  logic      [            2:0]              s_axil_awprot;
  logic                                     s_axil_wvalid;
  logic                                     s_axil_wready;
  logic      [AXIL_DATA_W-1:0]              s_axil_wdata;
  logic      [            3:0]              s_axil_wstrb;
  logic                                     s_axil_bvalid;
  logic                                     s_axil_bready;
  logic      [            1:0]              s_axil_bresp;
  logic                                     s_axil_arvalid;
  logic                                     s_axil_arready;
  logic      [AXIL_ADDR_W-1:0]              s_axil_araddr;
  logic      [            2:0]              s_axil_arprot;
  logic                                     s_axil_rvalid;
  logic                                     s_axil_rready;
  logic      [AXIL_DATA_W-1:0]              s_axil_rdata;
  logic      [            1:0]              s_axil_rresp;
  logic                                     irq;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Design and models
  // ---------------------------------------------------------------------------

  // The gate-level build has the reduced build's netlist in place of the RTL
`ifdef DTM_TB_GATE
  dtm_top_reduced u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .pause_rx      (pause_rx),
      .xoff_tx       (xoff_tx),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );
`else
  dtm_top #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .pause_rx      (pause_rx),
      .xoff_tx       (xoff_tx),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );
`endif

  for (genvar p = 0; p < P; p++) begin : g_port
    dtm_src_bfm #(
        .PORT(p)
    ) u_src (
        .clk   (clk),
        .rst_n (rst_n),
        .tvalid(s_axis_tvalid[p]),
        .tready(s_axis_tready[p]),
        .tdata (s_axis_tdata[p]),
        .tkeep (s_axis_tkeep[p]),
        .tlast (s_axis_tlast[p]),
        .tuser (s_axis_tuser[p])
    );

    dtm_mac_bfm #(
        .PORT(p)
    ) u_mac (
        .clk     (clk),
        .rst_n   (rst_n),
        .tvalid  (m_axis_tvalid[p]),
        .tready  (m_axis_tready[p]),
        .tdata   (m_axis_tdata[p]),
        .tkeep   (m_axis_tkeep[p]),
        .tlast   (m_axis_tlast[p]),
        .tuser   (m_axis_tuser[p]),
        .pause_rx(pause_rx[p])
    );
  end

  dtm_axil_bfm u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  // ---------------------------------------------------------------------------
  // Cycle count, watchdog and port rules
  // ---------------------------------------------------------------------------

  longint unsigned watchdog_limit = 100000;
  int unsigned     edges_out_of_reset;

  always @(posedge clk) begin
    tb_cycle <= tb_cycle + 1;
    if (tb_cycle > watchdog_limit) fail($sformatf("watchdog expired at cycle %0d", tb_cycle));
  end

  initial tb_cycle = 0;

  // Section 9: the block is in reset until the second rising edge with rst_n
  // high, so the first two samples after release must still show reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      edges_out_of_reset <= 0;
    end else if (edges_out_of_reset < 3) begin
      edges_out_of_reset <= edges_out_of_reset + 1;
    end

    if (!rst_n || edges_out_of_reset < 2) begin
      if (tb_cycle > 0) begin
        if (s_axis_tready !== '0) fail("s_axis_tready high in reset");
        if (m_axis_tvalid !== '0) fail("m_axis_tvalid high in reset");
        if ({s_axil_awready, s_axil_wready, s_axil_arready} !== '0)
          fail("AXI4-Lite ready high in reset");
        if ({s_axil_bvalid, s_axil_rvalid} !== '0) fail("AXI4-Lite response valid in reset");
        if (irq !== 1'b0) fail("irq high in reset");
        if (xoff_tx !== '0) fail("xoff_tx high in reset");
      end
    end else begin
      if (edges_out_of_reset == 2) begin
        first_cycle_beats <= $countones(s_axis_tvalid & s_axis_tready);
        if (s_axis_tready !== '1) fail("s_axis_tready not high in the first cycle after reset");
        if (s_axil_arvalid && !s_axil_arready)
          fail("read not accepted in the first cycle after reset");
        if (s_axil_awvalid && s_axil_wvalid && !(s_axil_awready && s_axil_wready)) begin
          fail("write not accepted in the first cycle after reset");
        end
      end
      if ($isunknown(
              {
                s_axis_tready,
                m_axis_tvalid,
                s_axil_awready,
                s_axil_wready,
                s_axil_arready,
                s_axil_bvalid,
                s_axil_rvalid,
                irq,
                xoff_tx
              }
          )) begin
        fail("unknown value on a control output after reset");
      end
      for (int g = 0; g < CLASSES; g++) begin
        if (!sb.act.lossless[g] && tb_cycle > sb.lossy_since[g] + XOFF_FALL_CYCLES) begin
          for (int p = 0; p < P; p++) begin
            if (xoff_tx[p][g]) fail($sformatf("xoff_tx[%0d][%0d] high for a lossy group", p, g));
          end
        end
      end
      if (irq !== 1'b0 && !irq_allowed) fail("irq raised with no interrupt enabled");
    end
  end

  bit          irq_allowed = 1'b0;
  int unsigned first_cycle_beats;
  int unsigned src_load_pct[MAX_PORTS];

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_COMMIT = 16'h0008;
  localparam logic [15:0] REG_INT_STATUS = 16'h000C;
  localparam logic [15:0] REG_INT_ENABLE = 16'h0010;
  localparam logic [15:0] REG_FREE_CELLS = 16'h0014;
  localparam logic [15:0] REG_ECC_SBE_COUNT = 16'h0018;
  localparam logic [15:0] REG_ECC_DBE_COUNT = 16'h001C;
  localparam logic [15:0] REG_SHARED_SIZE = 16'h0040;
  localparam logic [15:0] REG_SLICE_DESC_LIMIT = 16'h0044;
  localparam logic [15:0] REG_XON_HYST = 16'h0048;
  localparam logic [15:0] REG_EGR_CFG = 16'h004C;
  localparam logic [15:0] REG_WRED_WEIGHT = 16'h0050;
  localparam logic [15:0] REG_DESC_RESERVE = 16'h0054;
  localparam logic [15:0] REG_PORT_DESC_LIMIT = 16'h0058;
  localparam logic [31:0] BLOCK_ID = 32'h44544D02;

  function automatic logic [15:0] reg_class(int unsigned c, int unsigned offset);
    return 16'(16'h0100 + 16'h10 * c + offset);
  endfunction

  function automatic logic [15:0] reg_pg(int unsigned g, int unsigned offset);
    return 16'(16'h0200 + 16'h10 * g + offset);
  endfunction

  function automatic logic [15:0] reg_port(int unsigned p, int unsigned offset);
    return 16'(16'h0400 + 16'h10 * p + offset);
  endfunction

  function automatic logic [15:0] reg_wred(int unsigned c, int unsigned offset);
    return 16'(16'h0600 + 16'h10 * c + offset);
  endfunction

  function automatic logic [15:0] reg_stat(int unsigned p, int unsigned offset);
    return 16'(16'h1000 + 16'h40 * p + offset);
  endfunction

  function automatic logic [15:0] reg_queue(int unsigned q, int unsigned offset);
    return 16'(16'h2000 + 16'h40 * q + offset);
  endfunction

  function automatic logic [15:0] reg_pg_port(int unsigned base, int unsigned p, int unsigned g);
    return 16'(base + 16'h20 * p + 4 * g);
  endfunction

  function automatic logic [15:0] reg_group(int unsigned m);
    return 16'(16'h8000 + 4 * m);
  endfunction

  // Port counters, the first six 64 bits wide
  localparam int unsigned OFS_RX_PKTS = 'h00;
  localparam int unsigned OFS_RX_BYTES = 'h08;
  localparam int unsigned OFS_RX_DROP = 'h10;
  localparam int unsigned OFS_RX_ERR = 'h18;
  localparam int unsigned OFS_TX_PKTS = 'h20;
  localparam int unsigned OFS_TX_BYTES = 'h28;
  localparam int unsigned OFS_TX_ERR = 'h30;
  localparam int unsigned OFS_TX_UNDERRUN = 'h34;
  localparam int unsigned OFS_TX_DISCARD = 'h38;

  // Queue registers
  localparam int unsigned OFS_Q_DEPTH = 'h00;
  localparam int unsigned OFS_Q_WATERMARK = 'h04;
  localparam int unsigned OFS_Q_ENQ_PKTS = 'h08;
  localparam int unsigned OFS_Q_ENQ_BYTES = 'h10;
  localparam int unsigned OFS_Q_DEQ_PKTS = 'h18;
  localparam int unsigned OFS_Q_DEQ_BYTES = 'h20;
  localparam int unsigned OFS_Q_DROP_SHARED = 'h28;
  localparam int unsigned OFS_Q_ECN_MARKED = 'h3C;

  localparam int unsigned REG_PG_WATERMARK = 'h4000;
  localparam int unsigned REG_PG_HR_WATERMARK = 'h4200;
  localparam int unsigned REG_PG_LOSSLESS_DROP = 'h4400;

  // ===========================================================================
  // Common tasks
  // ===========================================================================

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Reset asserted at a random point of the cycle and released after an edge
  task automatic apply_reset(int unsigned length);
    #(1 + $urandom % (2 * HALF_PERIOD - 2));
    rst_n = 1'b0;
    sb.reset_state();
    for (int p = 0; p < P; p++) begin
      src_rate_milli[p] = SPEED_MILLI[0] * src_load_pct[p] / 100;
      mac_rate_milli[p] = SPEED_MILLI[0];
    end
    cycles(length);
    rst_n <= 1'b1;
  endtask

  task automatic wait_out_of_reset();
    do @(posedge clk); while (!(rst_n && edges_out_of_reset >= 3));
  endtask

  function automatic frame_t make_frame(int unsigned src, int unsigned dst, int unsigned len,
                                        int unsigned tc, int unsigned pg);
    frame_t frame;
    frame.id    = next_frame_id++;
    frame.src   = src;
    frame.len   = len;
    frame.bytes = len;
    frame.tc    = tc;
    frame.pg    = pg;
    frame.dest  = DEST_W'(1) << dst;
    frame.mcast = 1'b0;
    frame.err   = 1'b0;
    frame.gap   = 0;
    frame.stall_beat   = 0;
    frame.stall_cycles = 0;
    frame.head_beats   = 0;
    return frame;
  endfunction

  function automatic void send(frame_t frame);
    src_queue[frame.src].push_back(frame);
  endfunction

  // ---------------------------------------------------------------------------
  // Length profiles
  // ---------------------------------------------------------------------------

  typedef enum {
    PROFILE_64,
    PROFILE_SMALL,
    PROFILE_MIXED,
    PROFILE_ANY,
    PROFILE_JUMBO,
    PROFILE_129,
    PROFILE_STANDARD
  } profile_e;

  function automatic int unsigned pick_len(profile_e profile);
    int unsigned roll;
    roll = $urandom % 100;
    case (profile)
      PROFILE_64:    return 64;
      PROFILE_JUMBO: return MAX_FRAME;
      PROFILE_129:   return 129;
      PROFILE_STANDARD: return 64 + $urandom % 1455;
      PROFILE_SMALL: return 64 + $urandom % 193;
      PROFILE_MIXED: begin
        if (roll < 50) return 64;
        if (roll < 60) return 65 + $urandom % 192;
        if (roll < 85) return 576 + $urandom % 943;
        return 1519 + $urandom % (MAX_FRAME - 1518);
      end
      default: begin
        if (roll < 30) return 1 + $urandom % 160;
        if (roll < 45) return 64 * (1 + $urandom % 8) + ($urandom % 3) - 1;
        if (roll < 90) return 161 + $urandom % 1400;
        return 1561 + $urandom % (MAX_FRAME - 1560);
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration writes, mirrored in the model
  // ---------------------------------------------------------------------------

  // Shadowed registers reach the block and the model only at commit()
  task automatic commit();
    u_axil.write_ok(REG_COMMIT, 32'h1);
    sb.commit();
    for (int p = 0; p < P; p++) begin
      src_rate_milli[p] = SPEED_MILLI[sb.act.speed[p]] * src_load_pct[p] / 100;
      mac_rate_milli[p] = SPEED_MILLI[sb.act.speed[p]];
    end
    cycles(6);
  endtask

  task automatic set_shared_size(int unsigned value);
    u_axil.write_ok(REG_SHARED_SIZE, value);
    sb.shadow.shared_size = value;
  endtask

  task automatic set_slice_desc_limit(int unsigned value);
    u_axil.write_ok(REG_SLICE_DESC_LIMIT, value);
    sb.shadow.slice_desc_limit = value;
  endtask

  task automatic set_port_desc_limit(int unsigned value);
    u_axil.write_ok(REG_PORT_DESC_LIMIT, value);
    sb.shadow.port_desc_limit = value;
  endtask

  task automatic set_desc_reserve(int unsigned value);
    u_axil.write_ok(REG_DESC_RESERVE, value);
    sb.shadow.desc_reserve = value;
  endtask

  task automatic set_pg(int unsigned g, int unsigned min_cells, int unsigned shift);
    u_axil.write_ok(reg_pg(g, 'h0), min_cells);
    u_axil.write_ok(reg_pg(g, 'h4), shift);
    sb.shadow.pg_min[g] = min_cells;
    sb.shadow.pg_dt[g]  = shift;
  endtask

  task automatic set_pg_headroom(int unsigned g, int unsigned cells);
    u_axil.write_ok(reg_pg(g, 'hC), cells);
    sb.shadow.pg_headroom[g] = cells;
  endtask

  task automatic set_class(int unsigned c, bit lossless, bit strict, int unsigned queue_shift,
                           bit ecn = 1'b0);
    u_axil.write_ok(reg_class(c, 'h0), {ecn, strict, lossless});
    u_axil.write_ok(reg_class(c, 'h8), queue_shift);
    sb.shadow.lossless[c] = lossless;
    sb.shadow.ecn[c]      = ecn;
    sb.shadow.queue_dt[c] = queue_shift;
  endtask

  task automatic set_wred(int unsigned c, int unsigned min_cells, int unsigned max_cells,
                          int unsigned slope);
    u_axil.write_ok(reg_wred(c, 'h0), min_cells);
    u_axil.write_ok(reg_wred(c, 'h4), max_cells);
    u_axil.write_ok(reg_wred(c, 'h8), slope);
    sb.shadow.wred_min[c] = min_cells;
    sb.shadow.wred_max[c] = max_cells;
  endtask

  // Speed code 0 to 3 for 100, 50, 25 and 10 Gb/s
  task automatic set_speed(int unsigned p, int unsigned code);
    u_axil.write_ok(reg_port(p, 'h0), code);
    sb.shadow.speed[p] = code;
  endtask

  task automatic set_cut_through(int unsigned p, logic [15:0] egress_ports);
    u_axil.write_ok(reg_port(p, 'h4), 32'(egress_ports & sb.port_mask()));
    sb.shadow.port_ct[p] = egress_ports & sb.port_mask();
  endtask

  task automatic set_ct_start(int unsigned p, int unsigned cells);
    u_axil.write_ok(reg_port(p, 'h8), cells);
    sb.shadow.port_ct_start[p] = cells;
  endtask

  // Group-table entries are not shadowed and are seen from the write response
  task automatic set_group(int unsigned m, logic [15:0] bitmap);
    u_axil.write_ok(reg_group(m), 32'(bitmap));
    sb.group_write(m, bitmap);
  endtask

  // Admission and port registers back to their reset values, committed
  task automatic restore_defaults();
    set_shared_size(RESET_VALUES.shared_size);
    set_desc_reserve(RESET_VALUES.desc_reserve);
    set_slice_desc_limit(RESET_VALUES.slice_desc_limit);
    set_port_desc_limit(RESET_VALUES.port_desc_limit);
    for (int c = 0; c < CLASSES; c++) begin
      set_class(c, 1'b0, 1'b0, 1);
      if (sb.shadow.wred_max[c] != 0) set_wred(c, 0, 0, 0);
    end
    for (int g = 0; g < PGS; g++) begin
      set_pg(g, RESET_VALUES.pg_min, RESET_VALUES.pg_dt);
      set_pg_headroom(g, RESET_VALUES.pg_headroom);
    end
    for (int p = 0; p < P; p++) begin
      set_speed(p, 0);
      set_cut_through(p, '0);
      set_ct_start(p, 2);
    end
    commit();
  endtask

  task automatic set_pause_all(logic [CLASSES-1:0] value);
    for (int p = 0; p < P; p++) request_pause(p, value);
    cycles(8);
  endtask

  // ---------------------------------------------------------------------------
  // Draining and end-of-test checks
  // ---------------------------------------------------------------------------

  function automatic bit sources_idle();
    for (int p = 0; p < P; p++) begin
      if (src_queue[p].size() != 0 || src_active[p]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit sinks_idle();
    for (int p = 0; p < P; p++) begin
      if (mac_busy[p]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Frames that may have been dropped are given a quiet period to appear
  task automatic drain_body(int unsigned limit, int unsigned quiet);
    longint unsigned deadline;
    int unsigned     still;
    deadline = tb_cycle + limit;
    while (!(sources_idle() && sb.must_pending == 0 && sinks_idle())) begin
      @(posedge clk);
      if (tb_cycle > deadline) begin
        fail($sformatf("traffic did not drain: %0d frames still expected", sb.must_pending));
      end
    end
    still = 0;
    while (still < quiet && sb.either_pending != 0) begin
      longint unsigned previous;
      previous = sb.delivered;
      @(posedge clk);
      still = (sb.delivered == previous && sinks_idle()) ? still + 1 : 0;
    end
    cycles(64);
    sb.resolve_remaining();
    cycles(200);
  endtask

  task automatic expect_reg(logic [15:0] addr, longint unsigned lo, longint unsigned hi,
                            string what);
    logic [31:0] value;
    u_axil.read_ok(addr, value);
    if (value < lo || value > hi) begin
      if (lo == hi) fail($sformatf("%s read %0d, expected %0d", what, value, lo));
      fail($sformatf("%s read %0d, expected %0d to %0d", what, value, lo, hi));
    end
  endtask

  task automatic read_reg(logic [15:0] addr, output logic [31:0] value);
    u_axil.read_ok(addr, value);
  endtask

  // Section 10.2: the low word captures the counter, so it is read first
  task automatic read_counter64(logic [15:0] addr, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    u_axil.read_ok(addr, low);
    u_axil.read_ok(16'(addr + 4), high);
    value = {high, low};
  endtask

  task automatic expect_counter64(logic [15:0] addr, range_t expected, string what,
                                  output longint unsigned value);
    read_counter64(addr, value);
    if (value < expected.lo || value > expected.hi) begin
      if (expected.lo == expected.hi) begin
        fail($sformatf("%s read %0d, expected %0d", what, value, expected.lo));
      end
      fail($sformatf("%s read %0d, expected %0d to %0d", what, value, expected.lo, expected.hi));
    end
  endtask

  function automatic range_t exact(longint unsigned value);
    return '{value, value};
  endfunction

  // Counters of Section 10.4 against the model, then the Section 11 invariants.
  // The counters are matched as a whole against each kept pairing of the
  // undecided deliveries, because ranges checked one counter at a time would
  // pass a count that belongs to one pairing beside one of another.
  task automatic check_counters_body();
    counter_read_t counts;
    logic   [31:0] word;

    // Port counters
    for (int p = 0; p < P; p++) begin
      read_counter64(reg_stat(p, OFS_RX_PKTS), counts.rx_pkts[p]);
      read_counter64(reg_stat(p, OFS_RX_BYTES), counts.rx_bytes[p]);
      read_counter64(reg_stat(p, OFS_RX_DROP), counts.rx_drop[p]);
      read_counter64(reg_stat(p, OFS_RX_ERR), counts.rx_err[p]);
      read_counter64(reg_stat(p, OFS_TX_PKTS), counts.tx_pkts[p]);
      read_counter64(reg_stat(p, OFS_TX_BYTES), counts.tx_bytes[p]);
      read_reg(reg_stat(p, OFS_TX_ERR), word);
      counts.tx_err[p] = word;
      read_reg(reg_stat(p, OFS_TX_UNDERRUN), word);
      counts.tx_underrun[p] = word;
      read_reg(reg_stat(p, OFS_TX_DISCARD), word);
      counts.tx_discard[p] = word;
      for (int g = 0; g < PGS; g++) begin
        read_reg(reg_pg_port(REG_PG_LOSSLESS_DROP, p, g), word);
        counts.pg_lossless_drop[p][g] = word;
      end
    end

    // Queue counters
    for (int q = 0; q < Q; q++) begin
      expect_reg(reg_queue(q, OFS_Q_DEPTH), 0, 0, $sformatf("Q_DEPTH[%0d]", q));
      read_counter64(reg_queue(q, OFS_Q_ENQ_PKTS), counts.q_enq_pkts[q]);
      read_counter64(reg_queue(q, OFS_Q_ENQ_BYTES), counts.q_enq_bytes[q]);
      read_counter64(reg_queue(q, OFS_Q_DEQ_PKTS), counts.q_deq_pkts[q]);
      read_counter64(reg_queue(q, OFS_Q_DEQ_BYTES), counts.q_deq_bytes[q]);
      for (int r = 0; r < REASONS; r++) begin
        read_reg(reg_queue(q, OFS_Q_DROP_SHARED + 4 * r), word);
        counts.q_drop[q][r] = word;
      end
      read_reg(reg_queue(q, OFS_Q_ECN_MARKED), word);
      counts.q_ecn[q] = word;
    end
    sb.check_pairing(counts);

    // Quiet buffer
    expect_reg(REG_FREE_CELLS, TOTAL_CELLS, TOTAL_CELLS, "FREE_CELLS");
    if (!sb.ecc_flags_allowed) begin
      expect_reg(REG_ECC_SBE_COUNT, 0, 0, "ECC_SBE_COUNT");
      expect_reg(REG_ECC_DBE_COUNT, 0, 0, "ECC_DBE_COUNT");
    end
  endtask

  // Queue depths and free cells of a quiet buffer. Each may differ from the
  // model's by the either-way copies and group charges it took or left out.
  task automatic check_occupancy();
    for (int q = 0; q < Q; q++) begin
      expect_reg(reg_queue(q, OFS_Q_DEPTH), sb.queue_cells[q] - sb.either_queue_cells[q],
                 sb.queue_cells[q] + sb.loose_queue_cells[q], $sformatf("Q_DEPTH[%0d]", q));
    end
    expect_reg(REG_FREE_CELLS, sb.free_cells_low(), sb.free_cells_high(), "FREE_CELLS");
  endtask

  int unsigned drain_limit = 60000;

  task automatic finish_pass_body(string note);
    drain_body(drain_limit, 1500);
    check_counters_body();
    if (note != "") $display("INFO %s", note);
    $display(
        "INFO %s: %0d frames delivered, %0d either-way frames admitted, %0d dropped, %0d cycles",
        test_name, sb.delivered, sb.either_admitted, sb.either_dropped, tb_cycle);
    test_over = 1'b1;
    $display("TEST %s PASS", test_name);
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Check servers
  // ---------------------------------------------------------------------------
  // The long end-of-test checks run in processes of their own, and the tasks
  // below only hand the request over. Tests call them from many places, and
  // the simulator would otherwise copy every check into every caller.

  bit          drain_go = 1'b0;
  int unsigned drain_limit_q;
  int unsigned drain_quiet_q;
  bit          check_go = 1'b0;
  bit          finish_go = 1'b0;
  string       finish_note_q;

  initial begin
    forever begin
      wait (drain_go);
      drain_body(drain_limit_q, drain_quiet_q);
      drain_go = 1'b0;
    end
  end

  initial begin
    forever begin
      wait (check_go);
      check_counters_body();
      check_go = 1'b0;
    end
  end

  initial begin
    wait (finish_go);
    finish_pass_body(finish_note_q);
  end

  task automatic drain(int unsigned limit = 60000, int unsigned quiet = 1500);
    drain_limit_q = limit;
    drain_quiet_q = quiet;
    drain_go      = 1'b1;
    wait (!drain_go);
  endtask

  task automatic check_counters();
    check_go = 1'b1;
    wait (!check_go);
  endtask

  // The finishing process ends the simulation, so the caller never resumes
  task automatic finish_pass(string note = "");
    finish_note_q = note;
    finish_go     = 1'b1;
    forever @(posedge clk);
  endtask

  `include "dtm_tb_tests_control.svh"
  `include "dtm_tb_tests_mutant.svh"
  `include "dtm_tb_tests_qos.svh"
  `include "dtm_tb_tests.svh"
  `include "dtm_tb_tests_egress.svh"
  `include "dtm_tb_tests_walker.svh"
  `include "dtm_tb_tests_release.svh"
  `include "dtm_tb_tests_lead.svh"
  `include "dtm_tb_tests_spread.svh"
  `include "dtm_tb_tests_crowd.svh"
  `include "dtm_tb_tests_place.svh"
  `include "dtm_tb_tests_start.svh"
  `include "dtm_tb_tests_starts.svh"
  `include "dtm_tb_tests_ctplace.svh"
  `include "dtm_tb_tests_rank.svh"
  `include "dtm_tb_tests_early.svh"
  `include "dtm_tb_tests_wait.svh"
  `include "dtm_tb_tests_lanes.svh"
  `include "dtm_tb_tests_source.svh"

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    int unsigned seed;
    bit          found;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sf_directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    sb = new(P, CFG.banks, CFG.bank_rows, CFG.slice_lanes, CFG.lane_descs, CFG.mc_groups,
             RESET_VALUES);
    for (int p = 0; p < MAX_PORTS; p++) src_load_pct[p] = 100;
    default_knobs();
    clear_stats();
    window_start = 0;
    window_end   = 0;
    for (int p = 0; p < MAX_PORTS; p++) pause_plan[p].push_back('{0, '0});

    // Give rst_n a falling edge before the first clock edge, so the
    // asynchronous resets act on flops that start from random values.
    rst_n = 1'b1;
    #(HALF_PERIOD / 4);
    rst_n = 1'b0;
    cycles(4);
    rst_n <= 1'b1;
    wait_out_of_reset();
    run_test_rank(test_name, found);
    if (!found) run_test(test_name);
  end

  final begin
    if (!test_over) $display("TEST %s FAIL: simulation ended without a verdict", test_name);
  end

endmodule
