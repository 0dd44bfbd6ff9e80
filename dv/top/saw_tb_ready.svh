// =============================================================================
// saw_tb_ready.svh : capture TREADY against enables and site errors
// =============================================================================

  // ---------------------------------------------------------------------------
  // Expected TREADY of every port
  // ---------------------------------------------------------------------------
  // A write may take effect in any cycle from its accept (both channels
  // taken) to the cycle after its response, so TREADY changes once, from the
  // accept + 1 to the response + 2.
  localparam logic [11:0] READY_SITE_CTRL = 12'h000;
  localparam logic [11:0] READY_CAP_CTRL = 12'h080;
  localparam longint READY_OPEN = 64'sh3FFF_FFFF_FFFF_FFFF;
  localparam int unsigned READY_PRINT_LIMIT = 8;

  typedef struct {
    int         port;
    bit         site_ctrl;
    word_t      data;
    logic [3:0] strb;
    longint     accepted;
  } saw_tb_enable_write_t;

  bit                          ready_watching;

  // Register model and expectation of each port
  bit                          port_cap_enable   [NUM_PORTS];
  bit                          port_site_enable  [NUM_PORTS];
  bit                          port_expect       [NUM_PORTS];
  bit                          port_changing     [NUM_PORTS];
  bit                          port_next         [NUM_PORTS];
  bit                          port_moved        [NUM_PORTS];
  longint                      port_first        [NUM_PORTS];
  longint                      port_last         [NUM_PORTS];
  longint                      port_cause        [NUM_PORTS];
  string                       port_reason       [NUM_PORTS];

  // Site errors seen on the ring master and halts read back
  bit                          port_halting      [NUM_PORTS];
  bit                          port_halted       [NUM_PORTS];
  longint                      port_error_at     [NUM_PORTS];
  longint                      last_error_at     [NUM_PORTS];

  // Counts for the report
  int unsigned                 port_cycles       [NUM_PORTS];
  int unsigned                 port_high         [NUM_PORTS];
  int unsigned                 port_refused      [NUM_PORTS];
  int unsigned                 port_mismatches   [NUM_PORTS];
  int unsigned                 port_halts        [NUM_PORTS];

  // Register bus channels taken and not yet paired
  logic                 [15:0] bus_aw_addr       [        $];
  longint                      bus_aw_at         [        $];
  word_t                       bus_w_data        [        $];
  logic                 [ 3:0] bus_w_strb        [        $];
  longint                      bus_w_at          [        $];
  saw_tb_enable_write_t        bus_writes        [        $];
  bit                          bus_enable_write  [        $];

  // Ring read bursts with an error beat, by ID
  bit                          read_errored[int];

  function automatic void ready_clear();
    foreach (port_expect[p]) begin
      port_cap_enable[p]  = 0;
      port_site_enable[p] = 0;
      port_expect[p]      = 0;
      port_changing[p]    = 0;
      port_halting[p]     = 0;
      port_halted[p]      = 0;
      last_error_at[p]    = -READY_OPEN;
    end
    bus_aw_addr.delete();
    bus_aw_at.delete();
    bus_w_data.delete();
    bus_w_strb.delete();
    bus_w_at.delete();
    bus_writes.delete();
    bus_enable_write.delete();
    read_errored.delete();
  endfunction

  function automatic void ready_mismatch(int port, longint cycle, string text);
    port_mismatches[port]++;
    if (port_mismatches[port] <= READY_PRINT_LIMIT) begin
      check_fail($sformatf("port %0d TREADY %s at cycle %0d", port, text, cycle));
    end
  endfunction

  function automatic void ready_unsupported(int port, longint cycle, string text);
    check_fail($sformatf(
               "port %0d: %s at cycle %0d, which the TREADY model does not cover", port, text, cycle
               ));
  endfunction

  // A change of the expectation, first seen in a cycle from first to last
  function automatic void ready_change(int port, bit value, longint first, longint last,
                                       longint cause, string reason);
    if (value == port_expect[port]) return;
    port_changing[port] = 1;
    port_next[port]     = value;
    port_moved[port]    = 0;
    port_first[port]    = first;
    port_last[port]     = last;
    port_cause[port]    = cause;
    port_reason[port]   = reason;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle comparison
  // ---------------------------------------------------------------------------
  function automatic void ready_compare(int port, longint cycle);
    logic ready;
    logic valid;
    ready = sources[port].vif.tready;
    valid = sources[port].vif.tvalid;
    port_cycles[port]++;
    if (ready === 1'b1) port_high[port]++;
    if (valid === 1'b1 && ready === 1'b0 && (port_halting[port] || port_halted[port])) begin
      port_refused[port]++;
    end
    if (ready !== 1'b0 && ready !== 1'b1) begin
      ready_mismatch(port, cycle, "unknown");
      return;
    end

    if (port_changing[port] && cycle > port_last[port]) begin
      port_expect[port]   = port_next[port];
      port_changing[port] = 0;
    end
    if (!port_changing[port] || cycle < port_first[port]) begin
      if (ready != port_expect[port]) begin
        ready_mismatch(port, cycle, $sformatf("%0d, expected %0d", ready, port_expect[port]));
      end
      return;
    end

    if (ready == port_next[port]) begin
      if (!port_moved[port]) begin
        port_moved[port] = 1;
        $display("tb_top %s: port %0d TREADY %s at cycle %0d, %0d cycles after %s at %0d", test,
                 port, ready ? "rose" : "fell", cycle, cycle - port_cause[port], port_reason[port],
                 port_cause[port]);
      end
    end else if (port_moved[port]) begin
      ready_mismatch(port, cycle, $sformatf("changed back to %0d after %s", ready, port_reason[port]
                     ));
    end else if (cycle == port_last[port]) begin
      ready_mismatch(port, cycle, $sformatf(
                     "still %0d, %0d cycles after %s at %0d",
                     ready,
                     cycle - port_cause[port],
                     port_reason[port],
                     port_cause[port]
                     ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Site errors on the ring master
  // ---------------------------------------------------------------------------
  function automatic void ready_error(int site, longint cycle, string kind);
    int late;
    if (site >= NUM_PORTS) begin
      check_fail($sformatf("ring error response with ID %0d", site));
      return;
    end
    if (port_halting[site] || port_halted[site]) return;
    if (port_changing[site]) begin
      ready_unsupported(site, cycle, "a site error while TREADY changes");
      return;
    end

    // Errors of lower-numbered sites are reported first, one a cycle
    late = 0;
    foreach (last_error_at[s]) begin
      if (s != site && cycle - last_error_at[s] <= 2 * NUM_SITES) late = 2 * site;
    end
    foreach (port_changing[p]) begin
      if (p != site && port_halting[p] && port_changing[p] && cycle <= port_last[p]) begin
        port_last[p] = port_error_at[p] + 4 + 2 * p;
      end
    end
    last_error_at[site] = cycle;

    port_halting[site]  = 1;
    port_halts[site]++;
    port_error_at[site]    = cycle;
    port_site_enable[site] = 0;
    ready_change(site, 0, cycle + 4, cycle + 4 + longint'(late), cycle, kind);
    $display("tb_top %s: site %0d %s at cycle %0d", test, site, kind, cycle);
  endfunction

  function automatic void ready_ring(longint cycle);
    if (mq_write.vif.bvalid && mq_write.vif.bready && mq_write.vif.bresp != RESP_OKAY) begin
      ready_error(int'(mq_write.vif.bid), cycle, "completion write error response");
    end
    if (mq_read.vif.rvalid && mq_read.vif.rready) begin
      int id;
      id = int'(mq_read.vif.rid);
      if (mq_read.vif.rresp != RESP_OKAY) read_errored[id] = 1;
      if (mq_read.vif.rlast) begin
        if (read_errored.exists(id)) ready_error(id, cycle, "descriptor read error response");
        read_errored.delete(id);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Enable writes on the register bus
  // ---------------------------------------------------------------------------
  function automatic void ready_accept(logic [15:0] addr, word_t data, logic [3:0] strb,
                                       longint cycle);
    saw_tb_enable_write_t write;
    int site;
    bit enable;
    string name;
    site = int'(addr[15:12]) - 1;
    if (site < 0 || site >= NUM_PORTS || !(addr[11:0] == READY_SITE_CTRL ||
                                           addr[11:0] == READY_CAP_CTRL)) begin
      bus_enable_write.push_back(0);
      return;
    end
    write.port      = site;
    write.site_ctrl = (addr[11:0] == READY_SITE_CTRL);
    write.data      = data;
    write.strb      = strb;
    write.accepted  = cycle;
    bus_writes.push_back(write);
    bus_enable_write.push_back(1);
    if (port_halting[site]) begin
      ready_unsupported(site, cycle, "an enable write before the halt is read back");
      return;
    end
    if (write.site_ctrl && data[1]) begin
      ready_unsupported(site, cycle, "a site reset");
      return;
    end
    if (port_changing[site]) begin
      ready_unsupported(site, cycle, "an enable write while TREADY changes");
      return;
    end
    if (strb != 4'hF) return;
    enable = write.site_ctrl ? data[0] && port_cap_enable[site] : data[0] && port_site_enable[site];
    name = write.site_ctrl ? "SITE_CTRL" : "CAP_CTRL";
    ready_change(site, enable, cycle + 1, READY_OPEN, cycle, $sformatf(
                 "the accept of %s = %0d", name, data[0]));
  endfunction

  function automatic void ready_response(int resp, longint cycle);
    saw_tb_enable_write_t write;
    int site;
    if (bus_enable_write.size() == 0) begin
      check_fail($sformatf("register write response at cycle %0d without a write", cycle));
      return;
    end
    if (!bus_enable_write.pop_front()) return;
    write = bus_writes.pop_front();
    site  = write.port;
    if (resp != 0 || write.strb != 4'hF) begin
      if (port_changing[site] && port_last[site] == READY_OPEN) begin
        if (port_moved[site]) ready_mismatch(site, cycle, "changed on a refused write");
        port_changing[site] = 0;
      end
      return;
    end
    if (write.site_ctrl) begin
      port_site_enable[site] = write.data[0];
      if (write.data[0]) port_halted[site] = 0;
    end else begin
      port_cap_enable[site] = write.data[0];
    end
    if (port_changing[site] && port_last[site] == READY_OPEN) begin
      port_last[site] = cycle + 2;
      $display(
          "tb_top %s: port %0d enable write accepted at %0d and answered at %0d, TREADY to change from %0d to %0d",
          test, site, write.accepted, cycle, write.accepted + 1, cycle + 2);
    end
  endfunction

  function automatic void ready_bus(longint cycle);
    if (axil.vif.awvalid && axil.vif.awready) begin
      bus_aw_addr.push_back(axil.vif.awaddr);
      bus_aw_at.push_back(cycle);
    end
    if (axil.vif.wvalid && axil.vif.wready) begin
      bus_w_data.push_back(axil.vif.wdata);
      bus_w_strb.push_back(axil.vif.wstrb);
      bus_w_at.push_back(cycle);
    end
    while (bus_aw_addr.size() > 0 && bus_w_data.size() > 0) begin
      longint accepted;
      accepted = (bus_aw_at[0] > bus_w_at[0]) ? bus_aw_at[0] : bus_w_at[0];
      void'(bus_aw_at.pop_front());
      void'(bus_w_at.pop_front());
      ready_accept(bus_aw_addr.pop_front(), bus_w_data.pop_front(), bus_w_strb.pop_front(),
                   accepted);
    end
    if (axil.vif.bvalid && axil.vif.bready) ready_response(int'(axil.vif.bresp), cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Watch, halt read-back and report
  // ---------------------------------------------------------------------------
  // Compare first, because the events of a cycle act from the next one on
  task ready_watch();
    longint cycle;
    ready_clear();
    foreach (port_cycles[p]) begin
      port_cycles[p]     = 0;
      port_high[p]       = 0;
      port_refused[p]    = 0;
      port_mismatches[p] = 0;
      port_halts[p]      = 0;
    end
    ready_watching = 1;
    while (ready_watching) begin
      @(posedge sys.clk);
      if (!sys.rst_n) begin
        ready_clear();
        continue;
      end
      cycle = longint'(sys.cycle);
      foreach (sources[p]) ready_compare(p, cycle);
      ready_ring(cycle);
      ready_bus(cycle);
    end
  endtask

  function automatic void ready_halt_read(int site);
    if (!ready_watching) return;
    if (!port_halting[site]) begin
      check_fail($sformatf("site %0d halted with no error response seen on the ring master", site));
      return;
    end
    port_halting[site] = 0;
    port_halted[site]  = 1;
  endfunction

  // Per port: halts expected and the least cycles a beat was offered and
  // refused while its site was halted
  function automatic void ready_end(int halts[$], int refused[$]);
    ready_watching = 0;
    foreach (port_cycles[p]) begin
      $display(
          "tb_top %s: port %0d TREADY over %0d cycles, high in %0d, %0d halts, a beat refused in %0d halted cycles, %0d mismatches",
          test, p, port_cycles[p], port_high[p], port_halts[p], port_refused[p],
          port_mismatches[p]);
      check(port_cycles[p] > 0 && port_mismatches[p] == 0, $sformatf(
            "port %0d TREADY differs from the expectation in %0d of %0d cycles",
            p,
            port_mismatches[p],
            port_cycles[p]
            ));
      check(int'(port_halts[p]) == halts[p], $sformatf(
            "port %0d: %0d site halts seen, %0d expected", p, port_halts[p], halts[p]));
      check(int'(port_refused[p]) >= refused[p], $sformatf(
            "port %0d: a beat refused in %0d halted cycles, at least %0d expected",
            p,
            port_refused[p],
            refused[p]
            ));
    end
  endfunction
