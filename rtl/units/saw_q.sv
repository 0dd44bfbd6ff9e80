// =============================================================================
// saw_q.sv : descriptor and completion rings on the AXI4 master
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

  localparam logic [7:0] BURST_LEN = 8'(REC_W / AXI_DATA_W - 1);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(AXI_STRB_W));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned CODE_FETCH = 0;
  localparam int unsigned CODE_WRITE = 1;

  logic                 arvalid;
  logic [   SITE_W-1:0] arsite;
  logic                 rready;
  logic                 awvalid;
  logic [   SITE_W-1:0] awsite;
  logic                 wvalid;
  logic                 bready;
  logic [NUM_SITES-1:0] fetch_err;
  logic [NUM_SITES-1:0] fetch_busy;
  logic [NUM_SITES-1:0] cpl_err;
  logic [NUM_SITES-1:0] cpl_busy;

  // ---------------------------------------------------------------------------
  // Descriptor fetch
  // ---------------------------------------------------------------------------
  saw_q_fetch u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_arvalid    (arvalid),
      .i_arready    (i_mq_arready),
      .o_arsite     (arsite),
      .o_araddr     (o_mq_araddr),
      .i_rvalid     (i_mq_rvalid),
      .o_rready     (rready),
      .i_rid        (i_mq_rid),
      .i_rdata      (i_mq_rdata),
      .i_rresp      (i_mq_rresp),
      .i_rlast      (i_mq_rlast),
      .i_dq_base    (i_dq_base),
      .i_dq_size    (i_dq_size),
      .i_dq_prod    (i_dq_prod),
      .o_dq_cons    (o_dq_cons),
      .i_site_enable(i_site_enable),
      .i_site_rst   (i_site_rst),
      .i_site_keep  (i_site_keep),
      .o_desc_valid (o_desc_valid),
      .i_desc_ready (i_desc_ready),
      .o_desc       (o_desc),
      .o_err        (fetch_err),
      .o_busy       (fetch_busy)
  );

  // ---------------------------------------------------------------------------
  // Completion writes
  // ---------------------------------------------------------------------------
  saw_q_cpl u_cpl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_awvalid    (awvalid),
      .i_awready    (i_mq_awready),
      .o_awsite     (awsite),
      .o_awaddr     (o_mq_awaddr),
      .o_wvalid     (wvalid),
      .i_wready     (i_mq_wready),
      .o_wdata      (o_mq_wdata),
      .o_wlast      (o_mq_wlast),
      .i_bvalid     (i_mq_bvalid),
      .o_bready     (bready),
      .i_bid        (i_mq_bid),
      .i_bresp      (i_mq_bresp),
      .i_cq_base    (i_cq_base),
      .i_cq_size    (i_cq_size),
      .i_cq_cons    (i_cq_cons),
      .o_cq_prod    (o_cq_prod),
      .o_cpl_posted (o_cpl_posted),
      .i_site_rst   (i_site_rst),
      .i_site_keep  (i_site_keep),
      .i_cpl_valid  (i_cpl_valid),
      .o_cpl_ready  (o_cpl_ready),
      .i_cpl        (i_cpl),
      .i_cpl_reserve(i_cpl_reserve),
      .o_cpl_credit (o_cpl_credit),
      .o_err        (cpl_err),
      .o_busy       (cpl_busy)
  );

  // ---------------------------------------------------------------------------
  // Master signals
  // ---------------------------------------------------------------------------
  // Valid and ready are forced low in every reset cycle, including the first,
  // before the flops behind them have been cleared.
  assign o_mq_awvalid = awvalid && i_rst_n;
  assign o_mq_awid    = QM_ID_W'(awsite);
  assign o_mq_awlen   = BURST_LEN;
  assign o_mq_awsize  = BEAT_SIZE;
  assign o_mq_awburst = BURST_INCR;
  assign o_mq_wvalid  = wvalid && i_rst_n;
  assign o_mq_wstrb   = '1;
  assign o_mq_bready  = bready && i_rst_n;
  assign o_mq_arvalid = arvalid && i_rst_n;
  assign o_mq_arid    = QM_ID_W'(arsite);
  assign o_mq_arlen   = BURST_LEN;
  assign o_mq_arsize  = BEAT_SIZE;
  assign o_mq_arburst = BURST_INCR;
  assign o_mq_rready  = rready && i_rst_n;

  // ---------------------------------------------------------------------------
  // Site errors and quiet
  // ---------------------------------------------------------------------------
  // Errors of several sites can meet in one cycle, so each waits in its own
  // pending bits and one site is reported per cycle. The code carries both
  // causes when a read and a write of one site fail together.
  logic [   CODE_W-1:0] err_pend_r    [NUM_SITES];
  logic [   CODE_W-1:0] err_pend_nxt  [NUM_SITES];
  logic                 err_valid_r;
  logic [   SITE_W-1:0] err_site_r;
  logic [   CODE_W-1:0] err_code_r;
  logic                 err_pick;
  logic [   SITE_W-1:0] err_pick_site;
  logic [NUM_SITES-1:0] quiet_r;

  always_comb begin
    err_pick      = 1'b0;
    err_pick_site = '0;
    for (int s = NUM_SITES - 1; s >= 0; s--) begin
      if (err_pend_r[s] != '0) begin
        err_pick      = 1'b1;
        err_pick_site = SITE_W'(s);
      end
    end
    for (int s = 0; s < NUM_SITES; s++) begin
      err_pend_nxt[s] = err_pend_r[s];
      if (err_pick && err_pick_site == SITE_W'(s)) begin
        err_pend_nxt[s] = '0;
      end
      err_pend_nxt[s][CODE_FETCH] = err_pend_nxt[s][CODE_FETCH] || fetch_err[s];
      err_pend_nxt[s][CODE_WRITE] = err_pend_nxt[s][CODE_WRITE] || cpl_err[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_site_r  <= '0;
      err_code_r  <= '0;
      quiet_r     <= '0;
      for (int s = 0; s < NUM_SITES; s++) begin
        err_pend_r[s] <= '0;
      end
    end else begin
      err_valid_r <= err_pick;
      if (err_pick) begin
        err_site_r <= err_pick_site;
        err_code_r <= err_pend_r[err_pick_site];
      end
      for (int s = 0; s < NUM_SITES; s++) begin
        err_pend_r[s] <= err_pend_nxt[s];
        quiet_r[s]    <= !fetch_busy[s] && !cpl_busy[s] && (err_pend_nxt[s] == '0);
      end
    end
  end

  assign o_site_err_valid = err_valid_r;
  assign o_site_err_site  = err_site_r;
  assign o_site_err_code  = err_code_r;
  assign o_site_quiet     = quiet_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_valid_low_in_reset :
  assert property (@(posedge i_clk)
                   !i_rst_n |-> !o_mq_awvalid && !o_mq_wvalid && !o_mq_arvalid
                   && !o_mq_bready && !o_mq_rready);

  a_err_code_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_site_err_valid |-> o_site_err_code != '0);

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_check
    a_no_error_in_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_site_rst[s] |-> !fetch_err[s] && !cpl_err[s]);
  end
`endif

endmodule
