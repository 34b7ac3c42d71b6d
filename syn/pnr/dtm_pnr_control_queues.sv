// =============================================================================
// dtm_pnr_control_queues.sv : control queue counters for place and route
// =============================================================================

module dtm_pnr_control_queues
  import dtm_pnr_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic       [               Ports-1:0]                   stream_valid,
    input  enq_req_t   [               Ports-1:0]                   stream_head,
    input  port_mask_t [               Ports-1:0]                   stream_ack,
    input  logic       [               Ports-1:0]                   deq_desc_valid,
    input  desc_t      [               Ports-1:0]                   deq_desc,
    input  adm_event_t [               Ports-1:0]                   adm_event,
    input  logic                                                    rd_start,
    output logic                                                    rd_ready,
    input  logic       [              QueueW-1:0]                   rd_queue,
    input  logic       [                     3:0]                   rd_counter,
    output logic       [                    63:0]                   rd_value
);

  // ---------------------------------------------------------------------------
  // Unpacked unit ports
  // ---------------------------------------------------------------------------

  logic                         unit_stream_valid  [ Ports];
  enq_req_t                     unit_stream_head   [ Ports];
  port_mask_t                   unit_stream_ack    [ Ports];
  logic                         unit_deq_desc_valid[ Ports];
  desc_t                        unit_deq_desc      [ Ports];
  adm_event_t                   unit_adm_event     [ Ports];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign unit_stream_valid[port]   = stream_valid[port];
    assign unit_stream_head[port]    = stream_head[port];
    assign unit_stream_ack[port]     = stream_ack[port];
    assign unit_deq_desc_valid[port] = deq_desc_valid[port];
    assign unit_deq_desc[port]       = deq_desc[port];
    assign unit_adm_event[port]      = adm_event[port];
  end

  // ---------------------------------------------------------------------------
  // Queue counters
  // ---------------------------------------------------------------------------

  dtm_control_queue_counters #(
      .CFG        (CFG),
      .adm_event_t(adm_event_t),
      .desc_t     (desc_t),
      .enq_req_t  (enq_req_t),
      .port_mask_t(port_mask_t)
  ) u_queue_counters (
      .clk           (clk),
      .rst_n         (rst_n),
      .stream_valid  (unit_stream_valid),
      .stream_head   (unit_stream_head),
      .stream_ack    (unit_stream_ack),
      .deq_desc_valid(unit_deq_desc_valid),
      .deq_desc      (unit_deq_desc),
      .adm_event     (unit_adm_event),
      .rd_start      (rd_start),
      .rd_ready      (rd_ready),
      .rd_queue      (rd_queue),
      .rd_counter    (rd_counter),
      .rd_value      (rd_value)
  );

endmodule
