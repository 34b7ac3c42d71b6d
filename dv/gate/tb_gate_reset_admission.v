// =============================================================================
// tb_gate_reset_admission.v : admission netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_admission;

  localparam Test = "gate_reset_admission";

  `include "gate_reset.vh"
  `include "gate_ports.vh"

  localparam integer AdmEventW = AdmEventWidth / Ports;

  wire [               Ports-1:0] adm_rsp_valid;
  wire [         AdmRspWidth-1:0] adm_rsp;
  wire [     Ports*AdmEventW-1:0] adm_event;
  wire [     QueueCellsWidth-1:0] queue_cells;
  wire [        PgUsageWidth-1:0] pg_usage;
  wire [SharedUsedTotalWidth-1:0] shared_used_total;
  wire [           XoffWidth-1:0] xoff;
  wire [               Ports-1:0] event_valid;

  genvar port;

  // ---------------------------------------------------------------------------
  // Netlist with idle inputs
  // ---------------------------------------------------------------------------

  dtm_pnr_admission u_admission (
      .clk              (clk),
      .rst_n            (rst_n),
      .adm_req_valid    ({AdmReqValidWidth{1'b0}}),
      .adm_req          ({AdmReqWidth{1'b0}}),
      .adm_rsp_valid    (adm_rsp_valid),
      .adm_rsp          (adm_rsp),
      .release_cell     ({ReleaseCellWidth{1'b0}}),
      .wk_free_valid    ({WkFreeValidWidth{1'b0}}),
      .wk_free          ({WkFreeWidth{1'b0}}),
      .rel_free_valid   ({RelFreeValidWidth{1'b0}}),
      .rel_free         ({RelFreeWidth{1'b0}}),
      .charge_ret       ({ChargeRetWidth{1'b0}}),
      .deq_valid        ({DeqValidWidth{1'b0}}),
      .adm_event        (adm_event),
      .queue_cells      (queue_cells),
      .pg_usage         (pg_usage),
      .shared_used_total(shared_used_total),
      .xoff             (xoff),
      .cfg              ({CfgWidth{1'b0}})
  );

  generate
    for (port = 0; port < Ports; port = port + 1) begin : g_valid
      assign event_valid[port] = adm_event[port*AdmEventW+AdmEventW-1];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Unknown outputs
  // ---------------------------------------------------------------------------

  // Valids, XOFF and the counters, which reset clears
  task check_outputs;
    begin
      if ((^adm_rsp_valid === 1'bx) || (^event_valid === 1'bx) || (^xoff === 1'bx) ||
          (^queue_cells === 1'bx) || (^pg_usage === 1'bx) || (^shared_used_total === 1'bx)) begin
        errors = errors + 1;
        $display("cycle %0d after reset: adm_rsp_valid=%b event_valid=%b xoff=%b", cycle,
                 adm_rsp_valid, event_valid, xoff);
        $display("  queue_cells=%h pg_usage=%h shared_used_total=%b", queue_cells, pg_usage,
                 shared_used_total);
      end
    end
  endtask

endmodule
