// =============================================================================
// dtm_axil_bfm.sv : AXI4-Lite master with read and write tasks
// =============================================================================

module dtm_axil_bfm
  import dtm_pkg::*;
  import dtm_tb_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    output logic                   awvalid,
    input  logic                   awready,
    output logic [AXIL_ADDR_W-1:0] awaddr,
    output logic [            2:0] awprot,
    output logic                   wvalid,
    input  logic                   wready,
    output logic [AXIL_DATA_W-1:0] wdata,
    output logic [            3:0] wstrb,
    input  logic                   bvalid,
    output logic                   bready,
    input  logic [            1:0] bresp,
    output logic                   arvalid,
    input  logic                   arready,
    output logic [AXIL_ADDR_W-1:0] araddr,
    output logic [            2:0] arprot,
    input  logic                   rvalid,
    output logic                   rready,
    input  logic [AXIL_DATA_W-1:0] rdata,
    input  logic [            1:0] rresp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int unsigned TIMEOUT = 200;

  // Write channel order: 0 together, 1 address first, 2 data first
  int unsigned     write_order = 0;
  bit              random_order = 1'b1;
  longint unsigned read_accept_cycle;
  longint unsigned write_accept_cycle;

  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    awprot  = '0;
    arprot  = '0;
    awaddr  = '0;
    araddr  = '0;
    wdata   = '0;
    wstrb   = '0;
  end

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------

  task automatic write_channel(input logic [AXIL_ADDR_W-1:0] addr,
                               input logic [AXIL_DATA_W-1:0] data, input logic [3:0] strb,
                               output logic [1:0] resp);
    bit          aw_done;
    bit          w_done;
    int unsigned order;
    int unsigned waited;
    order   = random_order ? ($urandom % 3) : write_order;
    aw_done = 1'b0;
    w_done  = 1'b0;
    awaddr  <= addr;
    wdata   <= data;
    wstrb   <= strb;
    awvalid <= (order != 2);
    wvalid  <= (order != 1);
    awprot  <= 3'($urandom);
    waited = 0;
    do begin
      @(posedge clk);
      if (awvalid && awready) aw_done = 1'b1;
      if (wvalid && wready) w_done = 1'b1;
      if (aw_done && w_done) write_accept_cycle = tb_cycle;
      awvalid <= !aw_done;
      wvalid  <= !w_done;
      if (bvalid && !(aw_done && w_done)) fail("AXI4-Lite write response before address and data");
      if (++waited > TIMEOUT) fail($sformatf("AXI4-Lite write to 0x%04h not accepted", addr));
    end while (!(aw_done && w_done));

    bready <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > TIMEOUT) fail($sformatf("AXI4-Lite write to 0x%04h has no response", addr));
    end while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------

  task automatic read_channel(input logic [AXIL_ADDR_W-1:0] addr,
                              output logic [AXIL_DATA_W-1:0] data, output logic [1:0] resp);
    int unsigned waited;
    araddr  <= addr;
    arvalid <= 1'b1;
    arprot  <= 3'($urandom);
    waited = 0;
    do begin
      @(posedge clk);
      if (rvalid) fail("AXI4-Lite read response before its address");
      if (++waited > TIMEOUT) fail($sformatf("AXI4-Lite read of 0x%04h not accepted", addr));
    end while (!arready);
    read_accept_cycle = tb_cycle;
    arvalid <= 1'b0;
    rready  <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > TIMEOUT) fail($sformatf("AXI4-Lite read of 0x%04h has no response", addr));
    end while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Request servers
  // ---------------------------------------------------------------------------
  // Each channel is driven by one process, and read and write only hand their
  // request over. Tests call them from hundreds of places, and the simulator
  // would otherwise copy the whole handshake into every caller.

  bit                   write_busy;
  bit                   write_go;
  logic [AXIL_ADDR_W-1:0] write_addr_q;
  logic [AXIL_DATA_W-1:0] write_data_q;
  logic [            3:0] write_strb_q;
  logic [            1:0] write_resp_q;
  bit                   read_busy;
  bit                   read_go;
  logic [AXIL_ADDR_W-1:0] read_addr_q;
  logic [AXIL_DATA_W-1:0] read_data_q;
  logic [            1:0] read_resp_q;

  initial begin
    write_busy = 1'b0;
    write_go   = 1'b0;
    forever begin
      wait (write_go);
      write_channel(write_addr_q, write_data_q, write_strb_q, write_resp_q);
      write_go = 1'b0;
    end
  end

  initial begin
    read_busy = 1'b0;
    read_go   = 1'b0;
    forever begin
      wait (read_go);
      read_channel(read_addr_q, read_data_q, read_resp_q);
      read_go = 1'b0;
    end
  end

  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
                       input logic [3:0] strb, output logic [1:0] resp);
    wait (!write_busy);
    write_busy   = 1'b1;
    write_addr_q = addr;
    write_data_q = data;
    write_strb_q = strb;
    write_go     = 1'b1;
    wait (!write_go);
    resp       = write_resp_q;
    write_busy = 1'b0;
  endtask

  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data,
                      output logic [1:0] resp);
    wait (!read_busy);
    read_busy   = 1'b1;
    read_addr_q = addr;
    read_go     = 1'b1;
    wait (!read_go);
    data      = read_data_q;
    resp      = read_resp_q;
    read_busy = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Checked accesses
  // ---------------------------------------------------------------------------

  task automatic write_ok(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data);
    logic [1:0] resp;
    write(addr, data, 4'hf, resp);
    if (resp != RESP_OKAY)
      fail($sformatf("write of 0x%04h answered %0d, expected OKAY", addr, resp));
  endtask

  task automatic read_ok(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp != RESP_OKAY)
      fail($sformatf("read of 0x%04h answered %0d, expected OKAY", addr, resp));
  endtask

endmodule
