// =============================================================================
// tb_gate_reset_admission.v : admission netlist leaves reset known
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset_admission;

  localparam Test = "gate_reset_admission";

  `include "gate_reset.vh"

  localparam integer Ports = 4;
  localparam integer Banks = 4;
  localparam integer Queues = 32;
  localparam integer Groups = 8;
  localparam integer AdmReqW = 36;
  localparam integer AdmRspW = 11;
  localparam integer ReleaseW = 13;
  localparam integer RdReqW = 25;
  localparam integer ChargeRetW = 28;
  localparam integer AdmEventW = 29;
  localparam integer CellCountW = 11;
  localparam integer PgUsageW = 22;
  localparam integer CfgW = 4563;

  wire [                Ports-1:0] adm_rsp_valid;
  wire [        Ports*AdmRspW-1:0] adm_rsp;
  wire [      Ports*AdmEventW-1:0] adm_event;
  wire [    Queues*CellCountW-1:0] queue_cells;
  wire [Ports*Groups*PgUsageW-1:0] pg_usage;
  wire [           CellCountW-1:0] shared_used_total;
  wire [         Ports*Groups-1:0] xoff;
  wire [                Ports-1:0] event_valid;

  genvar port;

  // ---------------------------------------------------------------------------
  // Netlist with idle inputs
  // ---------------------------------------------------------------------------

  dtm_pnr_admission u_admission (
      .clk              (clk),
      .rst_n            (rst_n),
      .adm_req_valid    ({Ports{1'b0}}),
      .adm_req          ({Ports * AdmReqW{1'b0}}),
      .adm_rsp_valid    (adm_rsp_valid),
      .adm_rsp          (adm_rsp),
      .release_cell     ({Banks * ReleaseW{1'b0}}),
      .wk_free_valid    ({Banks{1'b0}}),
      .wk_free          ({Banks * RdReqW{1'b0}}),
      .charge_ret       ({Ports * ChargeRetW{1'b0}}),
      .deq_valid        ({Ports{1'b0}}),
      .adm_event        (adm_event),
      .queue_cells      (queue_cells),
      .pg_usage         (pg_usage),
      .shared_used_total(shared_used_total),
      .xoff             (xoff),
      .cfg              ({CfgW{1'b0}})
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
