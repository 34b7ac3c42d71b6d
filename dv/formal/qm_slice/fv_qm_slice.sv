// =============================================================================
// fv_qm_slice.sv : formal wrapper of a queue manager slice
// =============================================================================

module fv_qm_slice (
    input logic         clk,
    input logic [255:0] free_bits
);

  localparam dtm_pkg::cfg_t CFG = '{
      ports: 2,
      banks: 2,
      bank_rows: 4,
      mc_groups: 4,
      slice_lanes: 4,
      lane_descs: 2
  };
  import dtm_pkg::*;
  `include "dtm_types.svh"

  // Watch marks. Packet A and packet B are chosen by the environment, each at
  // most once, so every pair of packets of a queue is checked in some trace.
  typedef enum logic [1:0] {
    MARK_NONE = 2'd0,
    MARK_A    = 2'd1,
    MARK_B    = 2'd2
  } mark_e;

  // The slice reads only the class and length of a descriptor
  typedef struct packed {
    mark_e              mark;
    logic [CLASS_W-1:0] tc;
    logic               len;
  } fv_desc_t;

  typedef struct packed {
    fv_desc_t   desc;
    port_mask_t targets;
  } fv_enq_t;

  // ===========================================================================
  // Reset and unit
  // ===========================================================================

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  logic    [Ports-1:0]              any_stream_valid;
  fv_enq_t [Ports-1:0]              any_stream_head;
  logic    [      1:0]              any_deq_valid;
  logic    [      1:0][CLASS_W-1:0] any_deq_tc;

  localparam int unsigned FreeUsed = $bits(
      any_stream_valid
  ) + $bits(
      any_stream_head
  ) + $bits(
      any_deq_valid
  ) + $bits(
      any_deq_tc
  );

  if (FreeUsed > $bits(free_bits)) begin : g_free_check
    $error("free input vector too narrow");
  end

  assign {any_stream_valid, any_stream_head, any_deq_valid, any_deq_tc} = free_bits[FreeUsed-1:0];

  logic                              stream_valid  [Ports];
  fv_enq_t                           stream_head   [Ports];
  logic     [        1:0]            stream_ack    [Ports];
  logic     [CLASSES-1:0]            q_ready       [    2];
  logic     [CLASSES-1:0][LEN_W-1:0] q_len         [    2];
  logic                              deq_valid     [    2];
  logic     [CLASS_W-1:0]            deq_tc        [    2];
  logic                              deq_desc_valid[    2];
  fv_desc_t                          deq_desc      [    2];

  always_comb begin
    for (int s = 0; s < Ports; s++) begin
      stream_valid[s] = any_stream_valid[s];
      stream_head[s]  = any_stream_head[s];
    end
    for (int k = 0; k < 2; k++) begin
      deq_valid[k] = any_deq_valid[k];
      deq_tc[k]    = any_deq_tc[k];
    end
  end

  dtm_qm_slice #(
      .CFG      (CFG),
      .SLICE    (0),
      .enq_req_t(fv_enq_t),
      .desc_t   (fv_desc_t)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .stream_valid  (stream_valid),
      .stream_head   (stream_head),
      .stream_ack    (stream_ack),
      .q_ready       (q_ready),
      .q_len         (q_len),
      .deq_valid     (deq_valid),
      .deq_tc        (deq_tc),
      .deq_desc_valid(deq_desc_valid),
      .deq_desc      (deq_desc)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // A stream head stays until each of its copies is acknowledged, and the
  // acknowledged copies leave its target mask in the next cycle. A port
  // dequeues only a class with a head, at most every 2 cycles.

  logic    stream_left[Ports];
  fv_enq_t stream_next[Ports];
  logic    deq_past   [    2];
  logic    a_offered;
  logic    b_offered;

  always_ff @(posedge clk) begin
    for (int s = 0; s < Ports; s++) begin
      stream_left[s]         <= rst_n && stream_valid[s] &&
                                (stream_head[s].targets & ~port_mask_t'(stream_ack[s])) != '0;
      stream_next[s] <= stream_head[s];
      stream_next[s].targets <= stream_head[s].targets & ~port_mask_t'(stream_ack[s]);
    end
    for (int k = 0; k < 2; k++) begin
      deq_past[k] <= rst_n && deq_valid[k];
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < Ports; s++) begin
        if (stream_left[s]) begin
          assume (stream_valid[s] && stream_head[s] == stream_next[s]);
        end
        if (stream_valid[s]) begin
          assume (stream_head[s].targets != '0);
          if (stream_head[s].desc.mark != MARK_NONE) begin
            assume ($countones(stream_head[s].targets) == 1);
          end
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (deq_valid[k]) begin
          assume (q_ready[k][deq_tc[k]] && !deq_past[k]);
        end
      end
    end
  end

  // ===========================================================================
  // Watched packets
  // ===========================================================================

  logic               a_acked;
  logic               a_stream;
  logic               a_port;
  logic [CLASS_W-1:0] a_tc;
  logic               a_out;
  logic               b_acked;
  logic               b_out;
  logic               b_after_a;
  logic               a_ack_now;
  logic               b_ack_now;
  logic               a_new;
  logic               b_new;
  logic               a_stream_now;
  logic               b_stream_now;
  logic               a_port_now;
  logic               b_port_now;
  logic [CLASS_W-1:0] a_tc_now;
  logic [CLASS_W-1:0] b_tc_now;
  logic               a_deq_now    [2];
  logic               b_deq_now    [2];
  logic [CLASS_W-1:0] deq_tc_past  [2];

  // Acknowledgements and offers of the marks in this cycle
  always_comb begin
    a_ack_now    = 1'b0;
    b_ack_now    = 1'b0;
    a_new        = 1'b0;
    b_new        = 1'b0;
    a_stream_now = 1'b0;
    b_stream_now = 1'b0;
    a_port_now   = 1'b0;
    b_port_now   = 1'b0;
    a_tc_now     = '0;
    b_tc_now     = '0;
    for (int s = 0; s < Ports; s++) begin
      if (stream_valid[s] && stream_head[s].desc.mark == MARK_A) begin
        a_new = a_new || !stream_left[s];
        if (stream_ack[s] != 2'b00) begin
          a_ack_now = 1'b1;
          a_stream_now = s[0];
          a_port_now = stream_ack[s][1];
          a_tc_now = stream_head[s].desc.tc;
        end
      end
      if (stream_valid[s] && stream_head[s].desc.mark == MARK_B) begin
        b_new = b_new || !stream_left[s];
        if (stream_ack[s] != 2'b00) begin
          b_ack_now = 1'b1;
          b_stream_now = s[0];
          b_port_now = stream_ack[s][1];
          b_tc_now = stream_head[s].desc.tc;
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      a_deq_now[k] = deq_desc_valid[k] && deq_desc[k].mark == MARK_A;
      b_deq_now[k] = deq_desc_valid[k] && deq_desc[k].mark == MARK_B;
    end
  end

  // Each mark goes on one packet, offered once
  logic a_seen;
  logic b_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_seen <= 1'b0;
      b_seen <= 1'b0;
    end else begin
      a_seen <= a_seen || a_new;
      b_seen <= b_seen || b_new;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(a_seen && a_new));
      assume (!(b_seen && b_new));
      for (int s = 0; s < Ports; s++) begin
        for (int t = s + 1; t < Ports; t++) begin
          if (stream_valid[s] && stream_valid[t]) begin
            assume (stream_head[s].desc.mark == MARK_NONE ||
                    stream_head[s].desc.mark != stream_head[t].desc.mark);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_acked   <= 1'b0;
      a_out     <= 1'b0;
      b_acked   <= 1'b0;
      b_out     <= 1'b0;
      b_after_a <= 1'b0;
    end else begin
      if (a_ack_now) begin
        a_acked <= 1'b1;
        a_stream <= a_stream_now;
        a_port  <= a_port_now;
        a_tc    <= a_tc_now;
      end
      if (b_ack_now) begin
        b_acked <= 1'b1;
        b_after_a <= a_acked && a_stream == b_stream_now && a_port == b_port_now
            && a_tc == b_tc_now;
      end
      if (a_deq_now[0] || a_deq_now[1]) begin
        a_out <= 1'b1;
      end
      if (b_deq_now[0] || b_deq_now[1]) begin
        b_out <= 1'b1;
      end
    end
    for (int k = 0; k < 2; k++) begin
      deq_tc_past[k] <= deq_tc[k];
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // A dequeued descriptor belongs to the class asked for, a watched packet
  // leaves its own queue once and after its acknowledgement, a packet
  // acknowledged after another of its stream and queue leaves after it.
  // Packets of two streams may leave in either order, because a copy that
  // finds no lane is held in the slice while other streams go on.

  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < 2; k++) begin
        assert (deq_desc_valid[k] == deq_past[k]);
        if (deq_desc_valid[k]) begin
          assert (deq_desc[k].tc == deq_tc_past[k]);
        end
        if (a_deq_now[k]) begin
          assert (a_acked && !a_out);
          assert (a_port == k[0] && a_tc == deq_tc_past[k]);
        end
        if (b_deq_now[k]) begin
          assert (b_acked && !b_out);
          assert (!b_after_a || a_out);
        end
      end
      assert (!(a_deq_now[0] && a_deq_now[1]));
      assert (!(b_deq_now[0] && b_deq_now[1]));

      // Both packets through one queue in order, and acknowledged together
      cover (b_deq_now[0] && b_after_a);
      cover (a_ack_now && b_ack_now && a_port_now == b_port_now && a_tc_now == b_tc_now);
    end
  end

endmodule
