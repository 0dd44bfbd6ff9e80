// =============================================================================
// saw_tb_host.svh : host driver, ring service and test script runner
// =============================================================================

class saw_tb_host;

  virtual saw_tb_sys_if sys;
  saw_tb_axil_master axil;
  saw_tb_axi_memory mem;
  saw_tb_axi_read_port mq_read;
  saw_tb_axi_read_port mt_read;
  saw_tb_axi_write_port mq_write;
  saw_tb_axis_source sources[NUM_PORTS];
  saw_tb_scoreboard board;
  string test;

  // Ring state as software keeps it
  bit ring_on[NUM_SITES];
  axi_addr_t dq_base[NUM_SITES];
  axi_addr_t cq_base[NUM_SITES];
  int unsigned dq_size[NUM_SITES];
  int unsigned cq_size[NUM_SITES];
  int unsigned dq_prod[NUM_SITES];
  int unsigned cq_cons[NUM_SITES];
  bit cq_phase[NUM_SITES];
  int unsigned consumed[NUM_SITES];
  bit err_allowed[NUM_SITES];
  int unsigned epoch;
  int unsigned site_epoch[NUM_SITES];

  longint unsigned elapsed;
  longint unsigned timeout_cycles = 64'd5_000_000;

  function new(string name, virtual saw_tb_sys_if system, saw_tb_axil_master registers,
               saw_tb_axi_memory memory, saw_tb_axi_read_port ring_read,
               saw_tb_axi_read_port template_read, saw_tb_axi_write_port ring_write);
    test     = name;
    sys      = system;
    axil     = registers;
    mem      = memory;
    mq_read  = ring_read;
    mt_read  = template_read;
    mq_write = ring_write;
    board    = new();
  endfunction

  // ---------------------------------------------------------------------------
  // Background processes
  // ---------------------------------------------------------------------------
  task start();
    axil.idle();
    fork
      mq_read.run();
      mt_read.run();
      mq_write.run();
      watchdog();
    join_none
    foreach (sources[p]) begin
      automatic int port = p;
      fork
        sources[port].run();
      join_none
    end
    for (int s = 0; s < NUM_SITES; s++) begin
      automatic int site = s;
      fork
        drain(site);
      join_none
    end
  endtask

  task watchdog();
    forever begin
      @(posedge sys.clk);
      elapsed++;
      if (elapsed > timeout_cycles) begin
        check_fail($sformatf("watchdog expired after %0d cycles", elapsed));
        board.report_missing();
        finish();
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Completion ring service
  // ---------------------------------------------------------------------------
  task drain(int site);
    forever begin
      @(posedge sys.clk);
      if (ring_on[site] && sys.rst_n && sys.irq[site]) begin
        service(site);
        // The interrupt is a flop, so let a cleared status reach it
        repeat (8) @(posedge sys.clk);
      end
    end
  endtask

  task service(int site);
    int unsigned my_epoch;
    int resp;
    word_t status;
    word_t prod;
    int unsigned avail;
    record_t words;
    axi_addr_t addr;
    longint unsigned posted;

    my_epoch = epoch + site_epoch[site];
    axil.lock();
    axil.read(site_reg(site, REG_IRQ_STATUS), status, resp);
    if (resp != 0 || my_epoch != epoch + site_epoch[site]) begin
      axil.unlock();
      return;
    end
    if (status[1:0] == 2'b00) begin
      check_fail($sformatf("site %0d interrupt with IRQ_STATUS clear", site));
    end
    if (status[1]) begin
      if (!err_allowed[site]) check_fail($sformatf("site %0d raised an error interrupt", site));
      axil.write(site_reg(site, REG_IRQ_ENABLE), 32'h1, resp);
    end
    if (status[0]) axil.write(site_reg(site, REG_IRQ_STATUS), 32'h1, resp);
    axil.read(site_reg(site, REG_CQ_PROD), prod, resp);
    axil.unlock();
    if (resp != 0 || my_epoch != epoch + site_epoch[site]) return;

    avail = (32'(prod[15:0]) + cq_size[site] - cq_cons[site]) % cq_size[site];
    if (32'(prod[15:0]) >= cq_size[site]) begin
      check_fail($sformatf("site %0d CQ_PROD %0d outside the ring", site, prod));
      return;
    end
    if (consumed[site] + avail > mq_write.okay_count[site]) begin
      check_fail($sformatf(
                 "site %0d CQ_PROD shows %0d records but %0d writes have completed",
                 site,
                 consumed[site] + avail,
                 mq_write.okay_count[site]
                 ));
    end

    for (int unsigned n = 0; n < avail; n++) begin
      addr = cq_base[site] + axi_addr_t'(32 * cq_cons[site]);
      for (int i = 0; i < 8; i++) words[i] = mem.peek32(addr + axi_addr_t'(4 * i));
      if (words[7][31] != cq_phase[site]) begin
        check_fail($sformatf(
                   "site %0d ring entry %0d has phase bit %0d, expected %0d",
                   site,
                   cq_cons[site],
                   words[7][31],
                   cq_phase[site]
                   ));
      end
      posted = mq_write.done_cycle.exists(addr) ? mq_write.done_cycle[addr] : sys.cycle;
      board.receive(site, words, posted);
      consumed[site]++;
      cq_cons[site]++;
      if (cq_cons[site] == cq_size[site]) begin
        cq_cons[site]  = 0;
        cq_phase[site] = !cq_phase[site];
      end
    end

    axil.lock();
    if (my_epoch == epoch + site_epoch[site]) begin
      axil.write(site_reg(site, REG_CQ_CONS), cq_cons[site], resp);
    end
    axil.unlock();
  endtask

  // ---------------------------------------------------------------------------
  // Register access with checks
  // ---------------------------------------------------------------------------
  task reg_write(logic [15:0] addr, word_t data, int expect_resp, logic [3:0] strb = 4'hF);
    int resp;
    axil.lock();
    axil.write(addr, data, resp, strb);
    axil.unlock();
    check(resp == expect_resp, $sformatf(
          "write %h = %h answered %0d, expected %0d", addr, data, resp, expect_resp));
  endtask

  task reg_read(logic [15:0] addr, output word_t data, output int resp);
    axil.lock();
    axil.read(addr, data, resp);
    axil.unlock();
  endtask

  task reg_check(logic [15:0] addr, word_t value, word_t mask);
    word_t data;
    int resp;
    reg_read(addr, data, resp);
    check(resp == 0 && (data & mask) == (value & mask), $sformatf(
          "read %h = %h (response %0d), expected %h under mask %h", addr, data, resp, value, mask));
  endtask

  task reg_poll(logic [15:0] addr, word_t value, word_t mask, longint unsigned limit);
    word_t data;
    int resp;
    longint unsigned first;
    first = sys.cycle;
    forever begin
      reg_read(addr, data, resp);
      if (resp == 0 && (data & mask) == (value & mask)) begin
        check_pass();
        return;
      end
      if (sys.cycle - first > limit) begin
        check_fail($sformatf(
                   "poll of %h timed out at %h, expected %h under mask %h", addr, data, value, mask
                   ));
        return;
      end
      repeat (16) @(posedge sys.clk);
    end
  endtask

  // State of every site, printed when records are missing
  task show_state();
    word_t value;
    int resp;
    string text;
    for (int site = 0; site < NUM_SITES; site++) begin
      text = $sformatf(
          "site %0d: irq %0d, %0d records taken, %0d writes done, ring index %0d",
          site,
          sys.irq[site],
          consumed[site],
          mq_write.okay_count[site],
          cq_cons[site]
      );
      reg_read(site_reg(site, REG_CQ_PROD), value, resp);
      text = {text, $sformatf(", CQ_PROD %0d", value)};
      reg_read(site_reg(site, REG_IRQ_STATUS), value, resp);
      text = {text, $sformatf(", IRQ_STATUS %0h", value)};
      reg_read(site_reg(site, 16'h030), value, resp);
      text = {text, $sformatf(", DQ_CONS %0d", value)};
      reg_read(site_reg(site, 16'h09C), value, resp);
      text = {text, $sformatf(", CAP_COMMITTED %0d, CTX_STATUS", value)};
      for (int ctx = 0; ctx < CTX_PER_SITE; ctx++) begin
        reg_read(site_reg(site, 16'(16'h114 + 16'h20 * ctx)), value, resp);
        text = {text, $sformatf(" %0h", value)};
      end
      $display("tb_top %s: %s", test, text);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Rings and descriptors
  // ---------------------------------------------------------------------------
  task ring_setup(int site, axi_addr_t dq, int unsigned dq_entries, axi_addr_t cq,
                  int unsigned cq_entries);
    dq_base[site]  = dq;
    cq_base[site]  = cq;
    dq_size[site]  = dq_entries;
    cq_size[site]  = cq_entries;
    dq_prod[site]  = 0;
    cq_cons[site]  = 0;
    cq_phase[site] = 1;
    consumed[site] = 0;
    mq_write.watch(site, cq, cq + axi_addr_t'(32 * cq_entries));
    reg_write(site_reg(site, REG_DQ_BASE_LO), dq[31:0], 0);
    reg_write(site_reg(site, REG_DQ_BASE_HI), 32'(dq[39:32]), 0);
    reg_write(site_reg(site, REG_DQ_SIZE), dq_entries, 0);
    reg_write(site_reg(site, REG_CQ_BASE_LO), cq[31:0], 0);
    reg_write(site_reg(site, REG_CQ_BASE_HI), 32'(cq[39:32]), 0);
    reg_write(site_reg(site, REG_CQ_SIZE), cq_entries, 0);
    ring_on[site] = 1;
  endtask

  task put_descriptor(int site, record_t words);
    axi_addr_t addr;
    addr = dq_base[site] + axi_addr_t'(32 * dq_prod[site]);
    for (int i = 0; i < 8; i++) mem.poke32(addr + axi_addr_t'(4 * i), words[i]);
    dq_prod[site] = (dq_prod[site] + 1) % dq_size[site];
  endtask

  // ---------------------------------------------------------------------------
  // Global reset in mid-traffic
  // ---------------------------------------------------------------------------
  task global_reset(int unsigned cycles);
    epoch++;
    foreach (ring_on[s]) ring_on[s] = 0;
    foreach (sources[p]) sources[p].stop();
    axil.idle();
    mq_read.reset();
    mt_read.reset();
    mq_write.reset();
    mq_write.unwatch_all();
    board.restart();
    sys.rst_n <= 1'b0;
    repeat (cycles) @(posedge sys.clk);
    sys.rst_n <= 1'b1;
  endtask

  // Site reset through SITE_CTRL, then a normal access right after it ends
  task site_reset(int site, longint unsigned limit);
    word_t data;
    int resp;
    longint unsigned first;
    site_epoch[site]++;
    ring_on[site] = 0;
    if (site < NUM_PORTS) sources[site].check_ready = 0;
    reg_write(site_reg(site, 16'h000), 32'h2, 0);
    first = sys.cycle;
    forever begin
      reg_read(site_reg(site, 16'h000), data, resp);
      if (resp == 0 && !data[1]) break;
      if (sys.cycle - first > limit) begin
        check_fail($sformatf("site %0d reset did not complete in %0d cycles", site, limit));
        return;
      end
    end
    check_pass();
    $display("tb_top %s: site %0d reset took %0d cycles", test, site, sys.cycle - first);
    board.restart_site(site);
  endtask

  // A write and a read presented together in the first cycle after reset
  task first_access(logic [15:0] waddr, word_t wdata, logic [15:0] raddr, word_t rvalue);
    int wresp;
    int rresp;
    word_t rdata;
    axil.lock();
    fork
      axil.write(waddr, wdata, wresp);
      axil.read(raddr, rdata, rresp);
    join
    axil.unlock();
    check(wresp == 0, $sformatf("first write after reset answered %0d", wresp));
    check(rresp == 0 && rdata == rvalue, $sformatf(
          "first read after reset returned %h (response %0d), expected %h", rdata, rresp, rvalue));
  endtask

  // ---------------------------------------------------------------------------
  // Measurements over job records
  // ---------------------------------------------------------------------------
  function automatic void utilization(word_t mask, word_t value, int unsigned permille);
    longint unsigned pulses;
    word_t first_ready;
    word_t last_done;
    longint unsigned span;
    bit any;
    pulses = 0;
    any = 0;
    first_ready = '0;
    last_done = '0;
    foreach (board.jobs[i]) begin
      if ((board.jobs[i].tag & mask) != value) continue;
      if (!any || board.jobs[i].ready_cycle < first_ready) first_ready = board.jobs[i].ready_cycle;
      if (!any || board.jobs[i].done_cycle > last_done) last_done = board.jobs[i].done_cycle;
      pulses += longint'(board.jobs[i].pulses);
      any = 1;
    end
    if (!any || last_done <= first_ready) begin
      check_fail("no job records to measure utilization from");
      return;
    end
    span = 64'(last_done - first_ready);
    $display("tb_top %s: correlator busy %0d.%0d %% (%0d pulses x %0d cycles in %0d cycles)", test,
             (pulses * PULSE_WORK_EXH * 1000 / span) / 10,
             (pulses * PULSE_WORK_EXH * 1000 / span) % 10, pulses, PULSE_WORK_EXH, span);
    check(pulses * PULSE_WORK_EXH * 1000 >= span * permille, $sformatf(
          "correlator busy below %0d permille", permille));
  endfunction

  function automatic void deadline(word_t mask, word_t value, longint unsigned least,
                                   longint unsigned limit);
    bit any;
    longint unsigned took;
    any = 0;
    foreach (board.jobs[i]) begin
      if ((board.jobs[i].tag & mask) != value) continue;
      any  = 1;
      took = 64'(board.jobs[i].done_cycle - board.jobs[i].ready_cycle);
      $display("tb_top %s: job %h on site %0d took %0d cycles from ready to record (%0d to %0d)",
               test, board.jobs[i].tag, board.jobs[i].site, took, least, limit);
      check(took >= least && took <= limit, $sformatf(
            "job %h took %0d cycles, outside %0d to %0d", board.jobs[i].tag, took, least, limit));
    end
    if (!any) check_fail("no job records to check the cycle span on");
  endfunction

  // ---------------------------------------------------------------------------
  // Script runner
  // ---------------------------------------------------------------------------
  task run_script(string file);
    int fd;
    int rc;
    string op;
    string text;
    logic [63:0] a, b, c, d, e;
    record_t words;

    fd = $fopen(file, "r");
    if (fd == 0) begin
      check_fail($sformatf("cannot open script %s", file));
      return;
    end
    forever begin
      rc = $fscanf(fd, "%s", op);
      if (rc != 1) break;
      case (op)
        "#":   rc = $fgets(text, fd);
        "TIMEOUT": begin
          rc = $fscanf(fd, "%d", a);
          timeout_cycles = elapsed + 64'(a);
        end
        "W": begin
          rc = $fscanf(fd, "%h %h", a, b);
          reg_write(a[15:0], b[31:0], 0);
        end
        "WR": begin
          rc = $fscanf(fd, "%h %h %d", a, b, c);
          reg_write(a[15:0], b[31:0], int'(c));
        end
        "WS": begin
          rc = $fscanf(fd, "%h %h %h %d", a, b, c, d);
          reg_write(a[15:0], b[31:0], int'(d), c[3:0]);
        end
        "R": begin
          rc = $fscanf(fd, "%h %h %h", a, b, c);
          reg_check(a[15:0], b[31:0], c[31:0]);
        end
        "RR": begin
          word_t data;
          int resp;
          rc = $fscanf(fd, "%h %d", a, b);
          reg_read(a[15:0], data, resp);
          check(resp == int'(b), $sformatf("read %h answered %0d, expected %0d", a[15:0], resp, b));
        end
        "POLL": begin
          rc = $fscanf(fd, "%h %h %h %d", a, b, c, d);
          reg_poll(a[15:0], b[31:0], c[31:0], d);
        end
        "RING": begin
          rc = $fscanf(fd, "%d %h %d %h %d", a, b, c, d, e);
          ring_setup(int'(a), b[AXI_ADDR_W-1:0], int'(c), d[AXI_ADDR_W-1:0], int'(e));
        end
        "DESC": begin
          rc = $fscanf(fd, "%d", a);
          for (int i = 0; i < 8; i++) rc += $fscanf(fd, "%h", words[i]);
          put_descriptor(int'(a), words);
        end
        "KICK": begin
          rc = $fscanf(fd, "%d", a);
          reg_write(site_reg(int'(a), REG_DQ_PROD), dq_prod[int'(a)], 0);
        end
        "SRC": begin
          rc = $fscanf(fd, "%d %s %d", a, text, b);
          sources[int'(a)].load(text, int'(b));
        end
        "SRCCHK": begin
          rc = $fscanf(fd, "%d", a);
          sources[int'(a)].check_ready = 1;
        end
        "SRCWAIT": begin
          rc = $fscanf(fd, "%d", a);
          while (!sources[int'(a)].done()) @(posedge sys.clk);
        end
        "WAIT": begin
          rc = $fscanf(fd, "%d", a);
          repeat (int'(a)) @(posedge sys.clk);
        end
        "WAITREC": begin
          longint unsigned first;
          rc = $fscanf(fd, "%d", a);
          first = sys.cycle;
          while (board.missing() != 0 && sys.cycle - first < a) @(posedge sys.clk);
          if (board.missing() != 0) begin
            check_fail($sformatf("%0d records still missing after %0d cycles", board.missing(), a));
            board.report_missing();
            show_state();
          end
        end
        "WAITCOUNT": begin
          rc = $fscanf(fd, "%d", a);
          while (64'(board.received) < a && elapsed < timeout_cycles) @(posedge sys.clk);
        end
        "MEMCFG": begin
          rc = $fscanf(fd, "%d %d %d %d", a, b, c, d);
          mem.lat_min = int'(a);
          mem.lat_max = int'(b);
          mem.stall_pct = int'(c);
          mem.interleave = d[0];
        end
        "MEMERR": begin
          saw_tb_err_range_t range;
          rc = $fscanf(fd, "%h %h %d", a, b, c);
          range.low = a[AXI_ADDR_W-1:0];
          range.high = b[AXI_ADDR_W-1:0];
          range.resp = c[1:0];
          mem.errors.push_back(range);
        end
        "ERRALLOW": begin
          rc = $fscanf(fd, "%d", a);
          err_allowed[int'(a)] = 1;
        end
        "RESET": begin
          rc = $fscanf(fd, "%d", a);
          global_reset(int'(a));
        end
        "SITERESET": begin
          rc = $fscanf(fd, "%d %d", a, b);
          site_reset(int'(a), b);
        end
        "FIRST": begin
          rc = $fscanf(fd, "%h %h %h %h", a, b, c, d);
          first_access(a[15:0], b[31:0], c[15:0], d[31:0]);
        end
        "UTIL": begin
          rc = $fscanf(fd, "%h %h %d", a, b, c);
          utilization(a[31:0], b[31:0], int'(c));
        end
        "DEADLINE": begin
          rc = $fscanf(fd, "%h %h %d %d", a, b, c, d);
          deadline(a[31:0], b[31:0], c, d);
        end
        "END": break;
        default: begin
          check_fail($sformatf("unknown script command %s", op));
          rc = $fgets(text, fd);
        end
      endcase
    end
    $fclose(fd);
  endtask

  task finish();
    board.close_dump();
    $display("tb_top %s: %0d passed, %0d failed", test, checks_passed, checks_failed);
    if (checks_failed != 0 || checks_passed == 0) $fatal(1);
    $finish;
  endtask

endclass
