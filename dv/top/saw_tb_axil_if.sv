// =============================================================================
// saw_tb_axil_if.sv : register slave port of the testbench
// =============================================================================

interface saw_tb_axil_if
  import saw_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                     awvalid;
  logic                     awready;
  logic [  AXIL_ADDR_W-1:0] awaddr;
  logic                     wvalid;
  logic                     wready;
  logic [  AXIL_DATA_W-1:0] wdata;
  logic [AXIL_DATA_W/8-1:0] wstrb;
  logic                     bvalid;
  logic                     bready;
  logic [              1:0] bresp;
  logic                     arvalid;
  logic                     arready;
  logic [  AXIL_ADDR_W-1:0] araddr;
  logic                     rvalid;
  logic                     rready;
  logic [  AXIL_DATA_W-1:0] rdata;
  logic [              1:0] rresp;

  // ---------------------------------------------------------------------------
  // Slave response rules
  // ---------------------------------------------------------------------------
  property p_held(logic valid, logic ready, logic [63:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_b_held :
  assert property (p_held(bvalid, bready, 64'(bresp)))
  else $error("register slave dropped or changed a write response");

  a_r_held :
  assert property (p_held(rvalid, rready, {30'b0, rresp, rdata}))
  else $error("register slave dropped or changed read data");

endinterface
