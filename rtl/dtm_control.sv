// =============================================================================
// dtm_control.sv : AXI4-Lite registers, counters and interrupt
// =============================================================================

module dtm_control #(
    parameter  dtm_pkg::cfg_t CFG          = dtm_pkg::FULL_CFG,
    parameter  type           port_event_t = logic,
    parameter  type           adm_event_t  = logic,
    parameter  type           ecc_report_t = logic,
    parameter  type           pg_usage_t   = logic,
    parameter  type           desc_t       = logic,
    parameter  type           enq_req_t    = logic,
    parameter  type           gt_req_t     = logic,
    parameter  type           port_mask_t  = logic,
    parameter  type           rt_cfg_t     = logic,
    localparam int unsigned   Ports        = CFG.ports,
    localparam int unsigned   Banks        = CFG.banks,
    localparam int unsigned   Queues       = dtm_pkg::queues(CFG),
    localparam int unsigned   CellCountW   = dtm_pkg::cell_count_w(CFG)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   ready_rst_n,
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
    output logic                                   cfg_commit,
    output logic                                   gt_req_valid,
    output gt_req_t                                gt_req,
    input  logic                                   gt_rsp_valid,
    input  port_mask_t                             gt_rsp,
    input  adm_event_t                             adm_event     [ Ports],
    input  ecc_report_t                            ecc_report    [ Banks],
    input  logic        [          CellCountW-1:0] queue_cells   [Queues],
    input  pg_usage_t                              pg_usage      [ Ports] [dtm_pkg::PGS],
    input  logic        [          CellCountW-1:0] shared_used,
    input  logic        [          CellCountW-1:0] free_cells,
    input  logic                                   stream_valid  [ Ports],
    input  enq_req_t                               stream_head   [ Ports],
    input  port_mask_t                             stream_ack    [ Ports],
    input  logic                                   deq_desc_valid[ Ports],
    input  desc_t                                  deq_desc      [ Ports],
    output logic                                   irq
);

  localparam int unsigned AddrW = dtm_pkg::AXIL_ADDR_W;
  localparam int unsigned DataW = dtm_pkg::AXIL_DATA_W;
  localparam int unsigned QueueW = dtm_pkg::queue_w(CFG);
  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned GroupW = dtm_pkg::group_w(CFG);
  localparam int unsigned IndexW = 12;
  localparam int unsigned WordW = 4;
  localparam int unsigned IntBits = 5;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // ---------------------------------------------------------------------------
  // Constant registers
  // ---------------------------------------------------------------------------

  localparam logic [DataW-1:0] IdValue = 32'h4454_4D02;
  localparam logic [DataW-1:0] BuildValue = {16'(CFG.bank_rows), 8'(CFG.banks), 8'(CFG.ports)};

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_BUILD,
    REG_COMMIT,
    REG_INT_STATUS,
    REG_INT_ENABLE,
    REG_FREE_CELLS,
    REG_ECC_SBE,
    REG_ECC_DBE,
    REG_ECC_LOG_STATUS,
    REG_ECC_LOG_ENTRY,
    REG_ECC_LOG_POP,
    REG_SHARED_MARK,
    REG_GLOBAL,
    REG_CLASS,
    REG_PG,
    REG_PORT,
    REG_WRED,
    REG_CLASS_SHAPER,
    REG_PORT_SHAPER,
    REG_PORT_COUNT,
    REG_QUEUE,
    REG_GROUP_MARK,
    REG_HEADROOM_MARK,
    REG_LOSSLESS_DROP,
    REG_GROUP
  } reg_group_e;

  typedef struct packed {
    reg_group_e        group;
    logic [IndexW-1:0] index;
    logic [WordW-1:0]  word;
  } reg_sel_t;

  function automatic reg_sel_t decode(logic [AddrW-1:0] addr);
    reg_sel_t    sel;
    int unsigned port;
    port = 32'(addr[11:8]);
    sel  = '{group: REG_NONE, index: '0, word: '0};

    if (addr[15:8] == 8'h00) begin
      sel.word = WordW'(addr[4:2]);
      case (addr[7:0])
        8'h00: sel.group = REG_ID;
        8'h04: sel.group = REG_BUILD;
        8'h08: sel.group = REG_COMMIT;
        8'h0C: sel.group = REG_INT_STATUS;
        8'h10: sel.group = REG_INT_ENABLE;
        8'h14: sel.group = REG_FREE_CELLS;
        8'h18: sel.group = REG_ECC_SBE;
        8'h1C: sel.group = REG_ECC_DBE;
        8'h20: sel.group = REG_ECC_LOG_STATUS;
        8'h24: sel.group = REG_ECC_LOG_ENTRY;
        8'h28: sel.group = REG_ECC_LOG_POP;
        8'h30: sel.group = REG_SHARED_MARK;
        8'h40, 8'h44, 8'h48, 8'h4C, 8'h50, 8'h54, 8'h58: sel.group = REG_GLOBAL;
        default: sel.group = REG_NONE;
      endcase
    end else if (!addr[7] && addr[3:2] != 2'd3
                 && addr[15:8] inside {8'h01, 8'h06}) begin
      sel = '{group: addr[10] ? REG_WRED : REG_CLASS, index: IndexW'(addr[6:4]),
              word: WordW'(addr[3:2])};
    end else if (!addr[7] && addr[15:8] == 8'h02) begin
      sel = '{group: REG_PG, index: IndexW'(addr[6:4]), word: WordW'(addr[3:2])};
    end else if (addr[15:8] == 8'h04 && 32'(addr[7:4]) < Ports && addr[3:2] != 2'd3) begin
      sel = '{group: REG_PORT, index: IndexW'(addr[7:4]), word: WordW'(addr[3:2])};
    end else if (addr[15:10] == 6'h04 && 32'(addr[9:6]) < Ports && addr[5:2] != 4'hF) begin
      sel = '{group: REG_PORT_COUNT, index: IndexW'(addr[9:6]), word: addr[5:2]};
    end else if (addr[15:13] == 3'b001 && 32'(addr[12:6]) < Queues) begin
      sel = '{group: REG_QUEUE, index: IndexW'(addr[12:6]), word: addr[5:2]};
    end else if (addr[15:11] == 5'b01000 && addr[10:9] != 2'd3 && 32'(addr[8:5]) < Ports) begin
      sel.index = IndexW'(addr[8:2]);
      case (addr[10:9])
        2'd0:    sel.group = REG_GROUP_MARK;
        2'd1:    sel.group = REG_HEADROOM_MARK;
        default: sel.group = REG_LOSSLESS_DROP;
      endcase
    end else if (addr[15:14] == 2'b10 && 32'(addr[13:2]) < CFG.mc_groups) begin
      sel = '{group: REG_GROUP, index: IndexW'(addr[13:2]), word: '0};
    end else if (addr[15:12] == 4'hC && port < Ports && !addr[7]) begin
      sel = '{group: REG_CLASS_SHAPER, index: IndexW'({addr[11:8], addr[6:4]}),
              word: WordW'(addr[3:2])};
    end else if (addr[15:12] == 4'hC && port < Ports && addr[7:4] == 4'h8) begin
      sel = '{group: REG_PORT_SHAPER, index: IndexW'(addr[11:8]), word: WordW'(addr[3:2])};
    end

    if (addr[1:0] != 2'b00) begin
      sel.group = REG_NONE;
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
  // Write channel
  // ---------------------------------------------------------------------------

  logic                   aw_held;
  logic       [AddrW-1:0] aw_addr;
  logic                   w_held;
  logic       [DataW-1:0] w_data;
  logic       [      3:0] w_strobe;
  logic                   write_fire;
  logic                   write_busy;
  reg_sel_t               write_sel;

  logic                   apply_valid;
  reg_sel_t               apply_sel;
  logic       [DataW-1:0] apply_data;
  logic       [      3:0] apply_strobe;
  logic       [AddrW-1:2] apply_addr;
  logic       [AddrW-1:2] stage_addr;
  logic                   apply_shadow;
  logic                   commit;
  logic       [DataW-1:0] shadow_rd_word;

  logic                   group_wr_done;

  // The ready outputs must be low in reset and high in the first cycle after
  // it, before any flop has left its reset value. They are gated by a copy of
  // the synchronizer's last stage to keep the reset tree off these chip
  // output paths.
  assign s_axil_awready = ready_rst_n && !aw_held && !write_busy && !s_axil_bvalid;
  assign s_axil_wready  = ready_rst_n && !w_held && !write_busy && !s_axil_bvalid;

  assign write_fire     = aw_held && w_held;
  assign write_sel      = decode(aw_addr);

  // A group table write is answered once the replicator has applied it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held       <= 1'b0;
      w_held        <= 1'b0;
      write_busy    <= 1'b0;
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
        aw_held <= 1'b0;
        w_held  <= 1'b0;
        if (write_sel.group == REG_GROUP) begin
          write_busy <= 1'b1;
        end else begin
          s_axil_bvalid <= 1'b1;
          s_axil_bresp  <= (write_sel.group == REG_NONE) ? RespSlverr : RespOkay;
        end
      end else if (group_wr_done) begin
        write_busy    <= 1'b0;
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= RespOkay;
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

  // Writes take effect one cycle after they fire, so a read accepted in the
  // same cycle as a write still samples the old value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_valid  <= 1'b0;
      apply_sel    <= '{group: REG_NONE, index: '0, word: '0};
      apply_addr   <= '0;
      apply_data   <= '0;
      apply_strobe <= '0;
    end else begin
      apply_valid  <= write_fire && write_sel.group != REG_NONE;
      apply_sel    <= write_sel;
      apply_addr   <= aw_addr[AddrW-1:2];
      apply_data   <= w_data;
      apply_strobe <= w_strobe;
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow registers and commit
  // ---------------------------------------------------------------------------

  function automatic logic shadowed(reg_group_e group);
    return group inside {REG_GLOBAL, REG_CLASS, REG_PG, REG_PORT, REG_WRED, REG_CLASS_SHAPER,
                         REG_PORT_SHAPER};
  endfunction

  assign apply_shadow = apply_valid && shadowed(apply_sel.group);
  assign commit       = apply_valid && apply_sel.group == REG_COMMIT && apply_strobe[0]
                      && apply_data[0];

  dtm_control_shadow #(
      .CFG     (CFG),
      .rt_cfg_t(rt_cfg_t)
  ) u_shadow (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (apply_shadow),
      .wr_addr   (apply_addr),
      .wr_data   (apply_data),
      .wr_strobe (apply_strobe),
      .commit    (commit),
      .rd_addr   (stage_addr),
      .rd_word   (shadow_rd_word),
      .cfg       (cfg),
      .cfg_commit(cfg_commit)
  );

  // ---------------------------------------------------------------------------
  // Counters, watermarks, ECC log and group table
  // ---------------------------------------------------------------------------

  logic     [     63:0] port_value;
  logic     [     63:0] queue_value;
  logic     [     31:0] ecc_sbe_count;
  logic     [     31:0] ecc_dbe_count;
  logic                 sbe_seen;
  logic                 dbe_seen;
  logic                 lossless_seen;
  logic                 underrun_seen;
  logic     [CellCountW-1:0] depth_value;
  logic     [CellCountW-1:0] queue_mark_value;
  logic     [CellCountW-1:0] group_mark_value;
  logic     [CellCountW-1:0] headroom_mark_value;
  logic     [CellCountW-1:0] shared_mark;
  logic     [     31:0] log_status;
  logic     [     31:0] log_entry;
  logic                 log_overflow;
  logic                 group_rd_done;
  port_mask_t           group_rd_bitmap;

  reg_sel_t             read_sel;
  reg_sel_t             stage_sel;
  logic                   ar_held;
  logic       [AddrW-1:0] ar_addr;
  logic                   read_start;
  logic                   stage_sample;
  logic                   stage_combine;
  logic                   stage_add;
  logic                   stage_answer;
  logic                   queue_ready;
  logic                   group_wait;
  logic       [DataW-1:0] local_word;
  logic       [DataW-1:0] answer_word;
  logic       [     31:0] captured_high;
  logic     [      3:0] port_counter;
  logic     [      3:0] queue_counter;

  // Counter numbers of the read ports, from the register word
  always_comb begin
    port_counter  = 4'd9;
    queue_counter = 4'd15;
    if (stage_sel.group == REG_PORT_COUNT) begin
      port_counter = (stage_sel.word < 4'd12) ? stage_sel.word >> 1 : stage_sel.word - 4'd6;
    end
    if (stage_sel.word >= 4'd2 && stage_sel.word < 4'd10) begin
      queue_counter = (stage_sel.word - 4'd2) >> 1;
    end else if (stage_sel.word >= 4'd10) begin
      queue_counter = stage_sel.word - 4'd6;
    end
  end

  dtm_control_counters #(
      .CFG         (CFG),
      .port_event_t(port_event_t),
      .adm_event_t (adm_event_t),
      .ecc_report_t(ecc_report_t)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_event     (rx_event),
      .tx_event     (tx_event),
      .adm_event    (adm_event),
      .ecc_report   (ecc_report),
      .rd_sample    (stage_sample),
      .rd_port      (PortW'(stage_sel.group == REG_LOSSLESS_DROP ? stage_sel.index[IndexW-1:3]
                                                                  : stage_sel.index)),
      .rd_pg        (stage_sel.index[dtm_pkg::PG_W-1:0]),
      .rd_counter   (port_counter),
      .rd_value     (port_value),
      .ecc_sbe_count(ecc_sbe_count),
      .ecc_dbe_count(ecc_dbe_count),
      .sbe_seen     (sbe_seen),
      .dbe_seen     (dbe_seen),
      .lossless_seen(lossless_seen),
      .underrun_seen(underrun_seen)
  );

  dtm_control_queue_counters #(
      .CFG        (CFG),
      .adm_event_t(adm_event_t),
      .desc_t     (desc_t),
      .enq_req_t  (enq_req_t),
      .port_mask_t(port_mask_t)
  ) u_queue_counters (
      .clk           (clk),
      .rst_n         (rst_n),
      .stream_valid  (stream_valid),
      .stream_head   (stream_head),
      .stream_ack    (stream_ack),
      .deq_desc_valid(deq_desc_valid),
      .deq_desc      (deq_desc),
      .adm_event     (adm_event),
      .rd_start      (read_start && read_sel.group == REG_QUEUE),
      .rd_ready      (queue_ready),
      .rd_queue      (QueueW'(read_sel.index)),
      .rd_counter    (queue_counter),
      .rd_value      (queue_value)
  );

  dtm_control_watermarks #(
      .CFG       (CFG),
      .pg_usage_t(pg_usage_t)
  ) u_watermarks (
      .clk             (clk),
      .rst_n           (rst_n),
      .queue_cells     (queue_cells),
      .pg_usage        (pg_usage),
      .shared_used     (shared_used),
      .reset_queue     (apply_valid && apply_sel.group == REG_QUEUE && apply_sel.word == 4'd1),
      .reset_group     (apply_valid && apply_sel.group == REG_GROUP_MARK),
      .reset_headroom  (apply_valid && apply_sel.group == REG_HEADROOM_MARK),
      .reset_shared    (apply_valid && apply_sel.group == REG_SHARED_MARK),
      .reset_index     (QueueW'(apply_sel.index)),
      .rd_index        (QueueW'(stage_sel.index)),
      .rd_depth        (depth_value),
      .rd_queue_mark   (queue_mark_value),
      .rd_group_mark   (group_mark_value),
      .rd_headroom_mark(headroom_mark_value),
      .shared_mark     (shared_mark)
  );

  dtm_control_ecc_log #(
      .CFG         (CFG),
      .ecc_report_t(ecc_report_t)
  ) u_ecc_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .ecc_report(ecc_report),
      .pop       (apply_valid && apply_sel.group == REG_ECC_LOG_POP),
      .status    (log_status),
      .entry     (log_entry),
      .overflow  (log_overflow)
  );

  dtm_control_group #(
      .CFG        (CFG),
      .gt_req_t   (gt_req_t),
      .port_mask_t(port_mask_t)
  ) u_group (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_start    (read_start && read_sel.group == REG_GROUP),
      .rd_index    (GroupW'(read_sel.index)),
      .rd_done     (group_rd_done),
      .rd_bitmap   (group_rd_bitmap),
      .wr_start    (write_fire && write_sel.group == REG_GROUP),
      .wr_index    (GroupW'(write_sel.index)),
      .wr_data     (w_data),
      .wr_strobe   (w_strobe),
      .wr_done     (group_wr_done),
      .gt_req_valid(gt_req_valid),
      .gt_req      (gt_req),
      .gt_rsp_valid(gt_rsp_valid),
      .gt_rsp      (gt_rsp)
  );

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------

  logic [IntBits-1:0] int_status;
  logic [IntBits-1:0] int_enable;
  logic [IntBits-1:0] int_set;
  logic [IntBits-1:0] int_clear;

  // A new event wins over a clear of the same bit in the same cycle
  assign int_set = {log_overflow, underrun_seen, lossless_seen, dbe_seen, sbe_seen};
  assign int_clear = (apply_valid && apply_sel.group == REG_INT_STATUS && apply_strobe[0])
                   ? apply_data[IntBits-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status <= '0;
      int_enable <= '0;
      irq        <= 1'b0;
    end else begin
      int_status <= (int_status & ~int_clear) | int_set;
      if (apply_valid && apply_sel.group == REG_INT_ENABLE) begin
        int_enable <= IntBits'(merge_bytes(DataW'(int_enable), apply_data, apply_strobe));
      end
      irq <= |(int_status & int_enable);
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------

  // Stages after the address: decode, sample (local registers and the first
  // stage of the counter read ports), counter combine, counter add, answer. A
  // group table read waits for the replicator instead.

  // A queue counter read waits in decode while the queue counters refuse it,
  // to keep their sweep slot.
  assign s_axil_arready = ready_rst_n && !ar_held && !stage_sample && !stage_combine && !stage_add
                        && !stage_answer && !group_wait && !s_axil_rvalid;
  assign read_start     = ar_held && (read_sel.group != REG_QUEUE || queue_ready);
  assign read_sel       = decode(ar_addr);

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr <= s_axil_araddr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held       <= 1'b0;
      stage_sample  <= 1'b0;
      stage_combine <= 1'b0;
      stage_add     <= 1'b0;
      stage_answer  <= 1'b0;
      group_wait    <= 1'b0;
      stage_sel     <= '{group: REG_NONE, index: '0, word: '0};
      stage_addr    <= '0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held <= 1'b1;
      end
      if (read_start) begin
        ar_held    <= 1'b0;
        stage_sel  <= read_sel;
        stage_addr <= ar_addr[AddrW-1:2];
      end
      stage_sample  <= read_start && read_sel.group != REG_GROUP;
      stage_combine <= stage_sample;
      stage_add     <= stage_combine;
      stage_answer  <= stage_add;
      if (read_start && read_sel.group == REG_GROUP) begin
        group_wait <= 1'b1;
      end else if (group_rd_done) begin
        group_wait <= 1'b0;
      end
    end
  end

  // Local registers are sampled once, in the cycle a same-cycle write is
  // still pending. The shadow block samples its word in the same cycle and
  // gives it one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_word <= '0;
    end else if (stage_sample) begin
      case (stage_sel.group)
        REG_ID:             local_word <= IdValue;
        REG_BUILD:          local_word <= BuildValue;
        REG_INT_STATUS:     local_word <= DataW'(int_status);
        REG_INT_ENABLE:     local_word <= DataW'(int_enable);
        REG_FREE_CELLS:     local_word <= DataW'(free_cells);
        REG_ECC_SBE:        local_word <= ecc_sbe_count;
        REG_ECC_DBE:        local_word <= ecc_dbe_count;
        REG_ECC_LOG_STATUS: local_word <= log_status;
        REG_ECC_LOG_ENTRY:  local_word <= log_entry;
        REG_SHARED_MARK:    local_word <= DataW'(shared_mark);
        default:            local_word <= '0;
      endcase
    end else if (stage_combine && shadowed(stage_sel.group)) begin
      local_word <= shadow_rd_word;
    end
  end

  always_comb begin
    answer_word = local_word;
    case (stage_sel.group)
      REG_PORT_COUNT: begin
        answer_word = (stage_sel.word < 4'd12 && stage_sel.word[0]) ? captured_high
                                                                     : port_value[31:0];
      end
      REG_QUEUE: begin
        case (stage_sel.word)
          4'd0:                      answer_word = DataW'(depth_value);
          4'd1:                      answer_word = DataW'(queue_mark_value);
          4'd3, 4'd5, 4'd7, 4'd9:    answer_word = captured_high;
          default:                   answer_word = queue_value[31:0];
        endcase
      end
      REG_GROUP_MARK:    answer_word = DataW'(group_mark_value);
      REG_HEADROOM_MARK: answer_word = DataW'(headroom_mark_value);
      REG_LOSSLESS_DROP: answer_word = port_value[31:0];
      REG_NONE:          answer_word = '0;
      default:           ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= RespOkay;
      s_axil_rdata  <= '0;
      captured_high <= '0;
    end else begin
      if (stage_answer) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rresp  <= (stage_sel.group == REG_NONE) ? RespSlverr : RespOkay;
        s_axil_rdata  <= answer_word;
        // A low-word read captures the whole 64-bit counter
        if (stage_sel.group == REG_PORT_COUNT && stage_sel.word < 4'd12 && !stage_sel.word[0]) begin
          captured_high <= port_value[63:32];
        end
        if (stage_sel.group == REG_QUEUE && stage_sel.word inside {4'd2, 4'd4, 4'd6, 4'd8}) begin
          captured_high <= queue_value[63:32];
        end
      end else if (group_wait && group_rd_done) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rresp  <= RespOkay;
        s_axil_rdata  <= DataW'(group_rd_bitmap);
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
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
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid || write_busy |-> !aw_held && !w_held)
  else $error("second write accepted before the response");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ar_held, stage_sample, stage_combine, stage_add, stage_answer, group_wait, s_axil_rvalid}
  ))
  else $error("second read accepted before the response");

  a_slverr_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rresp == RespSlverr |-> s_axil_rdata == '0)
  else $error("error response with nonzero data");

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(int_status & int_enable)))
  else $error("interrupt does not follow status and enable");

  a_group_read_time :
  assert property (@(posedge clk) disable iff (!rst_n) group_wait |-> ##[0:14] group_rd_done)
  else $error("group table read not answered in time");
`endif

endmodule
