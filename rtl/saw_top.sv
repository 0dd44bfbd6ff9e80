// =============================================================================
// saw_top.sv : Sawyer-UWB transmit modulation accuracy analyzer
// =============================================================================

module saw_top
  import saw_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,

    // Capture streams
    input  logic [NUM_PORTS-1:0]                 i_cap_tvalid,
    output logic [NUM_PORTS-1:0]                 o_cap_tready,
    input  logic [NUM_PORTS-1:0][TDATA_W-1:0]    i_cap_tdata,

    // Register slave
    input  logic                                 i_axil_awvalid,
    output logic                                 o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0]               i_axil_awaddr,
    input  logic                                 i_axil_wvalid,
    output logic                                 o_axil_wready,
    input  logic [AXIL_DATA_W-1:0]               i_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0]             i_axil_wstrb,
    output logic                                 o_axil_bvalid,
    input  logic                                 i_axil_bready,
    output logic [1:0]                           o_axil_bresp,
    input  logic                                 i_axil_arvalid,
    output logic                                 o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0]               i_axil_araddr,
    output logic                                 o_axil_rvalid,
    input  logic                                 i_axil_rready,
    output logic [AXIL_DATA_W-1:0]               o_axil_rdata,
    output logic [1:0]                           o_axil_rresp,

    // Ring master
    output logic                                 o_mq_awvalid,
    input  logic                                 i_mq_awready,
    output logic [QM_ID_W-1:0]                   o_mq_awid,
    output logic [AXI_ADDR_W-1:0]                o_mq_awaddr,
    output logic [7:0]                           o_mq_awlen,
    output logic [2:0]                           o_mq_awsize,
    output logic [1:0]                           o_mq_awburst,
    output logic                                 o_mq_wvalid,
    input  logic                                 i_mq_wready,
    output logic [AXI_DATA_W-1:0]                o_mq_wdata,
    output logic [AXI_STRB_W-1:0]                o_mq_wstrb,
    output logic                                 o_mq_wlast,
    input  logic                                 i_mq_bvalid,
    output logic                                 o_mq_bready,
    input  logic [QM_ID_W-1:0]                   i_mq_bid,
    input  logic [1:0]                           i_mq_bresp,
    output logic                                 o_mq_arvalid,
    input  logic                                 i_mq_arready,
    output logic [QM_ID_W-1:0]                   o_mq_arid,
    output logic [AXI_ADDR_W-1:0]                o_mq_araddr,
    output logic [7:0]                           o_mq_arlen,
    output logic [2:0]                           o_mq_arsize,
    output logic [1:0]                           o_mq_arburst,
    input  logic                                 i_mq_rvalid,
    output logic                                 o_mq_rready,
    input  logic [QM_ID_W-1:0]                   i_mq_rid,
    input  logic [AXI_DATA_W-1:0]                i_mq_rdata,
    input  logic [1:0]                           i_mq_rresp,
    input  logic                                 i_mq_rlast,

    // Template master
    output logic                                 o_mt_arvalid,
    input  logic                                 i_mt_arready,
    output logic [TC_ID_W-1:0]                   o_mt_arid,
    output logic [AXI_ADDR_W-1:0]                o_mt_araddr,
    output logic [7:0]                           o_mt_arlen,
    output logic [2:0]                           o_mt_arsize,
    output logic [1:0]                           o_mt_arburst,
    input  logic                                 i_mt_rvalid,
    output logic                                 o_mt_rready,
    input  logic [TC_ID_W-1:0]                   i_mt_rid,
    input  logic [AXI_DATA_W-1:0]                i_mt_rdata,
    input  logic [1:0]                           i_mt_rresp,
    input  logic                                 i_mt_rlast,

    // Interrupts
    output logic [NUM_SITES-1:0]                 o_irq
);

endmodule
