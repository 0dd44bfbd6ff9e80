// =============================================================================
// saw_tb_axi_if.sv : AXI4 master port with protocol checks
// =============================================================================

interface saw_tb_axi_if
  import saw_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int unsigned ID_W = 4;

  logic                  awvalid;
  logic                  awready;
  logic [      ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [      ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  arvalid;
  logic                  arready;
  logic [      ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  rvalid;
  logic                  rready;
  logic [      ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;

  // ---------------------------------------------------------------------------
  // Master rules
  // ---------------------------------------------------------------------------
  localparam logic [2:0] SIZE_16B = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  function automatic logic burst_ok(logic [AXI_ADDR_W-1:0] addr, logic [7:0] len, logic [2:0] size,
                                    logic [1:0] burst);
    logic [12:0] span;
    span = 13'(addr[11:0]) + 13'((32'(len) + 1) * 16);
    return size == SIZE_16B && burst == BURST_INCR && addr[3:0] == 4'd0 && span <= 13'h1000;
  endfunction

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("write address dropped or changed before it was taken");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("write data dropped or changed before it was taken");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("read address dropped or changed before it was taken");

  a_aw_legal :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> burst_ok(
      awaddr, awlen, awsize, awburst
  ))
  else $error("illegal write burst at %h", awaddr);

  a_ar_legal :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> burst_ok(
      araddr, arlen, arsize, arburst
  ))
  else $error("illegal read burst at %h", araddr);

  a_no_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, arvalid, bready, rready}
  ))
  else $error("unknown handshake signal on an AXI4 master");

endinterface
