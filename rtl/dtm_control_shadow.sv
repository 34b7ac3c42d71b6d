// =============================================================================
// dtm_control_shadow.sv : shadow registers and the active configuration
// =============================================================================

module dtm_control_shadow #(
    parameter  dtm_pkg::cfg_t CFG        = dtm_pkg::FULL_CFG,
    parameter  type           rt_cfg_t   = logic,
    localparam int unsigned   AddrW      = dtm_pkg::AXIL_ADDR_W,
    localparam int unsigned   DataW      = dtm_pkg::AXIL_DATA_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             wr_valid,
    input  logic [AddrW-1:2] wr_addr,
    input  logic [DataW-1:0] wr_data,
    input  logic [      3:0] wr_strobe,
    input  logic             commit,
    input  logic [AddrW-1:2] rd_addr,
    output logic [DataW-1:0] rd_word,
    output rt_cfg_t          cfg,
    output logic             cfg_commit
);

  localparam int unsigned Ports = CFG.ports;
  localparam int unsigned Classes = dtm_pkg::CLASSES;
  localparam int unsigned Pgs = dtm_pkg::PGS;
  localparam int unsigned PortW = dtm_pkg::port_w(CFG);
  localparam int unsigned CellCountW = dtm_pkg::cell_count_w(CFG);
  localparam int unsigned RateW = dtm_pkg::RATE_W;
  localparam int unsigned BurstW = dtm_pkg::BURST_W;
  localparam int unsigned WredW = dtm_pkg::WRED_W;
  localparam int unsigned IndexW = 7;
  localparam int unsigned WordW = 4;
  localparam int unsigned SharedW = 17;

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------

  // Buffer shares scale with the cells per port, so the reduced build divides
  // its buffer as the full build does. The guard follows the largest frame and
  // the headroom the link delay, so neither is scaled.
  localparam int unsigned TotalCells = dtm_pkg::total_cells(CFG);
  localparam int unsigned GuardCells = dtm_pkg::guard_cells(CFG);
  localparam int unsigned PortCells = TotalCells / Ports;
  localparam int unsigned FullPortCells =
      dtm_pkg::total_cells(dtm_pkg::FULL_CFG) / dtm_pkg::FULL_CFG.ports;
  localparam int unsigned PgMinReset = 16 * PortCells / FullPortCells;
  localparam int unsigned MinCells = Pgs * PgMinReset * Ports;
  localparam int unsigned SharedSizeReset = TotalCells - GuardCells - MinCells;
  localparam int unsigned LaneDescs = CFG.slice_lanes * (CFG.lane_descs - 16);
  localparam int unsigned ReserveByPorts = 614 * Ports;
  localparam int unsigned ReserveByPool = 3 * LaneDescs / 4;
  localparam int unsigned DescReserveReset = (ReserveByPorts < ReserveByPool) ? ReserveByPorts
                                                                              : ReserveByPool;
  localparam int unsigned SliceDescReset = LaneDescs - DescReserveReset;
  localparam int unsigned PortDescReset = SliceDescReset / 2;
  localparam int unsigned XonHystReset = 32;
  localparam int unsigned EgrCfgReset = 'h33;
  localparam int unsigned WredWeightReset = 4;
  localparam int unsigned QuantumReset = 2048;
  localparam int unsigned QueueDtReset = 1;
  localparam int unsigned PgDtReset = 1;
  localparam int unsigned PgXoffReset = 1024 * PortCells / FullPortCells;
  localparam int unsigned PgHeadroomReset = 420;
  localparam int unsigned PortCtStartReset = 2;
  localparam int unsigned BurstReset = 16384;

  // ---------------------------------------------------------------------------
  // Shadow register layout
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [SharedW-1:0]                      shared_size;
    logic [15:0]                             slice_desc_limit;
    logic [15:0]                             xon_hyst;
    logic [7:0]                              egr_cfg;
    logic [3:0]                              wred_weight;
    logic [15:0]                             desc_reserve;
    logic [15:0]                             port_desc_limit;
    logic [Classes-1:0][2:0]                 class_cfg;
    logic [Classes-1:0][15:0]                quantum;
    logic [Classes-1:0][2:0]                 queue_dt;
    logic [Pgs-1:0][15:0]                    pg_min;
    logic [Pgs-1:0][2:0]                     pg_dt;
    logic [Pgs-1:0][15:0]                    pg_xoff;
    logic [Pgs-1:0][15:0]                    pg_headroom;
    logic [Ports-1:0][1:0]                   port_speed;
    logic [Ports-1:0][Ports-1:0]             port_ct;
    logic [Ports-1:0][6:0]                   port_ct_start;
    logic [Classes-1:0][WredW-1:0]           wred_min;
    logic [Classes-1:0][WredW-1:0]           wred_max;
    logic [Classes-1:0][WredW-1:0]           wred_slope;
    logic [Ports-1:0][Classes-1:0][RateW-1:0]  class_max_rate;
    logic [Ports-1:0][Classes-1:0][BurstW-1:0] class_max_burst;
    logic [Ports-1:0][Classes-1:0][RateW-1:0]  class_min_rate;
    logic [Ports-1:0][Classes-1:0][BurstW-1:0] class_min_burst;
    logic [Ports-1:0][RateW-1:0]             port_max_rate;
    logic [Ports-1:0][BurstW-1:0]            port_max_burst;
    logic [Ports-1:0][RateW-1:0]             port_min_rate;
    logic [Ports-1:0][BurstW-1:0]            port_min_burst;
  } regs_t;

  localparam regs_t RegsReset = '{
      shared_size: SharedW'(SharedSizeReset),
      slice_desc_limit: 16'(SliceDescReset),
      xon_hyst: 16'(XonHystReset),
      egr_cfg: 8'(EgrCfgReset),
      wred_weight: 4'(WredWeightReset),
      desc_reserve: 16'(DescReserveReset),
      port_desc_limit: 16'(PortDescReset),
      class_cfg: '0,
      quantum: {Classes{16'(QuantumReset)}},
      queue_dt: {Classes{3'(QueueDtReset)}},
      pg_min: {Pgs{16'(PgMinReset)}},
      pg_dt: {Pgs{3'(PgDtReset)}},
      pg_xoff: {Pgs{16'(PgXoffReset)}},
      pg_headroom: {Pgs{16'(PgHeadroomReset)}},
      port_speed: '0,
      port_ct: '0,
      port_ct_start: {Ports{7'(PortCtStartReset)}},
      wred_min: '0,
      wred_max: '0,
      wred_slope: '0,
      class_max_rate: '0,
      class_max_burst: {(Ports * Classes) {BurstW'(BurstReset)}},
      class_min_rate: '0,
      class_min_burst: {(Ports * Classes) {BurstW'(BurstReset)}},
      port_max_rate: '0,
      port_max_burst: {Ports{BurstW'(BurstReset)}},
      port_min_rate: '0,
      port_min_burst: {Ports{BurstW'(BurstReset)}}
  };


  // ---------------------------------------------------------------------------
  // Register of an address
  // ---------------------------------------------------------------------------

  // Only addresses that the control decode maps to a shadow register reach
  // this module, so the fields are taken without range checks.
  typedef enum logic [2:0] {
    SHADOW_GLOBAL,
    SHADOW_CLASS,
    SHADOW_PG,
    SHADOW_PORT,
    SHADOW_WRED,
    SHADOW_CLASS_SHAPER,
    SHADOW_PORT_SHAPER
  } shadow_group_e;

  typedef struct packed {
    shadow_group_e     group;
    logic [IndexW-1:0] index;
    logic [WordW-1:0]  word;
  } shadow_sel_t;

  function automatic shadow_sel_t locate(logic [AddrW-1:2] addr);
    shadow_sel_t sel;
    sel = '{group: SHADOW_GLOBAL, index: '0, word: WordW'(addr[4:2])};
    if (addr[15:12] == 4'hC) begin
      if (addr[7]) begin
        sel = '{group: SHADOW_PORT_SHAPER, index: IndexW'(addr[11:8]), word: WordW'(addr[3:2])};
      end else begin
        sel = '{group: SHADOW_CLASS_SHAPER, index: IndexW'({addr[11:8], addr[6:4]}),
                word: WordW'(addr[3:2])};
      end
    end else begin
      case (addr[10:8])
        3'd1:    sel = '{group: SHADOW_CLASS, index: IndexW'(addr[6:4]), word: WordW'(addr[3:2])};
        3'd2:    sel = '{group: SHADOW_PG, index: IndexW'(addr[6:4]), word: WordW'(addr[3:2])};
        3'd4:    sel = '{group: SHADOW_PORT, index: IndexW'(addr[7:4]), word: WordW'(addr[3:2])};
        3'd6:    sel = '{group: SHADOW_WRED, index: IndexW'(addr[6:4]), word: WordW'(addr[3:2])};
        default: ;
      endcase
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
  // Register words
  // ---------------------------------------------------------------------------

  function automatic logic [DataW-1:0] shadow_word(regs_t r, shadow_sel_t sel);
    logic [      2:0] entry;
    logic [PortW-1:0] port;
    logic [DataW-1:0] word;
    entry = sel.index[2:0];
    port  = PortW'(sel.group == SHADOW_CLASS_SHAPER ? sel.index[IndexW-1:3] : sel.index);
    word  = '0;
    case (sel.group)
      SHADOW_GLOBAL: begin
        case (sel.word)
          4'd0:    word = DataW'(r.shared_size);
          4'd1:    word = DataW'(r.slice_desc_limit);
          4'd2:    word = DataW'(r.xon_hyst);
          4'd3:    word = DataW'(r.egr_cfg);
          4'd4:    word = DataW'(r.wred_weight);
          4'd5:    word = DataW'(r.desc_reserve);
          default: word = DataW'(r.port_desc_limit);
        endcase
      end
      SHADOW_CLASS: begin
        case (sel.word)
          4'd0:    word = DataW'(r.class_cfg[entry]);
          4'd1:    word = DataW'(r.quantum[entry]);
          default: word = DataW'(r.queue_dt[entry]);
        endcase
      end
      SHADOW_PG: begin
        case (sel.word)
          4'd0:    word = DataW'(r.pg_min[entry]);
          4'd1:    word = DataW'(r.pg_dt[entry]);
          4'd2:    word = DataW'(r.pg_xoff[entry]);
          default: word = DataW'(r.pg_headroom[entry]);
        endcase
      end
      SHADOW_PORT: begin
        case (sel.word)
          4'd0:    word = DataW'(r.port_speed[port]);
          4'd1:    word = DataW'(r.port_ct[port]);
          default: word = DataW'(r.port_ct_start[port]);
        endcase
      end
      SHADOW_WRED: begin
        case (sel.word)
          4'd0:    word = DataW'(r.wred_min[entry]);
          4'd1:    word = DataW'(r.wred_max[entry]);
          default: word = DataW'(r.wred_slope[entry]);
        endcase
      end
      SHADOW_CLASS_SHAPER: begin
        case (sel.word)
          4'd0:    word = DataW'(r.class_max_rate[port][entry]);
          4'd1:    word = DataW'(r.class_max_burst[port][entry]);
          4'd2:    word = DataW'(r.class_min_rate[port][entry]);
          default: word = DataW'(r.class_min_burst[port][entry]);
        endcase
      end
      SHADOW_PORT_SHAPER: begin
        case (sel.word)
          4'd0:    word = DataW'(r.port_max_rate[port]);
          4'd1:    word = DataW'(r.port_max_burst[port]);
          4'd2:    word = DataW'(r.port_min_rate[port]);
          default: word = DataW'(r.port_min_burst[port]);
        endcase
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Local reset
  // ---------------------------------------------------------------------------

  // The shadow's flops take their reset from one flop of their own, released a
  // cycle after rst_n, because rst_n fanned out to every configuration flop
  // missed recovery with the input budget of a layout cut at these ports. The
  // earliest write or commit arrives two cycles after the block leaves reset.
  logic local_rst_n;

  dtm_reset_sync #(
      .STAGES(1)
  ) u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(local_rst_n),
      .rst_copy_n()
  );

  // ---------------------------------------------------------------------------
  // Shadow registers and commit
  // ---------------------------------------------------------------------------

  regs_t                   regs;
  shadow_sel_t             write_sel;

  assign write_sel = locate(wr_addr);

  // The read word is registered here, so that a layout cut at these ports
  // leaves the whole register select on this side of the cut.
  always_ff @(posedge clk) begin
    rd_word <= shadow_word(regs, locate(rd_addr));
  end

  // Every field merges the written bytes into its own value under its own
  // select, so a write needs no read of the register it changes.
  function automatic logic [DataW-1:0] merged(logic [DataW-1:0] old);
    return merge_bytes(old, wr_data, wr_strobe);
  endfunction

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      regs <= RegsReset;
    end else if (wr_valid) begin
      logic [      2:0] entry;
      logic [PortW-1:0] port;
      entry = write_sel.index[2:0];
      port  = PortW'(write_sel.group == SHADOW_CLASS_SHAPER ? write_sel.index[IndexW-1:3]
                                                          : write_sel.index);
      case (write_sel.group)
        SHADOW_GLOBAL: begin
          case (write_sel.word)
            4'd0:    regs.shared_size <= SharedW'(merged(DataW'(regs.shared_size)));
            4'd1:    regs.slice_desc_limit <= 16'(merged(DataW'(regs.slice_desc_limit)));
            4'd2:    regs.xon_hyst <= 16'(merged(DataW'(regs.xon_hyst)));
            4'd3:    regs.egr_cfg <= 8'(merged(DataW'(regs.egr_cfg)));
            4'd4:    regs.wred_weight <= 4'(merged(DataW'(regs.wred_weight)));
            4'd5:    regs.desc_reserve <= 16'(merged(DataW'(regs.desc_reserve)));
            default: regs.port_desc_limit <= 16'(merged(DataW'(regs.port_desc_limit)));
          endcase
        end
        SHADOW_CLASS: begin
          for (int c = 0; c < Classes; c++) begin
            if (entry == 3'(c)) begin
              case (write_sel.word)
                4'd0:    regs.class_cfg[c] <= 3'(merged(DataW'(regs.class_cfg[c])));
                4'd1:    regs.quantum[c] <= 16'(merged(DataW'(regs.quantum[c])));
                default: regs.queue_dt[c] <= 3'(merged(DataW'(regs.queue_dt[c])));
              endcase
            end
          end
        end
        SHADOW_PG: begin
          for (int g = 0; g < Pgs; g++) begin
            if (entry == 3'(g)) begin
              case (write_sel.word)
                4'd0:    regs.pg_min[g] <= 16'(merged(DataW'(regs.pg_min[g])));
                4'd1:    regs.pg_dt[g] <= 3'(merged(DataW'(regs.pg_dt[g])));
                4'd2:    regs.pg_xoff[g] <= 16'(merged(DataW'(regs.pg_xoff[g])));
                default: regs.pg_headroom[g] <= 16'(merged(DataW'(regs.pg_headroom[g])));
              endcase
            end
          end
        end
        SHADOW_PORT: begin
          for (int p = 0; p < Ports; p++) begin
            if (port == PortW'(p)) begin
              case (write_sel.word)
                4'd0:    regs.port_speed[p] <= 2'(merged(DataW'(regs.port_speed[p])));
                4'd1:    regs.port_ct[p] <= Ports'(merged(DataW'(regs.port_ct[p])));
                default: regs.port_ct_start[p] <= 7'(merged(DataW'(regs.port_ct_start[p])));
              endcase
            end
          end
        end
        SHADOW_WRED: begin
          for (int c = 0; c < Classes; c++) begin
            if (entry == 3'(c)) begin
              case (write_sel.word)
                4'd0:    regs.wred_min[c] <= WredW'(merged(DataW'(regs.wred_min[c])));
                4'd1:    regs.wred_max[c] <= WredW'(merged(DataW'(regs.wred_max[c])));
                default: regs.wred_slope[c] <= WredW'(merged(DataW'(regs.wred_slope[c])));
              endcase
            end
          end
        end
        SHADOW_CLASS_SHAPER: begin
          for (int p = 0; p < Ports; p++) begin
            for (int c = 0; c < Classes; c++) begin
              if (port == PortW'(p) && entry == 3'(c)) begin
                case (write_sel.word)
                  4'd0: begin
                    regs.class_max_rate[p][c] <= RateW'(merged(DataW'(regs.class_max_rate[p][c])));
                  end
                  4'd1: begin
                    regs.class_max_burst[p][c] <=
                        BurstW'(merged(DataW'(regs.class_max_burst[p][c])));
                  end
                  4'd2: begin
                    regs.class_min_rate[p][c] <= RateW'(merged(DataW'(regs.class_min_rate[p][c])));
                  end
                  default: begin
                    regs.class_min_burst[p][c] <=
                        BurstW'(merged(DataW'(regs.class_min_burst[p][c])));
                  end
                endcase
              end
            end
          end
        end
        SHADOW_PORT_SHAPER: begin
          for (int p = 0; p < Ports; p++) begin
            if (port == PortW'(p)) begin
              case (write_sel.word)
                4'd0:    regs.port_max_rate[p] <= RateW'(merged(DataW'(regs.port_max_rate[p])));
                4'd1:    regs.port_max_burst[p] <= BurstW'(merged(DataW'(regs.port_max_burst[p])));
                4'd2:    regs.port_min_rate[p] <= RateW'(merged(DataW'(regs.port_min_rate[p])));
                default: regs.port_min_burst[p] <= BurstW'(merged(DataW'(regs.port_min_burst[p])));
              endcase
            end
          end
        end
        default: ;
      endcase
    end
  end

  function automatic rt_cfg_t to_cfg(regs_t r);
    rt_cfg_t result;
    for (int p = 0; p < Ports; p++) begin
      result.port_speed[p]     = r.port_speed[p];
      result.pair_ct[p]        = r.port_ct[p];
      result.ct_start[p]       = r.port_ct_start[p];
      result.class_max_rate[p] = r.class_max_rate[p];
      result.class_max_burst[p] = r.class_max_burst[p];
      result.class_min_rate[p] = r.class_min_rate[p];
      result.class_min_burst[p] = r.class_min_burst[p];
      result.port_max_rate[p]  = r.port_max_rate[p];
      result.port_max_burst[p] = r.port_max_burst[p];
      result.port_min_rate[p]  = r.port_min_rate[p];
      result.port_min_burst[p] = r.port_min_burst[p];
    end
    for (int c = 0; c < Classes; c++) begin
      result.class_lossless[c] = r.class_cfg[c][0];
      result.class_strict[c]   = r.class_cfg[c][1];
      result.class_ecn[c]      = r.class_cfg[c][2];
      result.class_quantum[c]  = r.quantum[c];
      result.queue_dt_shift[c] = r.queue_dt[c];
      result.wred_min[c]       = r.wred_min[c];
      result.wred_max[c]       = r.wred_max[c];
      result.wred_slope[c]     = r.wred_slope[c];
    end
    for (int g = 0; g < Pgs; g++) begin
      result.pg_min[g]      = r.pg_min[g];
      result.pg_dt_shift[g] = r.pg_dt[g];
      result.pg_xoff[g]     = r.pg_xoff[g];
      result.pg_headroom[g] = r.pg_headroom[g];
    end
    result.xon_hyst         = r.xon_hyst;
    // A pool larger than the buffer is clamped rather than truncated
    result.shared_size      = (r.shared_size > SharedW'({CellCountW{1'b1}}))
                            ? '1 : CellCountW'(r.shared_size);
    result.slice_desc_limit = r.slice_desc_limit;
    result.port_desc_limit  = r.port_desc_limit;
    result.desc_reserve     = r.desc_reserve;
    result.wred_weight      = r.wred_weight;
    result.egr_low_mark     = r.egr_cfg[3:0];
    result.egr_start        = r.egr_cfg[7:4];
    return result;
  endfunction

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      cfg        <= to_cfg(RegsReset);
      cfg_commit <= 1'b0;
    end else begin
      cfg_commit <= commit;
      if (commit) begin
        cfg <= to_cfg(regs);
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_commit_copies :
  assert property (@(posedge clk) disable iff (!local_rst_n) cfg_commit |-> cfg == to_cfg(regs))
  else $error("active configuration differs from the shadow copy after a commit");

  a_cfg_held :
  assert property (@(posedge clk) disable iff (!local_rst_n) !cfg_commit |-> $stable(cfg))
  else $error("active configuration changed without a commit");

  a_no_write_at_commit :
  assert property (@(posedge clk) disable iff (!local_rst_n) !(commit && wr_valid))
  else $error("shadow write in the cycle of a commit");

  a_no_access_in_local_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !local_rst_n |-> !(wr_valid || commit))
  else $error("shadow write or commit before the shadow left its reset");
`endif

endmodule
