// =============================================================================
// dtm_tb.sv : top-level testbench of dtm_top
// =============================================================================


module dtm_tb
  import dtm_pkg::*;
  import dtm_tb_pkg::*;
;

`ifdef DTM_TB_REDUCED
  localparam cfg_t CFG = REDUCED_CFG;
`else
  localparam cfg_t CFG = FULL_CFG;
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
      if (xoff_tx !== '0) fail("xoff_tx raised, but lossless XOFF is not built");
      if (irq !== 1'b0 && !irq_allowed) fail("irq raised with no interrupt enabled");
    end
  end

  bit          irq_allowed = 1'b0;
  int unsigned first_cycle_beats;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_INT_STATUS = 16'h000C;
  localparam logic [15:0] REG_INT_ENABLE = 16'h0010;
  localparam logic [15:0] REG_FREE_CELLS = 16'h0014;
  localparam logic [15:0] REG_ECC_SBE_COUNT = 16'h0018;
  localparam logic [15:0] REG_ECC_DBE_COUNT = 16'h001C;
  localparam logic [15:0] REG_SHARED_SIZE = 16'h0040;
  localparam logic [15:0] REG_SLICE_DESC_LIMIT = 16'h0044;
  localparam logic [15:0] REG_XON_HYST = 16'h0048;
  localparam logic [15:0] REG_EGR_CFG = 16'h004C;

  function automatic logic [15:0] reg_class(int unsigned c, int unsigned offset);
    return 16'(16'h0100 + 16'h10 * c + offset);
  endfunction

  function automatic logic [15:0] reg_pg(int unsigned g, int unsigned offset);
    return 16'(16'h0200 + 16'h10 * g + offset);
  endfunction

  function automatic logic [15:0] reg_port(int unsigned p, int unsigned offset);
    return 16'(16'h0400 + 16'h10 * p + offset);
  endfunction

  function automatic logic [15:0] reg_stat(int unsigned p, int unsigned offset);
    return 16'(16'h1000 + 16'h40 * p + offset);
  endfunction

  function automatic logic [15:0] reg_queue(int unsigned q, int unsigned offset);
    return 16'(16'h2000 + 16'h10 * q + offset);
  endfunction

  localparam int unsigned OFS_RX_PKTS = 'h00;
  localparam int unsigned OFS_RX_BYTES = 'h04;
  localparam int unsigned OFS_RX_DROP = 'h08;
  localparam int unsigned OFS_RX_ERR = 'h0C;
  localparam int unsigned OFS_TX_PKTS = 'h10;
  localparam int unsigned OFS_TX_BYTES = 'h14;
  localparam int unsigned OFS_TX_ERR = 'h18;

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
    PROFILE_JUMBO
  } profile_e;

  function automatic int unsigned pick_len(profile_e profile);
    int unsigned roll;
    roll = $urandom % 100;
    case (profile)
      PROFILE_64:    return 64;
      PROFILE_JUMBO: return MAX_FRAME;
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

  task automatic set_shared_size(int unsigned value);
    u_axil.write_ok(REG_SHARED_SIZE, value);
    sb.shared_size = value;
  endtask

  task automatic set_slice_desc_limit(int unsigned value);
    u_axil.write_ok(REG_SLICE_DESC_LIMIT, value);
    sb.slice_desc_limit = value;
  endtask

  task automatic set_pg(int unsigned g, int unsigned min_cells, int unsigned shift);
    u_axil.write_ok(reg_pg(g, 'h0), min_cells);
    u_axil.write_ok(reg_pg(g, 'h4), shift);
    sb.pg_min[g] = min_cells;
    sb.pg_dt[g]  = shift;
  endtask

  task automatic set_class(int unsigned c, bit lossless, bit strict, int unsigned queue_shift);
    u_axil.write_ok(reg_class(c, 'h0), {strict, lossless});
    u_axil.write_ok(reg_class(c, 'h8), queue_shift);
    sb.lossless[c] = lossless;
    sb.queue_dt[c] = queue_shift;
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
  task automatic drain(int unsigned limit = 60000, int unsigned quiet = 1500);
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

  // Counters of Section 10.2 against the model, then the Section 11 invariants
  task automatic check_counters();
    logic [31:0] drop_value;
    logic [31:0] err_value;
    for (int p = 0; p < P; p++) begin
      expect_reg(reg_stat(p, OFS_RX_PKTS), sb.rx_pkts[p], sb.rx_pkts[p], $sformatf("RX_PKTS[%0d]", p
                 ));
      expect_reg(reg_stat(p, OFS_RX_BYTES), 32'(sb.rx_bytes[p]), 32'(sb.rx_bytes[p]), $sformatf(
                 "RX_BYTES[%0d]", p));
      expect_reg(reg_stat(p, OFS_RX_DROP), sb.rx_drop[p].lo, sb.rx_drop[p].hi, $sformatf(
                 "RX_DROP[%0d]", p));
      expect_reg(reg_stat(p, OFS_RX_ERR), sb.rx_err[p].lo, sb.rx_err[p].hi, $sformatf(
                 "RX_ERR[%0d]", p));
      read_reg(reg_stat(p, OFS_RX_DROP), drop_value);
      read_reg(reg_stat(p, OFS_RX_ERR), err_value);
      if (drop_value + err_value != sb.drop_or_err[p]) begin
        fail($sformatf(
             "RX_DROP[%0d] + RX_ERR[%0d] is %0d, expected %0d",
             p,
             p,
             drop_value + err_value,
             sb.drop_or_err[p]
             ));
      end
      expect_reg(reg_stat(p, OFS_TX_PKTS), sb.tx_pkts[p], sb.tx_pkts[p], $sformatf("TX_PKTS[%0d]", p
                 ));
      expect_reg(reg_stat(p, OFS_TX_BYTES), 32'(sb.tx_bytes[p]), 32'(sb.tx_bytes[p]), $sformatf(
                 "TX_BYTES[%0d]", p));
      expect_reg(reg_stat(p, OFS_TX_ERR), 0, 0, $sformatf("TX_ERR[%0d]", p));
    end
    for (int q = 0; q < Q; q++) begin
      expect_reg(reg_queue(q, 'h0), 0, 0, $sformatf("Q_DEPTH[%0d]", q));
      expect_reg(reg_queue(q, 'h4), sb.q_drop[q].lo, sb.q_drop[q].hi, $sformatf("Q_DROP[%0d]", q));
    end
    expect_reg(REG_FREE_CELLS, TOTAL_CELLS, TOTAL_CELLS, "FREE_CELLS");
    expect_reg(REG_ECC_SBE_COUNT, 0, 0, "ECC_SBE_COUNT");
    expect_reg(REG_ECC_DBE_COUNT, 0, 0, "ECC_DBE_COUNT");
  endtask

  // Queue depths and free cells while the model knows them exactly
  task automatic check_occupancy();
    for (int q = 0; q < Q; q++) begin
      expect_reg(reg_queue(q, 'h0), sb.queue_cells[q], sb.queue_cells[q], $sformatf(
                 "Q_DEPTH[%0d]", q));
    end
    expect_reg(REG_FREE_CELLS, sb.free_cells_expected(), sb.free_cells_expected(), "FREE_CELLS");
  endtask

  task automatic finish_pass(string note = "");
    drain();
    check_counters();
    if (note != "") $display("INFO %s", note);
    $display(
        "INFO %s: %0d frames delivered, %0d either-way frames admitted, %0d dropped, %0d cycles",
        test_name, sb.delivered, sb.either_admitted, sb.either_dropped, tb_cycle);
    test_over = 1'b1;
    $display("TEST %s PASS", test_name);
    $finish;
  endtask

  `include "dtm_tb_tests.svh"

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sf_directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    sb = new(P, CFG.banks, CFG.bank_rows, CFG.slice_lanes, CFG.lane_descs);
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
    run_test(test_name);
  end

  final begin
    if (!test_over) $display("TEST %s FAIL: simulation ended without a verdict", test_name);
  end

endmodule
