// =============================================================================
// saw_q.sv : gate-level shell of the synthesized saw_q
// =============================================================================

module saw_q
  import saw_pkg::*;
#(
    localparam int unsigned RING_W    = 16,
    localparam int unsigned RESERVE_W = 2,
    localparam int unsigned CODE_W    = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ring master
    output logic                  o_mq_awvalid,
    input  logic                  i_mq_awready,
    output logic [   QM_ID_W-1:0] o_mq_awid,
    output logic [AXI_ADDR_W-1:0] o_mq_awaddr,
    output logic [           7:0] o_mq_awlen,
    output logic [           2:0] o_mq_awsize,
    output logic [           1:0] o_mq_awburst,
    output logic                  o_mq_wvalid,
    input  logic                  i_mq_wready,
    output logic [AXI_DATA_W-1:0] o_mq_wdata,
    output logic [AXI_STRB_W-1:0] o_mq_wstrb,
    output logic                  o_mq_wlast,
    input  logic                  i_mq_bvalid,
    output logic                  o_mq_bready,
    input  logic [   QM_ID_W-1:0] i_mq_bid,
    input  logic [           1:0] i_mq_bresp,
    output logic                  o_mq_arvalid,
    input  logic                  i_mq_arready,
    output logic [   QM_ID_W-1:0] o_mq_arid,
    output logic [AXI_ADDR_W-1:0] o_mq_araddr,
    output logic [           7:0] o_mq_arlen,
    output logic [           2:0] o_mq_arsize,
    output logic [           1:0] o_mq_arburst,
    input  logic                  i_mq_rvalid,
    output logic                  o_mq_rready,
    input  logic [   QM_ID_W-1:0] i_mq_rid,
    input  logic [AXI_DATA_W-1:0] i_mq_rdata,
    input  logic [           1:0] i_mq_rresp,
    input  logic                  i_mq_rlast,

    // Ring registers
    input  addr_t                 i_dq_base   [NUM_SITES],
    input  logic  [   RING_W-1:0] i_dq_size   [NUM_SITES],
    input  logic  [   RING_W-1:0] i_dq_prod   [NUM_SITES],
    output logic  [   RING_W-1:0] o_dq_cons   [NUM_SITES],
    input  addr_t                 i_cq_base   [NUM_SITES],
    input  logic  [   RING_W-1:0] i_cq_size   [NUM_SITES],
    input  logic  [   RING_W-1:0] i_cq_cons   [NUM_SITES],
    output logic  [   RING_W-1:0] o_cq_prod   [NUM_SITES],
    output logic  [NUM_SITES-1:0] o_cpl_posted,

    // Site state
    input  logic [NUM_SITES-1:0] i_site_enable,
    input  logic [NUM_SITES-1:0] i_site_rst,
    input  logic [NUM_SITES-1:0] i_site_keep,
    output logic [NUM_SITES-1:0] o_site_quiet,

    // Job table
    output logic [NUM_SITES-1:0] o_desc_valid,
    input  logic [NUM_SITES-1:0] i_desc_ready,
    output logic [    REC_W-1:0] o_desc          [NUM_SITES],
    input  logic                 i_cpl_valid,
    output logic                 o_cpl_ready,
    input  cpl_t                 i_cpl,
    input  logic [RESERVE_W-1:0] i_cpl_reserve   [NUM_SITES],
    output logic [   RING_W-1:0] o_cpl_credit    [NUM_SITES],
    output logic                 o_site_err_valid,
    output logic [   SITE_W-1:0] o_site_err_site,
    output logic [   CODE_W-1:0] o_site_err_code
);

  // ---------------------------------------------------------------------------
  // Unpacked ports, element 0 at the top as synthesis packs them
  // ---------------------------------------------------------------------------
  logic [NUM_SITES*AXI_ADDR_W-1:0] dq_base_flat;
  logic [NUM_SITES*RING_W-1:0] dq_size_flat;
  logic [NUM_SITES*RING_W-1:0] dq_prod_flat;
  logic [NUM_SITES*RING_W-1:0] dq_cons_flat;
  logic [NUM_SITES*AXI_ADDR_W-1:0] cq_base_flat;
  logic [NUM_SITES*RING_W-1:0] cq_size_flat;
  logic [NUM_SITES*RING_W-1:0] cq_cons_flat;
  logic [NUM_SITES*RING_W-1:0] cq_prod_flat;
  logic [NUM_SITES*REC_W-1:0] desc_flat;
  logic [NUM_SITES*RESERVE_W-1:0] cpl_reserve_flat;
  logic [NUM_SITES*RING_W-1:0] cpl_credit_flat;

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_site
    assign dq_base_flat[(NUM_SITES-1-s)*AXI_ADDR_W+:AXI_ADDR_W] = i_dq_base[s];
    assign dq_size_flat[(NUM_SITES-1-s)*RING_W+:RING_W] = i_dq_size[s];
    assign dq_prod_flat[(NUM_SITES-1-s)*RING_W+:RING_W] = i_dq_prod[s];
    assign o_dq_cons[s] = dq_cons_flat[(NUM_SITES-1-s)*RING_W+:RING_W];
    assign cq_base_flat[(NUM_SITES-1-s)*AXI_ADDR_W+:AXI_ADDR_W] = i_cq_base[s];
    assign cq_size_flat[(NUM_SITES-1-s)*RING_W+:RING_W] = i_cq_size[s];
    assign cq_cons_flat[(NUM_SITES-1-s)*RING_W+:RING_W] = i_cq_cons[s];
    assign o_cq_prod[s] = cq_prod_flat[(NUM_SITES-1-s)*RING_W+:RING_W];
    assign o_desc[s] = desc_flat[(NUM_SITES-1-s)*REC_W+:REC_W];
    assign cpl_reserve_flat[(NUM_SITES-1-s)*RESERVE_W+:RESERVE_W] = i_cpl_reserve[s];
    assign o_cpl_credit[s] = cpl_credit_flat[(NUM_SITES-1-s)*RING_W+:RING_W];
  end

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  saw_q_netlist netlist (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_mq_awvalid(o_mq_awvalid),
      .i_mq_awready(i_mq_awready),
      .o_mq_awid(o_mq_awid),
      .o_mq_awaddr(o_mq_awaddr),
      .o_mq_awlen(o_mq_awlen),
      .o_mq_awsize(o_mq_awsize),
      .o_mq_awburst(o_mq_awburst),
      .o_mq_wvalid(o_mq_wvalid),
      .i_mq_wready(i_mq_wready),
      .o_mq_wdata(o_mq_wdata),
      .o_mq_wstrb(o_mq_wstrb),
      .o_mq_wlast(o_mq_wlast),
      .i_mq_bvalid(i_mq_bvalid),
      .o_mq_bready(o_mq_bready),
      .i_mq_bid(i_mq_bid),
      .i_mq_bresp(i_mq_bresp),
      .o_mq_arvalid(o_mq_arvalid),
      .i_mq_arready(i_mq_arready),
      .o_mq_arid(o_mq_arid),
      .o_mq_araddr(o_mq_araddr),
      .o_mq_arlen(o_mq_arlen),
      .o_mq_arsize(o_mq_arsize),
      .o_mq_arburst(o_mq_arburst),
      .i_mq_rvalid(i_mq_rvalid),
      .o_mq_rready(o_mq_rready),
      .i_mq_rid(i_mq_rid),
      .i_mq_rdata(i_mq_rdata),
      .i_mq_rresp(i_mq_rresp),
      .i_mq_rlast(i_mq_rlast),
      .i_dq_base(dq_base_flat),
      .i_dq_size(dq_size_flat),
      .i_dq_prod(dq_prod_flat),
      .o_dq_cons(dq_cons_flat),
      .i_cq_base(cq_base_flat),
      .i_cq_size(cq_size_flat),
      .i_cq_cons(cq_cons_flat),
      .o_cq_prod(cq_prod_flat),
      .o_cpl_posted(o_cpl_posted),
      .i_site_enable(i_site_enable),
      .i_site_rst(i_site_rst),
      .i_site_keep(i_site_keep),
      .o_site_quiet(o_site_quiet),
      .o_desc_valid(o_desc_valid),
      .i_desc_ready(i_desc_ready),
      .o_desc(desc_flat),
      .i_cpl_valid(i_cpl_valid),
      .o_cpl_ready(o_cpl_ready),
      .i_cpl(i_cpl),
      .i_cpl_reserve(cpl_reserve_flat),
      .o_cpl_credit(cpl_credit_flat),
      .o_site_err_valid(o_site_err_valid),
      .o_site_err_site(o_site_err_site),
      .o_site_err_code(o_site_err_code)
  );

endmodule
