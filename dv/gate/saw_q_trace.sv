// =============================================================================
// saw_q_trace.sv : port trace of saw_q for the gate-level check
// =============================================================================

module saw_q_trace
  import saw_pkg::*;
#(
    localparam int unsigned RING_W    = 16,
    localparam int unsigned RESERVE_W = 2,
    localparam int unsigned CODE_W    = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ring master
    input logic                  o_mq_awvalid,
    input logic                  i_mq_awready,
    input logic [   QM_ID_W-1:0] o_mq_awid,
    input logic [AXI_ADDR_W-1:0] o_mq_awaddr,
    input logic [           7:0] o_mq_awlen,
    input logic [           2:0] o_mq_awsize,
    input logic [           1:0] o_mq_awburst,
    input logic                  o_mq_wvalid,
    input logic                  i_mq_wready,
    input logic [AXI_DATA_W-1:0] o_mq_wdata,
    input logic [AXI_STRB_W-1:0] o_mq_wstrb,
    input logic                  o_mq_wlast,
    input logic                  i_mq_bvalid,
    input logic                  o_mq_bready,
    input logic [   QM_ID_W-1:0] i_mq_bid,
    input logic [           1:0] i_mq_bresp,
    input logic                  o_mq_arvalid,
    input logic                  i_mq_arready,
    input logic [   QM_ID_W-1:0] o_mq_arid,
    input logic [AXI_ADDR_W-1:0] o_mq_araddr,
    input logic [           7:0] o_mq_arlen,
    input logic [           2:0] o_mq_arsize,
    input logic [           1:0] o_mq_arburst,
    input logic                  i_mq_rvalid,
    input logic                  o_mq_rready,
    input logic [   QM_ID_W-1:0] i_mq_rid,
    input logic [AXI_DATA_W-1:0] i_mq_rdata,
    input logic [           1:0] i_mq_rresp,
    input logic                  i_mq_rlast,

    // Ring registers
    input addr_t                 i_dq_base   [NUM_SITES],
    input logic  [   RING_W-1:0] i_dq_size   [NUM_SITES],
    input logic  [   RING_W-1:0] i_dq_prod   [NUM_SITES],
    input logic  [   RING_W-1:0] o_dq_cons   [NUM_SITES],
    input addr_t                 i_cq_base   [NUM_SITES],
    input logic  [   RING_W-1:0] i_cq_size   [NUM_SITES],
    input logic  [   RING_W-1:0] i_cq_cons   [NUM_SITES],
    input logic  [   RING_W-1:0] o_cq_prod   [NUM_SITES],
    input logic  [NUM_SITES-1:0] o_cpl_posted,

    // Site state
    input logic [NUM_SITES-1:0] i_site_enable,
    input logic [NUM_SITES-1:0] i_site_rst,
    input logic [NUM_SITES-1:0] i_site_keep,
    input logic [NUM_SITES-1:0] o_site_quiet,

    // Job table
    input logic [NUM_SITES-1:0] o_desc_valid,
    input logic [NUM_SITES-1:0] i_desc_ready,
    input logic [    REC_W-1:0] o_desc          [NUM_SITES],
    input logic                 i_cpl_valid,
    input logic                 o_cpl_ready,
    input cpl_t                 i_cpl,
    input logic [RESERVE_W-1:0] i_cpl_reserve   [NUM_SITES],
    input logic [   RING_W-1:0] o_cpl_credit    [NUM_SITES],
    input logic                 o_site_err_valid,
    input logic [   SITE_W-1:0] o_site_err_site,
    input logic [   CODE_W-1:0] o_site_err_code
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
    assign dq_cons_flat[(NUM_SITES-1-s)*RING_W+:RING_W] = o_dq_cons[s];
    assign cq_base_flat[(NUM_SITES-1-s)*AXI_ADDR_W+:AXI_ADDR_W] = i_cq_base[s];
    assign cq_size_flat[(NUM_SITES-1-s)*RING_W+:RING_W] = i_cq_size[s];
    assign cq_cons_flat[(NUM_SITES-1-s)*RING_W+:RING_W] = i_cq_cons[s];
    assign cq_prod_flat[(NUM_SITES-1-s)*RING_W+:RING_W] = o_cq_prod[s];
    assign desc_flat[(NUM_SITES-1-s)*REC_W+:REC_W] = o_desc[s];
    assign cpl_reserve_flat[(NUM_SITES-1-s)*RESERVE_W+:RESERVE_W] = i_cpl_reserve[s];
    assign cpl_credit_flat[(NUM_SITES-1-s)*RING_W+:RING_W] = o_cpl_credit[s];
  end

  // ---------------------------------------------------------------------------
  // Port trace, in the order of the netlist ports
  // ---------------------------------------------------------------------------
  localparam int unsigned IN_W = $bits(
      {
        i_rst_n,
        i_mq_awready,
        i_mq_wready,
        i_mq_bvalid,
        i_mq_bid,
        i_mq_bresp,
        i_mq_arready,
        i_mq_rvalid,
        i_mq_rid,
        i_mq_rdata,
        i_mq_rresp,
        i_mq_rlast,
        dq_base_flat,
        dq_size_flat,
        dq_prod_flat,
        cq_base_flat,
        cq_size_flat,
        cq_cons_flat,
        i_site_enable,
        i_site_rst,
        i_site_keep,
        i_desc_ready,
        i_cpl_valid,
        i_cpl,
        cpl_reserve_flat
      }
  );
  localparam int unsigned OUT_W = $bits(
      {
        o_mq_awvalid,
        o_mq_awid,
        o_mq_awaddr,
        o_mq_awlen,
        o_mq_awsize,
        o_mq_awburst,
        o_mq_wvalid,
        o_mq_wdata,
        o_mq_wstrb,
        o_mq_wlast,
        o_mq_bready,
        o_mq_arvalid,
        o_mq_arid,
        o_mq_araddr,
        o_mq_arlen,
        o_mq_arsize,
        o_mq_arburst,
        o_mq_rready,
        dq_cons_flat,
        cq_prod_flat,
        o_cpl_posted,
        o_site_quiet,
        o_desc_valid,
        desc_flat,
        o_cpl_ready,
        cpl_credit_flat,
        o_site_err_valid,
        o_site_err_site,
        o_site_err_code
      }
  );

  saw_gate_trace #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) trace (
      .i_clk(i_clk),
      .i_inputs({
        i_rst_n,
        i_mq_awready,
        i_mq_wready,
        i_mq_bvalid,
        i_mq_bid,
        i_mq_bresp,
        i_mq_arready,
        i_mq_rvalid,
        i_mq_rid,
        i_mq_rdata,
        i_mq_rresp,
        i_mq_rlast,
        dq_base_flat,
        dq_size_flat,
        dq_prod_flat,
        cq_base_flat,
        cq_size_flat,
        cq_cons_flat,
        i_site_enable,
        i_site_rst,
        i_site_keep,
        i_desc_ready,
        i_cpl_valid,
        i_cpl,
        cpl_reserve_flat
      }),
      .i_outputs({
        o_mq_awvalid,
        o_mq_awid,
        o_mq_awaddr,
        o_mq_awlen,
        o_mq_awsize,
        o_mq_awburst,
        o_mq_wvalid,
        o_mq_wdata,
        o_mq_wstrb,
        o_mq_wlast,
        o_mq_bready,
        o_mq_arvalid,
        o_mq_arid,
        o_mq_araddr,
        o_mq_arlen,
        o_mq_arsize,
        o_mq_arburst,
        o_mq_rready,
        dq_cons_flat,
        cq_prod_flat,
        o_cpl_posted,
        o_site_quiet,
        o_desc_valid,
        desc_flat,
        o_cpl_ready,
        cpl_credit_flat,
        o_site_err_valid,
        o_site_err_site,
        o_site_err_code
      })
  );

endmodule

// Bound to the RTL in its own bench, and to the shell around the netlist
bind saw_q saw_q_trace gate_trace (.*);
