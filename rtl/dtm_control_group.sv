// =============================================================================
// dtm_control_group.sv : multicast group table accesses
// =============================================================================

module dtm_control_group #(
    parameter  dtm_pkg::cfg_t CFG         = dtm_pkg::FULL_CFG,
    parameter  type           gt_req_t    = logic,
    parameter  type           port_mask_t = logic,
    localparam int unsigned   Ports       = CFG.ports,
    localparam int unsigned   GroupW      = dtm_pkg::group_w(CFG)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   rd_start,
    input  logic      [GroupW-1:0] rd_index,
    output logic                   rd_done,
    output port_mask_t             rd_bitmap,
    input  logic                   wr_start,
    input  logic      [GroupW-1:0] wr_index,
    input  logic      [      31:0] wr_data,
    input  logic      [       3:0] wr_strobe,
    output logic                   wr_done,
    output logic                   gt_req_valid,
    output gt_req_t                gt_req,
    input  logic                   gt_rsp_valid,
    input  port_mask_t             gt_rsp
);

  localparam int unsigned Bytes = (Ports + 7) / 8;

  if (Bytes > 4) begin : g_width_check
    $error("group bitmap wider than a register");
  end

  // A write is answered only after the replicator has applied it, so frames
  // accepted after the write response see the new entry.
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  typedef enum logic [2:0] {
    WRITE_IDLE,
    WRITE_FETCH,
    WRITE_MERGE,
    WRITE_STORE,
    WRITE_SETTLE
  } write_state_e;

  typedef enum logic {
    READ_IDLE,
    READ_WAIT
  } read_state_e;

  write_state_e              write_state;
  read_state_e               read_state;
  logic         [GroupW-1:0] write_index;
  port_mask_t                write_bitmap;
  port_mask_t                write_keep;
  logic         [SettleW-1:0] settle;
  logic                      issue_read;
  logic                      issue_fetch;
  logic                      issue_store;
  logic         [       1:0] owner;
  logic         [       1:0] owner_count;
  logic                      answer_read;
  logic                      answer_fetch;

  // ---------------------------------------------------------------------------
  // Byte strobes of the bitmap
  // ---------------------------------------------------------------------------

  function automatic port_mask_t strobe_mask(logic [3:0] strobe);
    port_mask_t mask;
    for (int p = 0; p < Ports; p++) begin
      mask[p] = strobe[p/8];
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Request slot: reads of the read channel first
  // ---------------------------------------------------------------------------

  assign issue_read  = rd_start;
  assign issue_fetch = write_state == WRITE_FETCH && !issue_read;
  assign issue_store = write_state == WRITE_STORE && !issue_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gt_req_valid <= 1'b0;
      gt_req       <= '0;
    end else begin
      gt_req_valid <= issue_read || issue_fetch || issue_store;
      if (issue_read) begin
        gt_req <= '{write: 1'b0, index: rd_index, bitmap: '0};
      end else if (issue_fetch) begin
        gt_req <= '{write: 1'b0, index: write_index, bitmap: '0};
      end else if (issue_store) begin
        gt_req <= '{write: 1'b1, index: write_index, bitmap: write_bitmap};
      end
    end
  end

  // Answers come back in request order. Bit 0 of the owner queue is the
  // oldest read, set for a fetch of the write channel.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner       <= '0;
      owner_count <= '0;
    end else begin
      logic [1:0] shifted;
      logic [1:0] count;
      shifted = gt_rsp_valid ? {1'b0, owner[1]} : owner;
      count   = owner_count - 2'(gt_rsp_valid);
      if (issue_read || issue_fetch) begin
        shifted[count[0]] = issue_fetch;
        count             = count + 1'b1;
      end
      owner       <= shifted;
      owner_count <= count;
    end
  end

  assign answer_read  = gt_rsp_valid && !owner[0];
  assign answer_fetch = gt_rsp_valid && owner[0];

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------

  // The answer is passed on in its own cycle to keep the access within 16
  // cycles of the read address.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state <= READ_IDLE;
    end else if (rd_start) begin
      read_state <= READ_WAIT;
    end else if (answer_read) begin
      read_state <= READ_IDLE;
    end
  end

  assign rd_done   = answer_read;
  assign rd_bitmap = gt_rsp;

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------

  // Bytes without strobe keep the stored bits, which needs a fetch first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_state  <= WRITE_IDLE;
      write_index  <= '0;
      write_bitmap <= '0;
      write_keep   <= '0;
      settle       <= '0;
      wr_done      <= 1'b0;
    end else begin
      wr_done <= 1'b0;
      case (write_state)
        WRITE_IDLE: begin
          if (wr_start) begin
            write_index  <= wr_index;
            write_bitmap <= Ports'(wr_data) & strobe_mask(wr_strobe);
            write_keep   <= ~strobe_mask(wr_strobe);
            if (strobe_mask(wr_strobe) == '0) begin
              wr_done <= 1'b1;
            end else if (strobe_mask(wr_strobe) == '1) begin
              write_state <= WRITE_STORE;
            end else begin
              write_state <= WRITE_FETCH;
            end
          end
        end
        WRITE_FETCH: begin
          if (issue_fetch) begin
            write_state <= WRITE_MERGE;
          end
        end
        WRITE_MERGE: begin
          if (answer_fetch) begin
            write_bitmap <= write_bitmap | (gt_rsp & write_keep);
            write_state  <= WRITE_STORE;
          end
        end
        WRITE_STORE: begin
          if (issue_store) begin
            write_state <= WRITE_SETTLE;
            settle      <= SettleW'(SettleCycles);
          end
        end
        default: begin
          settle <= settle - 1'b1;
          if (settle == SettleW'(1)) begin
            write_state <= WRITE_IDLE;
            wr_done     <= 1'b1;
          end
        end
      endcase
    end
  end

  logic unused_data;
  assign unused_data = ^wr_data;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_read |-> read_state == READ_WAIT)
  else $error("group table answer for no read");

  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) gt_rsp_valid |-> owner_count != '0)
  else $error("group table answer without a read");

  a_owner_bound :
  assert property (@(posedge clk) disable iff (!rst_n) owner_count <= 2'd2)
  else $error("more than two group table reads outstanding");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_start |-> read_state == READ_IDLE) and (wr_start |-> write_state == WRITE_IDLE))
  else $error("group table access started while busy");
`endif

endmodule
