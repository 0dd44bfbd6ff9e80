// =============================================================================
// tb_top.sv : Sawyer-UWB top-level testbench
// =============================================================================

module tb_top;
  import saw_pkg::*;
  import saw_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.389ns;
  localparam int unsigned RESET_CYCLES = 20;

  logic clk;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  saw_tb_sys_if u_sys (.clk(clk));

  saw_tb_axil_if u_axil (
      .clk  (clk),
      .rst_n(u_sys.rst_n)
  );

  saw_tb_axi_if u_mq (
      .clk  (clk),
      .rst_n(u_sys.rst_n)
  );

  saw_tb_axi_if u_mt (
      .clk  (clk),
      .rst_n(u_sys.rst_n)
  );

  saw_tb_axis_if u_cap[NUM_PORTS] (.clk(clk));

  logic [NUM_PORTS-1:0]              cap_tvalid;
  logic [NUM_PORTS-1:0]              cap_tready;
  logic [NUM_PORTS-1:0][TDATA_W-1:0] cap_tdata;
  logic [  TC_ID_W-1:0]              mt_arid;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign cap_tvalid[p]   = u_cap[p].tvalid;
    assign cap_tdata[p]    = u_cap[p].tdata;
    assign u_cap[p].tready = cap_tready[p];
  end

  // The template master has no write channels and a narrower ID
  assign u_mt.arid    = {{(u_mt.ID_W - TC_ID_W) {1'b0}}, mt_arid};
  assign u_mt.awvalid = 1'b0;
  assign u_mt.awid    = '0;
  assign u_mt.awaddr  = '0;
  assign u_mt.awlen   = '0;
  assign u_mt.awsize  = '0;
  assign u_mt.awburst = '0;
  assign u_mt.wvalid  = 1'b0;
  assign u_mt.wdata   = '0;
  assign u_mt.wstrb   = '0;
  assign u_mt.wlast   = 1'b0;
  assign u_mt.bready  = 1'b0;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  saw_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (u_sys.rst_n),
      .i_cap_tvalid  (cap_tvalid),
      .o_cap_tready  (cap_tready),
      .i_cap_tdata   (cap_tdata),
      .i_axil_awvalid(u_axil.awvalid),
      .o_axil_awready(u_axil.awready),
      .i_axil_awaddr (u_axil.awaddr),
      .i_axil_wvalid (u_axil.wvalid),
      .o_axil_wready (u_axil.wready),
      .i_axil_wdata  (u_axil.wdata),
      .i_axil_wstrb  (u_axil.wstrb),
      .o_axil_bvalid (u_axil.bvalid),
      .i_axil_bready (u_axil.bready),
      .o_axil_bresp  (u_axil.bresp),
      .i_axil_arvalid(u_axil.arvalid),
      .o_axil_arready(u_axil.arready),
      .i_axil_araddr (u_axil.araddr),
      .o_axil_rvalid (u_axil.rvalid),
      .i_axil_rready (u_axil.rready),
      .o_axil_rdata  (u_axil.rdata),
      .o_axil_rresp  (u_axil.rresp),
      .o_mq_awvalid  (u_mq.awvalid),
      .i_mq_awready  (u_mq.awready),
      .o_mq_awid     (u_mq.awid),
      .o_mq_awaddr   (u_mq.awaddr),
      .o_mq_awlen    (u_mq.awlen),
      .o_mq_awsize   (u_mq.awsize),
      .o_mq_awburst  (u_mq.awburst),
      .o_mq_wvalid   (u_mq.wvalid),
      .i_mq_wready   (u_mq.wready),
      .o_mq_wdata    (u_mq.wdata),
      .o_mq_wstrb    (u_mq.wstrb),
      .o_mq_wlast    (u_mq.wlast),
      .i_mq_bvalid   (u_mq.bvalid),
      .o_mq_bready   (u_mq.bready),
      .i_mq_bid      (u_mq.bid),
      .i_mq_bresp    (u_mq.bresp),
      .o_mq_arvalid  (u_mq.arvalid),
      .i_mq_arready  (u_mq.arready),
      .o_mq_arid     (u_mq.arid),
      .o_mq_araddr   (u_mq.araddr),
      .o_mq_arlen    (u_mq.arlen),
      .o_mq_arsize   (u_mq.arsize),
      .o_mq_arburst  (u_mq.arburst),
      .i_mq_rvalid   (u_mq.rvalid),
      .o_mq_rready   (u_mq.rready),
      .i_mq_rid      (u_mq.rid),
      .i_mq_rdata    (u_mq.rdata),
      .i_mq_rresp    (u_mq.rresp),
      .i_mq_rlast    (u_mq.rlast),
      .o_mt_arvalid  (u_mt.arvalid),
      .i_mt_arready  (u_mt.arready),
      .o_mt_arid     (mt_arid),
      .o_mt_araddr   (u_mt.araddr),
      .o_mt_arlen    (u_mt.arlen),
      .o_mt_arsize   (u_mt.arsize),
      .o_mt_arburst  (u_mt.arburst),
      .i_mt_rvalid   (u_mt.rvalid),
      .o_mt_rready   (u_mt.rready),
      .i_mt_rid      (u_mt.rid[TC_ID_W-1:0]),
      .i_mt_rdata    (u_mt.rdata),
      .i_mt_rresp    (u_mt.rresp),
      .i_mt_rlast    (u_mt.rlast),
      .o_irq         (u_sys.irq)
  );

  // ---------------------------------------------------------------------------
  // Quiet ports during reset
  // ---------------------------------------------------------------------------
  // Outputs are flops, so they are checked from the second edge of a reset on
  int unsigned reset_edges;

  initial reset_edges = 0;

  always @(posedge clk) begin
    if (u_sys.rst_n) begin
      reset_edges <= 0;
    end else begin
      reset_edges <= reset_edges + 1;
      if (reset_edges >= 1 && |{cap_tready, u_axil.awready, u_axil.wready, u_axil.bvalid,
                                u_axil.arready, u_axil.rvalid, u_mq.awvalid, u_mq.wvalid,
                                u_mq.bready, u_mq.arvalid, u_mq.rready, u_mt.arvalid,
                                u_mt.rready} !== 1'b0) begin
        check_fail("a ready or valid output is not low during reset");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  saw_tb_axis_source sources[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_source
    initial sources[p] = new(u_cap[p], p);
  end

  initial begin
    string test;
    saw_tb_axil_master axil;
    saw_tb_axi_memory mem;
    saw_tb_axi_read_port mq_read;
    saw_tb_axi_read_port mt_read;
    saw_tb_axi_write_port mq_write;
    saw_tb_host host;

    if (!$value$plusargs("test=%s", test)) test = "unnamed";
    u_sys.rst_n = 1'b0;
    #1;

    axil = new(u_axil);
    mem = new(u_sys);
    mq_read = new(u_mq, mem, "ring");
    mt_read = new(u_mt, mem, "template");
    mq_write = new(u_mq, mem);
    host = new(test, u_sys, axil, mem, mq_read, mt_read, mq_write);
    host.sources = sources;
    mem.load("mem.txt");
    host.board.load("expect.txt");
    host.board.open_dump("records.txt", "record_cycles.txt");
    host.start();

    repeat (RESET_CYCLES) @(posedge clk);
    u_sys.rst_n <= 1'b1;
    host.run_script("cmds.txt");
    host.board.report_missing();
    host.finish();
  end

endmodule
