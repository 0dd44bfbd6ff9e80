// =============================================================================
// saw_tb_axil_master.svh : AXI4-Lite register access driver
// =============================================================================

class saw_tb_axil_master;

  virtual saw_tb_axil_if vif;
  bit busy;
  int unsigned timeout_cycles = 20000;

  function new(virtual saw_tb_axil_if bus);
    vif = bus;
  endfunction

  task idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awaddr  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.araddr  <= '0;
  endtask

  // One user at a time; the check and the claim happen without a time step
  task lock();
    while (busy) @(posedge vif.clk);
    busy = 1;
  endtask

  task unlock();
    busy = 0;
  endtask

  task write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data, output int resp,
             input logic [3:0] strb = 4'hF);
    bit aw_done;
    bit w_done;
    int unsigned waited;

    vif.awvalid <= 1'b1;
    vif.awaddr  <= addr;
    vif.wvalid  <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= strb;
    vif.bready  <= ($urandom_range(3) != 0);
    aw_done = 0;
    w_done = 0;
    waited = 0;
    resp = RESP_ABORTED;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        idle();
        return;
      end
      if (vif.bvalid && vif.bready) begin
        if (!(aw_done || vif.awready) || !(w_done || vif.wready)) begin
          check_fail($sformatf("write response at %h before its address and data", addr));
        end
        resp = int'(vif.bresp);
        vif.bready <= 1'b0;
        break;
      end
      if (!aw_done && vif.awready) begin
        aw_done = 1;
        vif.awvalid <= 1'b0;
      end
      if (!w_done && vif.wready) begin
        w_done = 1;
        vif.wvalid <= 1'b0;
      end
      vif.bready <= ($urandom_range(3) != 0);
      if (++waited > timeout_cycles) begin
        check_fail($sformatf("register write at %h timed out", addr));
        idle();
        return;
      end
    end
  endtask

  task read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data, output int resp);
    bit ar_done;
    int unsigned waited;

    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    vif.rready  <= ($urandom_range(3) != 0);
    ar_done = 0;
    waited = 0;
    resp = RESP_ABORTED;
    data = '0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        idle();
        return;
      end
      if (vif.rvalid && vif.rready) begin
        if (!(ar_done || vif.arready)) begin
          check_fail($sformatf("read data at %h before its address", addr));
        end
        data = vif.rdata;
        resp = int'(vif.rresp);
        vif.rready <= 1'b0;
        break;
      end
      if (!ar_done && vif.arready) begin
        ar_done = 1;
        vif.arvalid <= 1'b0;
      end
      vif.rready <= ($urandom_range(3) != 0);
      if (++waited > timeout_cycles) begin
        check_fail($sformatf("register read at %h timed out", addr));
        idle();
        return;
      end
    end
  endtask

endclass
