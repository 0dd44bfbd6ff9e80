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
  bit held[NUM_SITES];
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
      sources[port].sys = sys;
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
      if (ring_on[site] && !held[site] && sys.rst_n && sys.irq[site]) begin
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
    longint unsigned offered;
    int unsigned open_writes;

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
      offered = mq_write.offer_cycle.exists(addr) ? mq_write.offer_cycle[addr] : 0;
      open_writes = mq_write.offer_open.exists(addr) ? mq_write.offer_open[addr] : 0;
      board.receive(site, words, posted, offered, open_writes);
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

  // Poll with a short gap and bracket the change: mark holds the cycle the
  // last read that missed the value was started, mark + 1 the cycle the
  // first read that saw it returned
  task reg_poll_mark(int mark, logic [15:0] addr, word_t value, word_t mask,
                     longint unsigned limit);
    word_t data;
    int resp;
    longint unsigned first;
    longint unsigned started;
    bit missed;
    first  = sys.cycle;
    missed = 0;
    forever begin
      started = sys.cycle;
      reg_read(addr, data, resp);
      if (resp == 0 && (data & mask) == (value & mask)) break;
      time_marks[mark] = started;
      missed = 1;
      if (sys.cycle - first > limit) begin
        check_fail($sformatf(
                   "poll of %h timed out at %h, expected %h under mask %h", addr, data, value, mask
                   ));
        return;
      end
      repeat (2) @(posedge sys.clk);
    end
    time_marks[mark+1] = sys.cycle;
    if (!missed) begin
      check_fail($sformatf("poll of %h saw %h at its first read, so the change is not bracketed",
                           addr, value));
      return;
    end
    check_pass();
    $display("tb_top %s: %h reached %h between cycles %0d and %0d", test, addr, value,
             time_marks[mark], time_marks[mark+1]);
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

  // ---------------------------------------------------------------------------
  // Template fills since the last mark
  // ---------------------------------------------------------------------------
  function automatic int fill_count(axi_addr_t low, axi_addr_t high);
    int count;
    count = 0;
    foreach (mt_read.ar_log[i]) begin
      if (mt_read.ar_log[i] >= low && mt_read.ar_log[i] < high) count++;
    end
    return count;
  endfunction

  function automatic void fill_check(axi_addr_t low, axi_addr_t high, axi_addr_t lines[$]);
    axi_addr_t seen[$];
    longint unsigned issued[$];
    string text;
    bit matched;
    foreach (mt_read.ar_log[i]) begin
      if (mt_read.ar_log[i] >= low && mt_read.ar_log[i] < high) begin
        seen.push_back(mt_read.ar_log[i]);
        issued.push_back(mt_read.ar_at[mt_read.ar_serial[i]]);
      end
    end
    text = "";
    foreach (seen[i]) text = {text, $sformatf(" %0h", seen[i])};
    $display("tb_top %s: %0d fills of %h to %h:%s", test, seen.size(), low, high, text);

    // Misses may be issued out of access order, so compare the lines filled
    matched = (seen.size() == lines.size());
    if (!matched) begin
      check_fail($sformatf(
                 "%0d fills of %h to %h, the model expects %0d", seen.size(), low, high, lines.size()
                 ));
    end else begin
      axi_addr_t sorted[$];
      sorted = seen;
      sorted.sort();
      lines.sort();
      foreach (lines[i]) begin
        if (sorted[i] != lines[i]) begin
          check_fail($sformatf(
                     "line %0d filled of %h to %h is %h, the model expects %h", i, low, high, sorted[i],
                     lines[i]));
          matched = 0;
          break;
        end
      end
    end
    if (matched) begin
      check_pass();
      return;
    end

    // Issue cycles of the fills, to place the ones the model did not expect
    text = "";
    foreach (seen[i]) text = {text, $sformatf(" %0h@%0d", seen[i], issued[i])};
    $display("tb_top %s: fills of %h to %h with their issue cycles:%s", test, low, high, text);
  endfunction

  // Fills of a group of lines, such as one context's lines of one set,
  // against a limit
  function automatic void fill_bound(int unsigned group, int unsigned limit, axi_addr_t lines[$]);
    int unsigned count;
    count = 0;
    foreach (mt_read.ar_log[i]) begin
      foreach (lines[k]) begin
        if (mt_read.ar_log[i] == lines[k]) count++;
      end
    end
    if (count > limit) begin
      check_fail($sformatf("%0d fills of group %0d, at most %0d allowed", count, group, limit));
      return;
    end
    check_pass();
  endfunction

  function automatic void done_order(word_t first_tag, word_t second_tag);
    int first;
    int second;
    first  = -1;
    second = -1;
    foreach (board.jobs[i]) begin
      if (board.jobs[i].tag == first_tag) first = i;
      if (board.jobs[i].tag == second_tag) second = i;
    end
    if (first < 0 || second < 0) begin
      check_fail($sformatf("no job records %h and %h to order", first_tag, second_tag));
      return;
    end
    $display("tb_top %s: job %h ready %0d done %0d, job %h ready %0d done %0d", test, first_tag,
             board.jobs[first].ready_cycle, board.jobs[first].done_cycle, second_tag,
             board.jobs[second].ready_cycle, board.jobs[second].done_cycle);
    check(board.jobs[first].done_cycle - board.jobs[second].done_cycle > 32'h8000_0000, $sformatf(
          "job %h did not finish before job %h", first_tag, second_tag));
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
  // Real-time latency, shares and segment use under a flooding port
  // ---------------------------------------------------------------------------
  longint unsigned share_mark;
  int unsigned     share_mark_index;
  bit seg_watching;
  int unsigned seg_samples;
  int unsigned seg_peak;
  int seg_slack_least;

  // Latency of every matching job against its own work plus a fixed slack
  function automatic void rt_bound(word_t mask, word_t value, longint unsigned work,
                                   longint unsigned slack, int unsigned least, bit exempt_overrun);
    int unsigned count;
    int unsigned abandoned;
    longint unsigned took;
    longint unsigned extra;
    longint unsigned worst;
    word_t worst_tag;
    count = 0;
    abandoned = 0;
    worst = 0;
    worst_tag = '0;
    foreach (board.jobs[i]) begin
      if ((board.jobs[i].tag & mask) != value) continue;
      if (exempt_overrun && board.jobs[i].word0[24]) begin
        abandoned++;
        continue;
      end
      count++;
      took  = 64'(board.jobs[i].done_cycle - board.jobs[i].ready_cycle);
      extra = (took > board.jobs[i].pulses * work) ? took - board.jobs[i].pulses * work : 0;
      if (extra >= worst) begin
        worst = extra;
        worst_tag = board.jobs[i].tag;
      end
      check(board.jobs[i].word0[26] && !board.jobs[i].word0[24], $sformatf(
            "job %h on site %0d did not complete as real-time", board.jobs[i].tag,
            board.jobs[i].site));
      check(extra <= slack, $sformatf(
            "job %h on site %0d took %0d cycles for %0d pulses, %0d over its work, limit %0d",
            board.jobs[i].tag, board.jobs[i].site, took, board.jobs[i].pulses, extra, slack));
    end
    $display("tb_top %s: %0d real-time jobs, worst %0d cycles over own work (job %h), limit %0d, margin %0d, %0d abandoned",
             test, count, worst, worst_tag, slack, longint'(slack) - longint'(worst), abandoned);
    check(count >= least, $sformatf("%0d real-time jobs measured, at least %0d expected", count,
                                    least));
  endfunction

  // Share of correlator work in the pulse records posted between two pulse
  // records of the anchor site, the first after the mark and the first that
  // closes the span
  function automatic void share_check(int anchor, longint unsigned span, int unsigned permille,
                                      int sites[$], int weights[$], int work[$]);
    longint unsigned first;
    longint unsigned last;
    longint unsigned count[$];
    longint unsigned total;
    int weight_sum;
    real share;
    real ideal;
    real error;
    bit found;
    // Records from the mark on only, because the cycle count restarts at a
    // global reset and a run before it would be counted again
    found = 0;
    for (int i = int'(share_mark_index); i < board.posted_log.size(); i++) begin
      if (board.posted_log[i].site != anchor || board.posted_log[i].word0[7:0] != REC_PULSE ||
          board.posted_log[i].posted < share_mark)
        continue;
      if (!found) begin
        first = board.posted_log[i].posted;
        found = 1;
      end else if (board.posted_log[i].posted >= first + span) begin
        last = board.posted_log[i].posted;
        break;
      end
    end
    if (!found || last < first + span) begin
      check_fail($sformatf("site %0d pulse records do not span %0d cycles after the mark", anchor,
                           span));
      return;
    end
    total = 0;
    weight_sum = 0;
    foreach (sites[k]) begin
      count.push_back(0);
      weight_sum += weights[k];
      for (int i = int'(share_mark_index); i < board.posted_log.size(); i++) begin
        if (board.posted_log[i].site == sites[k] && board.posted_log[i].word0[7:0] == REC_PULSE &&
            board.posted_log[i].posted > first && board.posted_log[i].posted <= last)
          count[k]++;
      end
      total += count[k] * longint'(work[k]);
    end
    $display("tb_top %s: shares over cycles %0d to %0d (%0d), correlator work %0d.%0d %%", test,
             first, last, last - first, total * 1000 / (last - first) / 10,
             total * 1000 / (last - first) % 10);
    foreach (sites[k]) begin
      share = real'(count[k] * longint'(work[k])) / real'(total);
      ideal = real'(weights[k]) / real'(weight_sum);
      error = 100.0 * (share - ideal) / ideal;
      $display("tb_top %s: site %0d weight %0d: %0d pulses, share %0.4f, ideal %0.4f, error %0.2f %%",
               test, sites[k], weights[k], count[k], share, ideal, error);
      check(error <= 0.1 * real'(permille) && error >= -0.1 * real'(permille), $sformatf(
            "site %0d share %0.4f is not within %0d permille of %0.4f", sites[k], share, permille,
            ideal));
    end
  endfunction

  // Segment counts sampled while the flooding site runs. The registers are read
  // one after another, so each sample allows one allocation per site in flight.
  task seg_watch(int flooder, int unsigned interval, int unsigned quota, int unsigned reserve[$]);
    word_t data;
    word_t free_count;
    int resp;
    int unreserved;
    int unsigned used[$];
    seg_watching = 1;
    seg_samples = 0;
    seg_peak = 0;
    seg_slack_least = 256;
    while (seg_watching) begin
      repeat (interval) @(posedge sys.clk);
      if (!seg_watching) break;
      used = {};
      for (int s = 0; s < NUM_SITES; s++) begin
        reg_read(16'(16'h1C0 + 4 * s), data, resp);
        if (resp != 0) check_fail($sformatf("SEG_USED of site %0d answered %0d", s, resp));
        used.push_back(int'(data[8:0]));
      end
      reg_read(16'h018, free_count, resp);
      if (resp != 0) check_fail($sformatf("SEG_FREE answered %0d", resp));
      unreserved = 0;
      for (int s = 0; s < NUM_SITES; s++) begin
        if (s != flooder && int'(reserve[s]) > int'(used[s])) unreserved += int'(reserve[s]) - int'(used[s]);
      end
      seg_samples++;
      if (used[flooder] > seg_peak) seg_peak = used[flooder];
      if (int'(free_count[8:0]) - unreserved < seg_slack_least)
        seg_slack_least = int'(free_count[8:0]) - unreserved;
      check(used[flooder] <= quota, $sformatf(
            "flooding site %0d holds %0d segments over its quota %0d", flooder, used[flooder], quota));
      check(int'(free_count[8:0]) + 2 * (NUM_SITES - 1) >= unreserved, $sformatf(
            "%0d free segments with %0d reserved for the other sites", free_count[8:0], unreserved));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Site resets, site errors and their effect on other sites
  // ---------------------------------------------------------------------------
  longint unsigned time_marks[int];
  int unsigned fill_marks[int];
  bit quiet_watch[NUM_SITES];

  // The site's port takes no beat until the watch ends
  task quiet_loop(int site);
    repeat (2) @(posedge sys.clk);
    while (quiet_watch[site]) begin
      if (sources[site].vif.tready !== 1'b0) begin
        check_fail($sformatf("port %0d TREADY high while its site is in reset", site));
        quiet_watch[site] = 0;
      end
      @(posedge sys.clk);
    end
  endtask

  task site_reset_start(int site);
    site_epoch[site]++;
    ring_on[site] = 0;
    sources[site].check_ready = 0;
    reg_write(site_reg(site, 16'h000), 32'h2, 0);
    quiet_watch[site] = 1;
    fork
      quiet_loop(site);
    join_none
  endtask

  // Back-to-back accesses until one is served, which must see the reset done.
  // A write is read back, so a register restored after it would show.
  task site_reset_wait(int site, longint unsigned limit, bit write_first, logic [15:0] addr,
                       word_t value);
    word_t data;
    int resp;
    int refused;
    longint unsigned first;
    first = sys.cycle;
    refused = 0;
    forever begin
      if (write_first) begin
        axil.lock();
        axil.write(addr, value, resp);
        axil.unlock();
      end else begin
        reg_read(addr, data, resp);
      end
      if (resp == 0) break;
      if (resp != int'(RESP_SLVERR)) check_fail($sformatf("access %h answered %0d", addr, resp));
      refused++;
      if (sys.cycle - first > limit) begin
        check_fail($sformatf("site %0d still refused access after %0d cycles", site, limit));
        quiet_watch[site] = 0;
        return;
      end
    end
    quiet_watch[site] = 0;
    if (write_first) reg_read(addr, data, resp);
    check(resp == 0 && data == value, $sformatf(
          "first access to %h after the reset of site %0d read %h (response %0d), expected %h",
          addr, site, data, resp, value));
    reg_read(site_reg(site, 16'h000), data, resp);
    check(resp == 0 && data[1] == 1'b0, $sformatf(
          "site %0d SITE_CTRL reads %h after its first served access", site, data));
    $display("tb_top %s: site %0d served again %0d cycles after the wait began, %0d accesses refused",
             test, site, sys.cycle - first, refused);
    board.restart_site(site);
  endtask

  // Poll SITE_STATUS until HALTED, refused while the abort runs
  task halt_wait(int site, longint unsigned limit, word_t status);
    word_t data;
    int resp;
    int refused;
    longint unsigned first;
    first = sys.cycle;
    refused = 0;
    forever begin
      reg_read(site_reg(site, 16'h004), data, resp);
      if (resp == 0 && data[1]) break;
      if (resp != 0) refused++;
      if (sys.cycle - first > limit) begin
        check_fail($sformatf("site %0d not halted after %0d cycles, SITE_STATUS %h", site, limit,
                             data));
        return;
      end
    end
    check(data == status, $sformatf("site %0d halted with SITE_STATUS %h, expected %h", site, data,
                                    status));
    ready_halt_read(site);
    reg_read(site_reg(site, 16'h000), data, resp);
    check(resp == 0 && data[1:0] == 2'b00, $sformatf(
          "halted site %0d SITE_CTRL reads %h (response %0d), expected 0", site, data, resp));
    $display("tb_top %s: site %0d halted %0d cycles after the wait began, %0d reads refused", test,
             site, sys.cycle - first, refused);
  endtask

  // Template fills since the fill mark, each line once
  function automatic void fill_lines(int mark, axi_addr_t low, axi_addr_t high, int unsigned lines);
    bit seen[axi_addr_t];
    int unsigned count;
    int unsigned repeats;
    count = 0;
    repeats = 0;
    for (int i = int'(fill_marks[mark]); i < mt_read.ar_log.size(); i++) begin
      if (mt_read.ar_log[i] < low || mt_read.ar_log[i] >= high) continue;
      count++;
      if (seen.exists(mt_read.ar_log[i] >> 6)) repeats++;
      seen[mt_read.ar_log[i]>>6] = 1;
    end
    $display("tb_top %s: %0d fills of %h to %h since the mark, %0d repeated, the model expects %0d",
             test, count, low, high, repeats, lines);
    check(count == lines && repeats == 0, $sformatf(
          "%0d fills (%0d repeated) of %h to %h, the model expects %0d distinct lines", count,
          repeats, low, high, lines));
  endfunction

  // A fill of the range issued since the fill mark, after the first ones
  // skipped, that is still outstanding from the cycle the tagged job became
  // ready until a number of cycles later
  function automatic void mid_fill(int mark, axi_addr_t low, axi_addr_t high, int unsigned skip,
                                   word_t tag, int unsigned hold);
    bit any;
    bit found;
    word_t ready;
    longint issued;
    longint ended;
    int unsigned passed;
    any   = 0;
    found = 0;
    foreach (board.jobs[i]) begin
      if (board.jobs[i].tag != tag) continue;
      any    = 1;
      ready  = board.jobs[i].ready_cycle;
      passed = 0;
      for (int k = int'(fill_marks[mark]); k < mt_read.ar_log.size() && !found; k++) begin
        int unsigned serial;
        if (mt_read.ar_log[k] < low || mt_read.ar_log[k] >= high) continue;
        if (passed++ < skip) continue;
        serial = mt_read.ar_serial[k];
        issued = longint'(int'(ready - word_t'(mt_read.ar_at[serial])));
        ended  = mt_read.last_at.exists(serial) ?
            longint'(int'(word_t'(mt_read.last_at[serial]) - ready)) : longint'(hold);
        if (issued >= 0 && ended >= longint'(hold)) begin
          found = 1;
          $display("tb_top %s: job %h ready at %0d, fill %h issued %0d cycles before, answered %0d after",
                   test, tag, ready, mt_read.ar_log[k], issued, ended);
        end
      end
      check(found, $sformatf(
            "no fill of %h to %h since mark %0d, after %0d, outstanding from the ready cycle %0d of job %h for %0d cycles",
            low, high, mark, skip, ready, tag, hold));
    end
    if (!any) check_fail($sformatf("no job record %h to time the fills against", tag));
  endfunction

  // Cycles of one site's records in a run with a fault against the same
  // records of a run without it, each counted from its own mark. A job record
  // gives its DONE_CYCLE, a pulse record the cycle its write completed.
  function automatic longint record_time(int index, int mark);
    if (board.record_log[index].word0[7:0] == REC_JOB)
      return longint'(board.record_log[index].word5) - longint'(time_marks[mark]);
    return longint'(board.record_log[index].posted) - longint'(time_marks[mark]);
  endfunction

  function automatic void disturbance(int site, word_t mask, word_t clean, word_t faulty,
                                      int clean_mark, int faulty_mark, longint limit);
    int unsigned count;
    longint delta;
    longint worst;
    longint best;
    word_t twin;
    bit found;
    count = 0;
    worst = -64'sd1000000;
    best  = 64'sd1000000;
    foreach (board.record_log[i]) begin
      if (board.record_log[i].site != site || (board.record_log[i].tag & mask) != faulty) continue;
      twin  = board.record_log[i].tag ^ faulty ^ clean;
      found = 0;
      foreach (board.record_log[j]) begin
        if (board.record_log[j].site != site || board.record_log[j].tag != twin ||
            board.record_log[j].word0[7:0] != board.record_log[i].word0[7:0] ||
            board.record_log[j].word6[31:16] != board.record_log[i].word6[31:16])
          continue;
        found = 1;
        delta = record_time(i, faulty_mark) - record_time(j, clean_mark);
        count++;
        if (delta > worst) worst = delta;
        if (delta < best) best = delta;
        check(delta <= limit, $sformatf(
              "site %0d record type %0d tag %h index %0d at %0d cycles after the mark, %0d cycles later than without the fault, limit %0d",
              site, board.record_log[i].word0[7:0], board.record_log[i].tag,
              board.record_log[i].word6[31:16], record_time(i, faulty_mark), delta, limit));
        break;
      end
      if (!found) check_fail($sformatf("site %0d record %h has no twin %h", site,
                                       board.record_log[i].tag, twin));
    end
    $display("tb_top %s: site %0d, %0d records against the run without the fault, from %0d to %0d cycles later, limit %0d",
             test, site, count, best, worst, limit);
    check(count > 0, $sformatf("no records of site %0d to compare", site));
  endfunction

  // ---------------------------------------------------------------------------
  // Scheduling around a dispatch stop
  // ---------------------------------------------------------------------------
  // Span of every matching job from the later of its READY_CYCLE and a mark.
  // A nonzero lead requires the job to have been ready that many cycles before
  // the mark, so that the run shows the case it was written for.
  function automatic void span_from(word_t mask, word_t value, int mark, longint unsigned least,
                                    longint unsigned limit, longint unsigned lead);
    bit any;
    word_t from;
    longint unsigned took;
    any = 0;
    foreach (board.jobs[i]) begin
      if ((board.jobs[i].tag & mask) != value) continue;
      any  = 1;
      from = word_t'(time_marks[mark]);
      if (board.jobs[i].ready_cycle - from < 32'h8000_0000) from = board.jobs[i].ready_cycle;
      took = (board.jobs[i].done_cycle - from < 32'h8000_0000) ?
          64'(board.jobs[i].done_cycle - from) : 0;
      $display(
          "tb_top %s: job %h on site %0d ready %0d, mark %0d at %0d, done %0d, %0d cycles from the later (%0d to %0d)",
          test, board.jobs[i].tag, board.jobs[i].site, board.jobs[i].ready_cycle, mark,
          time_marks[mark], board.jobs[i].done_cycle, took, least, limit);
      check(took >= least && took <= limit, $sformatf(
            "job %h took %0d cycles from the later of ready and mark %0d, outside %0d to %0d",
            board.jobs[i].tag, took, mark, least, limit));
      if (lead != 0) begin
        check(longint'(time_marks[mark]) - longint'(board.jobs[i].ready_cycle) >= longint'(lead),
              $sformatf("job %h ready at %0d, not %0d cycles before mark %0d at %0d",
                        board.jobs[i].tag, board.jobs[i].ready_cycle, lead, mark,
                        time_marks[mark]));
      end
    end
    if (!any) check_fail($sformatf("no job records %h under %h to time", value, mask));
  endfunction

  // A pulse record written a number of cycles after a mark, within a range
  function automatic void posted_after(int site, word_t tag, int index, int mark,
                                       longint unsigned least, longint unsigned most);
    longint unsigned after;
    foreach (board.record_log[i]) begin
      if (board.record_log[i].site != site || board.record_log[i].tag != tag ||
          board.record_log[i].word0[7:0] != REC_PULSE ||
          int'(board.record_log[i].word6[31:16]) != index)
        continue;
      after = (board.record_log[i].posted > time_marks[mark]) ?
          board.record_log[i].posted - time_marks[mark] : 0;
      $display(
          "tb_top %s: site %0d pulse %h index %0d written %0d cycles after mark %0d, expected %0d to %0d",
          test, site, tag, index, after, mark, least, most);
      check(board.record_log[i].posted > time_marks[mark] && after >= least && after <= most,
            $sformatf(
            "site %0d pulse %h index %0d written %0d cycles after mark %0d, outside %0d to %0d",
            site,
            tag,
            index,
            after,
            mark,
            least,
            most
            ));
      return;
    end
    check_fail($sformatf("no pulse record %h index %0d of site %0d", tag, index, site));
  endfunction

  // A pulse record written before a mark
  function automatic void posted_by(int site, word_t tag, int index, int mark);
    foreach (board.record_log[i]) begin
      if (board.record_log[i].site != site || board.record_log[i].tag != tag ||
          board.record_log[i].word0[7:0] != REC_PULSE ||
          int'(board.record_log[i].word6[31:16]) != index)
        continue;
      $display("tb_top %s: site %0d pulse %h index %0d written at %0d, mark %0d at %0d", test,
               site, tag, index, board.record_log[i].posted, mark, time_marks[mark]);
      check(board.record_log[i].posted < time_marks[mark], $sformatf(
            "site %0d pulse %h index %0d written at %0d, not before mark %0d at %0d", site, tag,
            index, board.record_log[i].posted, mark, time_marks[mark]));
      return;
    end
    check_fail($sformatf("no pulse record %h index %0d of site %0d", tag, index, site));
  endfunction

  // Cycles taken from a backlogged site between two marks: the sum over its
  // consecutive pulse records of the spacing beyond one pulse of work
  function automatic void taken_from(int site, word_t mask, word_t value, int first_mark,
                                     int last_mark, longint unsigned work,
                                     longint unsigned least, longint unsigned most);
    longint unsigned previous;
    longint unsigned total;
    longint unsigned spacing;
    int unsigned count;
    bit any;
    any   = 0;
    total = 0;
    count = 0;
    foreach (board.record_log[i]) begin
      if (board.record_log[i].site != site || board.record_log[i].word0[7:0] != REC_PULSE ||
          (board.record_log[i].tag & mask) != value ||
          board.record_log[i].posted < time_marks[first_mark] ||
          board.record_log[i].posted > time_marks[last_mark])
        continue;
      if (any) begin
        spacing = board.record_log[i].posted - previous;
        if (spacing > work) begin
          total += spacing - work;
          $display("tb_top %s: site %0d pulse records %0d cycles apart, written at %0d", test, site,
                   spacing, board.record_log[i].posted);
        end
        count++;
      end
      previous = board.record_log[i].posted;
      any = 1;
    end
    $display("tb_top %s: site %0d lost %0d cycles over %0d pulse spacings between marks %0d and %0d, expected %0d to %0d",
             test, site, total, count, first_mark, last_mark, least, most);
    check(count > 0 && total >= least && total <= most, $sformatf(
          "site %0d lost %0d cycles over %0d pulse spacings, outside %0d to %0d", site, total,
          count, least, most));
  endfunction

  // Cycles of pulse records of one job, by index
  function automatic longint pulse_posted(int site, word_t tag, int index);
    foreach (board.record_log[i]) begin
      if (board.record_log[i].site == site && board.record_log[i].tag == tag &&
          board.record_log[i].word0[7:0] == REC_PULSE &&
          int'(board.record_log[i].word6[31:16]) == index)
        return longint'(board.record_log[i].posted);
    end
    return -1;
  endfunction

  // Spacing of a backlogged site's pulse records beyond one pulse of work,
  // summed between two marks
  function automatic longint taken_sum(int site, word_t mask, word_t value, int first_mark,
                                       int last_mark, longint work);
    longint previous;
    longint total;
    bit any;
    any   = 0;
    total = 0;
    foreach (board.record_log[i]) begin
      if (board.record_log[i].site != site || board.record_log[i].word0[7:0] != REC_PULSE ||
          (board.record_log[i].tag & mask) != value ||
          board.record_log[i].posted < time_marks[first_mark] ||
          board.record_log[i].posted > time_marks[last_mark])
        continue;
      if (any && longint'(board.record_log[i].posted) - previous > work)
        total += longint'(board.record_log[i].posted) - previous - work;
      previous = longint'(board.record_log[i].posted);
      any = 1;
    end
    return total;
  endfunction

  // Occupancy of a real-time job after its first two pulses, beside a
  // backlogged site. The first pulse takes at least its work, and runs
  // after the commit of its window (bracketed from marks) and before its
  // record. The second takes from the backlogged site its occupancy, give
  // or take a slack for recompute, switch and record delays. The bounds and
  // the second record's cycle from the commit of its window are kept under
  // the marks for room_at.
  longint room_low[int];
  longint room_second[int];

  function automatic void room_occupancy(int site, word_t tag, int marks, int busy, word_t mask,
                                         word_t value, int first_mark, int last_mark,
                                         longint work, longint slack, longint least,
                                         longint most);
    longint first;
    longint second;
    longint loss;
    longint upper;
    longint lower;
    first  = pulse_posted(site, tag, 0);
    second = pulse_posted(site, tag, 1);
    if (first < 0 || second < 0 || !time_marks.exists(marks) || !time_marks.exists(marks + 3)) begin
      check_fail($sformatf("job %h of site %0d lacks its first two pulse records or commit marks %0d",
                           tag, site, marks));
      return;
    end
    loss  = taken_sum(busy, mask, value, first_mark, last_mark, work);
    upper = (first - longint'(time_marks[marks])) + loss + slack;
    lower = work + loss - slack;
    room_low[marks] = lower;
    room_second[marks] = second - longint'(time_marks[marks+3]);
    $display("tb_top %s: job %h first pulse written %0d cycles after its commit, site %0d lost %0d cycles, occupancy after two pulses %0d to %0d, expected %0d to below %0d",
             test, tag, first - longint'(time_marks[marks]), busy, loss, lower, upper, least, most);
    check(loss > 0 && lower >= least && upper < most, $sformatf(
          "job %h occupancy after two pulses bounded by %0d to %0d, not within %0d to below %0d",
          tag, lower, upper, least, most));
  endfunction

  // Occupancy at the commit of the third window, bracketed from marks + 4,
  // of a run that repeats the reference run up to that commit. Its second
  // record must follow the commit of the second window as in the reference
  // run, within a tolerance, and the occupancy is then at least the
  // reference's lower bound less the cycles from the commit to the record.
  function automatic void room_at(int site, word_t tag, int marks, int reference,
                                  longint tolerance, longint least);
    longint second;
    longint lower;
    second = pulse_posted(site, tag, 1);
    if (second < 0 || !room_low.exists(reference) || !time_marks.exists(marks + 3) ||
        !time_marks.exists(marks + 4)) begin
      check_fail($sformatf("job %h of site %0d lacks its second record, marks %0d or reference %0d",
                           tag, site, marks, reference));
      return;
    end
    lower = room_low[reference] - (second - longint'(time_marks[marks+4])) - tolerance;
    $display("tb_top %s: job %h second pulse written %0d cycles after its commit (%0d in the reference run) and %0d after the third commit, occupancy at that commit at least %0d, expected %0d",
             test, tag, second - longint'(time_marks[marks+3]), room_second[reference],
             second - longint'(time_marks[marks+4]), lower, least);
    check(second - longint'(time_marks[marks+3]) - room_second[reference] <= tolerance &&
          room_second[reference] - (second - longint'(time_marks[marks+3])) <= tolerance,
          $sformatf("job %h second pulse written %0d cycles after its commit, %0d in the reference run",
                    tag, second - longint'(time_marks[marks+3]), room_second[reference]));
    check(lower >= least && second > longint'(time_marks[marks+5]), $sformatf(
          "job %h occupancy at the third commit at least %0d with its second pulse written at %0d, expected at least %0d in flight",
          tag, lower, second, least));
  endfunction

  // ---------------------------------------------------------------------------
  // Warm and cold contexts
  // ---------------------------------------------------------------------------
  int unsigned gen_after_count;
  int unsigned gen_before_count;

  // READY_CYCLE of every matching job a number of cycles after a mark
  function automatic void ready_from(word_t mask, word_t value, int mark, longint least,
                                     longint most);
    bit any;
    longint after;
    any = 0;
    foreach (board.jobs[i]) begin
      if ((board.jobs[i].tag & mask) != value) continue;
      any   = 1;
      after = longint'(int'(board.jobs[i].ready_cycle - word_t'(time_marks[mark])));
      $display("tb_top %s: job %h on site %0d ready %0d cycles after mark %0d, expected %0d to %0d",
               test, board.jobs[i].tag, board.jobs[i].site, after, mark, least, most);
      check(after >= least && after <= most, $sformatf(
            "job %h ready %0d cycles after mark %0d, outside %0d to %0d", board.jobs[i].tag,
            after, mark, least, most));
    end
    if (!any) check_fail($sformatf("no job records %h under %h to time", value, mask));
  endfunction

  // Latest READY_CYCLE of the matching jobs at least a number of cycles
  // after a mark
  function automatic void ready_last(word_t mask, word_t value, int mark, longint least);
    bit any;
    longint after;
    longint latest;
    word_t tag;
    any = 0;
    latest = 0;
    tag = '0;
    foreach (board.jobs[i]) begin
      if ((board.jobs[i].tag & mask) != value) continue;
      after = longint'(int'(board.jobs[i].ready_cycle - word_t'(time_marks[mark])));
      if (!any || after > latest) begin
        latest = after;
        tag = board.jobs[i].tag;
      end
      any = 1;
    end
    if (!any) begin
      check_fail($sformatf("no job records %h under %h to time", value, mask));
      return;
    end
    $display("tb_top %s: latest job %h under %h ready %0d cycles after mark %0d, expected at least %0d",
             test, tag, mask, latest, mark, least);
    check(latest >= least, $sformatf("latest job %h ready %0d cycles after mark %0d, before %0d",
                                     tag, latest, mark, least));
  endfunction

  // Fills of several ranges since a fill mark, their sum within a range and
  // no line fetched twice
  function automatic void fill_span(int mark, int unsigned least, int unsigned most,
                                    axi_addr_t low[$], axi_addr_t high[$]);
    bit seen[axi_addr_t];
    int unsigned count;
    int unsigned repeats;
    count   = 0;
    repeats = 0;
    for (int i = int'(fill_marks[mark]); i < mt_read.ar_log.size(); i++) begin
      foreach (low[k]) begin
        if (mt_read.ar_log[i] < low[k] || mt_read.ar_log[i] >= high[k]) continue;
        count++;
        if (seen.exists(mt_read.ar_log[i] >> 6)) repeats++;
        seen[mt_read.ar_log[i]>>6] = 1;
      end
    end
    $display("tb_top %s: %0d fills of %0d ranges from %h since mark %0d, %0d repeated, expected %0d to %0d",
             test, count, low.size(), low.size() ? low[0] : '0, mark, repeats, least, most);
    check(low.size() > 0 && count >= least && count <= most && repeats == 0, $sformatf(
          "%0d fills (%0d repeated) of %0d ranges from %h since mark %0d, expected %0d to %0d", count,
          repeats, low.size(), low.size() ? low[0] : '0, mark, least, most));
  endfunction

  // A pulse record that reports the given generation must be written at
  // least a number of cycles after a mark; one with another generation is
  // left to the scoreboard
  function automatic void gen_after(int site, word_t tag, int index, int gen, int mark,
                                    longint unsigned least);
    longint after;
    foreach (board.record_log[i]) begin
      if (board.record_log[i].site != site || board.record_log[i].tag != tag ||
          board.record_log[i].word0[7:0] != REC_PULSE ||
          int'(board.record_log[i].word6[31:16]) != index)
        continue;
      after = longint'(board.record_log[i].posted) - longint'(time_marks[mark]);
      if (int'(board.record_log[i].word0[23:16]) != gen) begin
        $display("tb_top %s: site %0d pulse %h index %0d reports GEN %0d, not %0d", test, site,
                 tag, index, board.record_log[i].word0[23:16], gen);
        return;
      end
      gen_after_count++;
      $display("tb_top %s: site %0d pulse %h index %0d GEN %0d written %0d cycles after mark %0d, at least %0d",
               test, site, tag, index, gen, after, mark, least);
      check(after >= longint'(least), $sformatf(
            "site %0d pulse %h index %0d GEN %0d written %0d cycles after mark %0d, before %0d",
            site, tag, index, gen, after, mark, least));
      return;
    end
    check_fail($sformatf("no pulse record %h index %0d of site %0d", tag, index, site));
  endfunction

  // A pulse record that reports the given generation must be written at
  // most a number of cycles after a mark; one with another generation is
  // left to the scoreboard
  function automatic void gen_before(int site, word_t tag, int index, int gen, int mark,
                                     longint unsigned most);
    longint after;
    foreach (board.record_log[i]) begin
      if (board.record_log[i].site != site || board.record_log[i].tag != tag ||
          board.record_log[i].word0[7:0] != REC_PULSE ||
          int'(board.record_log[i].word6[31:16]) != index)
        continue;
      if (int'(board.record_log[i].word0[23:16]) != gen) return;
      after = longint'(board.record_log[i].posted) - longint'(time_marks[mark]);
      gen_before_count++;
      $display("tb_top %s: site %0d pulse %h index %0d GEN %0d written %0d cycles after mark %0d, at most %0d",
               test, site, tag, index, gen, after, mark, most);
      check(after <= longint'(most), $sformatf(
            "site %0d pulse %h index %0d GEN %0d written %0d cycles after mark %0d, beyond %0d",
            site, tag, index, gen, after, mark, most));
      return;
    end
    check_fail($sformatf("no pulse record %h index %0d of site %0d", tag, index, site));
  endfunction

  `include "saw_tb_abort.svh"
  `include "saw_tb_ready.svh"

  // ---------------------------------------------------------------------------
  // Script runner
  // ---------------------------------------------------------------------------
  task run_script(string file);
    int fd;
    int rc;
    string op;
    string text;
    logic [63:0] a, b, c, d, e;
    logic [63:0] f;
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
        "WAITFROM": begin
          rc = $fscanf(fd, "%d %d", a, b);
          wait_from(int'(a), b);
        end
        "FILLWAITFROM": begin
          rc = $fscanf(fd, "%d %h %h %d %d", a, b, c, d, e);
          fill_wait_from(int'(a), b[AXI_ADDR_W-1:0], c[AXI_ADDR_W-1:0], int'(d), e);
        end
        "DONEFROM": begin
          rc = $fscanf(fd, "%h %d %d %d", a, b, c, d);
          done_from(a[31:0], int'(b), longint'(c), longint'(d));
        end
        "INFLIGHT": begin
          logic [63:0] args[17];
          foreach (args[i]) rc += $fscanf(fd, "%h", args[i]);
          in_flight(args[0][AXI_ADDR_W-1:0], args[1][AXI_ADDR_W-1:0], longint'(args[2]),
                    int'(args[3]), int'(args[4]), int'(args[5]), int'(args[6]), int'(args[7]),
                    int'(args[8]), args[9][AXI_ADDR_W-1:0], args[10][AXI_ADDR_W-1:0],
                    args[11][31:0], args[12][31:0], int'(args[13]), args[14][31:0],
                    args[15][31:0], longint'(args[16]));
        end
        "SUSPENDED": begin
          logic [63:0] args[17];
          foreach (args[i]) rc += $fscanf(fd, "%h", args[i]);
          suspended(args[0][AXI_ADDR_W-1:0], args[1][AXI_ADDR_W-1:0], args[2][AXI_ADDR_W-1:0],
                    args[3][AXI_ADDR_W-1:0], int'(args[4]), int'(args[5]), int'(args[6]),
                    int'(args[7]), int'(args[8]), args[9][31:0], args[10][31:0], int'(args[11]),
                    args[12][31:0], args[13][31:0], longint'(args[14]), longint'(args[15]),
                    longint'(args[16]));
        end
        "KEPT": begin
          logic [63:0] args[6];
          axi_addr_t lines[$];
          foreach (args[i]) rc += $fscanf(fd, "%h", args[i]);
          for (int i = 0; i < int'(args[5]); i++) begin
            rc += $fscanf(fd, "%h", a);
            lines.push_back(a[AXI_ADDR_W-1:0]);
          end
          kept_lines(args[0][AXI_ADDR_W-1:0], args[1][AXI_ADDR_W-1:0], int'(args[2]),
                     int'(args[3]), args[4][31:0], lines);
        end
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
        "RLOG": begin
          word_t data;
          int resp;
          int log_fd;
          rc = $fscanf(fd, "%d %h", a, b);
          reg_read(b[15:0], data, resp);
          check(resp == 0, $sformatf("read %h for the register log answered %0d", b[15:0], resp));
          log_fd = $fopen("regs.txt", "a");
          if (log_fd == 0) check_fail("cannot open regs.txt");
          else begin
            $fwrite(log_fd, "%0d %h %h\n", a, b[15:0], data);
            $fclose(log_fd);
          end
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
        "WHOLD": begin
          rc = $fscanf(fd, "%d %d", a, b);
          mq_write.hold_aw = a[0];
          mq_write.hold_w = b[0];
          $display("tb_top %s: ring write address held %0d, data held %0d from cycle %0d", test,
                   a[0], b[0], sys.cycle);
        end
        "WHELD": begin
          rc = $fscanf(fd, "%d", a);
          $display("tb_top %s: ring writes held back in %0d cycles, at least %0d expected", test,
                   mq_write.held_cycles, a);
          check(mq_write.held_cycles >= a, $sformatf(
                "ring writes held back in %0d cycles, fewer than %0d", mq_write.held_cycles, a));
        end
        "MTLAT": begin
          rc = $fscanf(fd, "%d", a);
          mt_read.lat_extra = int'(a);
        end
        "MEMLOAD": begin
          rc = $fscanf(fd, "%s", text);
          mem.load(text);
        end
        "FILLMARK": begin
          mt_read.ar_log.delete();
          mt_read.ar_serial.delete();
        end
        "FILLWAIT": begin
          longint unsigned first;
          rc = $fscanf(fd, "%h %h %d %d", a, b, c, d);
          first = sys.cycle;
          while (fill_count(a[AXI_ADDR_W-1:0], b[AXI_ADDR_W-1:0]) < int'(c) && sys.cycle - first < d)
            @(posedge sys.clk);
          check(fill_count(a[AXI_ADDR_W-1:0], b[AXI_ADDR_W-1:0]) >= int'(c), $sformatf(
                "%0d fills of %h to %h not issued in %0d cycles", c, a, b, d));
        end
        "FILLBELOW": begin
          int issued;
          rc = $fscanf(fd, "%h %h %d", a, b, c);
          issued = fill_count(a[AXI_ADDR_W-1:0], b[AXI_ADDR_W-1:0]);
          $display("tb_top %s: %0d of %0d fills of %h to %h issued", test, issued, c, a, b);
          check(issued < int'(c), $sformatf(
                "every one of %0d fills of %h to %h already issued", c, a, b));
        end
        "FILLEXP": begin
          axi_addr_t lines[$];
          rc = $fscanf(fd, "%h %h %d", a, b, c);
          for (int i = 0; i < int'(c); i++) begin
            rc += $fscanf(fd, "%h", d);
            lines.push_back(d[AXI_ADDR_W-1:0]);
          end
          fill_check(a[AXI_ADDR_W-1:0], b[AXI_ADDR_W-1:0], lines);
        end
        "FILLBOUND": begin
          axi_addr_t lines[$];
          rc = $fscanf(fd, "%d %d %d", a, b, c);
          for (int i = 0; i < int'(c); i++) begin
            rc += $fscanf(fd, "%h", d);
            lines.push_back(d[AXI_ADDR_W-1:0]);
          end
          fill_bound(int'(a), int'(b), lines);
        end
        "HOLD": begin
          rc = $fscanf(fd, "%d %d", a, b);
          held[int'(a)] = b[0];
        end
        "MTBUSY": begin
          longint unsigned first;
          rc = $fscanf(fd, "%d %d", a, b);
          first = sys.cycle;
          while (mt_read.pending.size() < int'(a) && sys.cycle - first < b) @(posedge sys.clk);
          check(mt_read.pending.size() >= int'(a), $sformatf(
                "%0d template bursts outstanding, waited for %0d", mt_read.pending.size(), a));
        end
        "RSUM": begin
          word_t data;
          int resp;
          longint unsigned total;
          rc = $fscanf(fd, "%d", a);
          total = 0;
          for (int i = 0; i < int'(a); i++) begin
            rc += $fscanf(fd, "%h", b);
            reg_read(b[15:0], data, resp);
            total += longint'(data);
          end
          rc += $fscanf(fd, "%d %d", c, d);
          $display("tb_top %s: register sum %0d, expected %0d to %0d", test, total, c, d);
          check(total >= c && total <= d, $sformatf(
                "register sum %0d outside %0d to %0d", total, c, d));
        end
        "DONEORDER": begin
          rc = $fscanf(fd, "%h %h", a, b);
          done_order(a[31:0], b[31:0]);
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
        "SRCLOOP": begin
          rc = $fscanf(fd, "%d %s %d", a, text, b);
          sources[int'(a)].load(text, 0);
          sources[int'(a)].period = int'(b);
          sources[int'(a)].length = 32'hFFFF_FFFF;
        end
        "MARK": begin
          share_mark = sys.cycle;
          share_mark_index = board.posted_log.size();
        end
        "RTBOUND": begin
          logic [63:0] exempt;
          rc = $fscanf(fd, "%h %h %d %d %d %d", a, b, c, d, e, exempt);
          rt_bound(a[31:0], b[31:0], c, d, int'(e), exempt[0]);
        end
        "SHARE": begin
          int sites[$];
          int weights[$];
          int work[$];
          int site_weight;
          int site_work;
          rc = $fscanf(fd, "%d %d %d %d", a, b, c, d);
          for (int k = 0; k < int'(d); k++) begin
            rc += $fscanf(fd, "%d %d %d", e, site_weight, site_work);
            sites.push_back(int'(e));
            weights.push_back(site_weight);
            work.push_back(site_work);
          end
          share_check(int'(a), b, int'(c), sites, weights, work);
        end
        "SEGMON": begin
          int unsigned reserve[$];
          rc = $fscanf(fd, "%d %d %d", a, b, c);
          for (int s = 0; s < NUM_SITES; s++) begin
            rc += $fscanf(fd, "%d", d);
            reserve.push_back(int'(d));
          end
          fork
            seg_watch(int'(a), int'(b), int'(c), reserve);
          join_none
        end
        "SEGEND": begin
          seg_watching = 0;
          $display("tb_top %s: %0d segment samples, flooding site peak %0d, least spare over reserves %0d",
                   test, seg_samples, seg_peak, seg_slack_least);
          check(seg_samples > 0, "no segment samples taken");
        end
        "SLOW": begin
          saw_tb_slow_range_t range;
          rc = $fscanf(fd, "%h %h %d", a, b, c);
          range.low = a[AXI_ADDR_W-1:0];
          range.high = b[AXI_ADDR_W-1:0];
          range.extra = int'(c);
          mem.slow.push_back(range);
        end
        "ERRCLR": mem.errors.delete();
        "TMARK": begin
          rc = $fscanf(fd, "%d", a);
          time_marks[int'(a)] = sys.cycle;
        end
        "ARMARK": begin
          rc = $fscanf(fd, "%d", a);
          fill_marks[int'(a)] = mt_read.ar_log.size();
        end
        "WAITAR": begin
          longint unsigned first;
          int unsigned issued;
          rc = $fscanf(fd, "%h %h %d", a, b, c);
          issued = fill_count(a[AXI_ADDR_W-1:0], b[AXI_ADDR_W-1:0]);
          first = sys.cycle;
          while (fill_count(a[AXI_ADDR_W-1:0], b[AXI_ADDR_W-1:0]) == issued && sys.cycle - first < c)
            @(posedge sys.clk);
          check(fill_count(a[AXI_ADDR_W-1:0], b[AXI_ADDR_W-1:0]) > issued, $sformatf(
                "no fill of %h to %h in %0d cycles", a, b, c));
        end
        "MIDFILL": begin
          rc = $fscanf(fd, "%d %h %h %d %h %d", a, b, c, d, e, f);
          mid_fill(int'(a), b[AXI_ADDR_W-1:0], c[AXI_ADDR_W-1:0], int'(d), e[31:0], int'(f));
        end
        "FILLSET": begin
          rc = $fscanf(fd, "%d %h %h %d", a, b, c, d);
          fill_lines(int'(a), b[AXI_ADDR_W-1:0], c[AXI_ADDR_W-1:0], int'(d));
        end
        "WAITTAG": begin
          longint unsigned first;
          rc = $fscanf(fd, "%h %h %d", a, b, c);
          first = sys.cycle;
          while (board.missing_tag(a[31:0], b[31:0]) != 0 && sys.cycle - first < c)
            @(posedge sys.clk);
          if (board.missing_tag(a[31:0], b[31:0]) != 0) begin
            check_fail($sformatf("%0d records with tag %h under %h still missing after %0d cycles",
                                 board.missing_tag(a[31:0], b[31:0]), b, a, c));
            show_state();
          end
        end
        "SRSTART": begin
          rc = $fscanf(fd, "%d", a);
          site_reset_start(int'(a));
        end
        "SRWAIT": begin
          rc = $fscanf(fd, "%d %d %d %h %h", a, b, c, d, e);
          site_reset_wait(int'(a), b, c[0], d[15:0], e[31:0]);
        end
        "READYMON": begin
          fork
            ready_watch();
          join_none
        end
        "READYEND": begin
          int halts[$];
          int refused[$];
          for (int p = 0; p < NUM_PORTS; p++) begin
            rc += $fscanf(fd, "%d %d", a, b);
            halts.push_back(int'(a));
            refused.push_back(int'(b));
          end
          ready_end(halts, refused);
        end
        "HALTWAIT": begin
          rc = $fscanf(fd, "%d %d %h", a, b, c);
          halt_wait(int'(a), b, c[31:0]);
        end
        "QUIET": begin
          rc = $fscanf(fd, "%d %d", a, b);
          quiet_watch[int'(a)] = 1;
          fork
            quiet_loop(int'(a));
          join_none
          repeat (int'(b)) @(posedge sys.clk);
          quiet_watch[int'(a)] = 0;
        end
        "DISTURB": begin
          int faulty_mark;
          longint limit;
          rc = $fscanf(fd, "%d %h %h %h %d %d %d", a, b, c, d, e, faulty_mark, limit);
          disturbance(int'(a), b[31:0], c[31:0], d[31:0], int'(e), faulty_mark, limit);
        end
        "SPANFROM": begin
          logic [63:0] lead;
          rc = $fscanf(fd, "%h %h %d %d %d %d", a, b, c, d, e, lead);
          span_from(a[31:0], b[31:0], int'(c), d, e, lead);
        end
        "POSTBY": begin
          rc = $fscanf(fd, "%d %h %d %d", a, b, c, d);
          posted_by(int'(a), b[31:0], int'(c), int'(d));
        end
        "POSTAFTER": begin
          logic [63:0] most;
          rc = $fscanf(fd, "%d %h %d %d %d %d", a, b, c, d, e, most);
          posted_after(int'(a), b[31:0], int'(c), int'(d), e, most);
        end
        "TAKEN": begin
          logic [63:0] mask;
          logic [63:0] value;
          logic [63:0] most;
          rc = $fscanf(fd, "%d %h %h %d %d %d %d %d", a, mask, value, b, c, d, e, most);
          taken_from(int'(a), mask[31:0], value[31:0], int'(b), int'(c), d, e, most);
        end
        "POLLMARK": begin
          rc = $fscanf(fd, "%d %h %h %h %d", a, b, c, d, e);
          reg_poll_mark(int'(a), b[15:0], c[31:0], d[31:0], e);
        end
        "ROOMOCC": begin
          logic [63:0] mask;
          logic [63:0] value;
          logic [63:0] first_mark;
          logic [63:0] last_mark;
          logic [63:0] least;
          logic [63:0] most;
          rc = $fscanf(fd, "%d %h %d %d %h %h %d %d %d %d %d %d", a, b, c, d, mask, value,
                       first_mark, last_mark, e, f, least, most);
          room_occupancy(int'(a), b[31:0], int'(c), int'(d), mask[31:0], value[31:0],
                         int'(first_mark), int'(last_mark), longint'(e), longint'(f),
                         longint'(least), longint'(most));
        end
        "ROOMAT": begin
          rc = $fscanf(fd, "%d %h %d %d %d %d", a, b, c, d, e, f);
          room_at(int'(a), b[31:0], int'(c), int'(d), longint'(e), longint'(f));
        end
        "READYFROM": begin
          rc = $fscanf(fd, "%h %h %d %d %d", a, b, c, d, e);
          ready_from(a[31:0], b[31:0], int'(c), longint'(d), longint'(e));
        end
        "READYLAST": begin
          rc = $fscanf(fd, "%h %h %d %d", a, b, c, d);
          ready_last(a[31:0], b[31:0], int'(c), longint'(d));
        end
        "FILLSPAN": begin
          axi_addr_t lows[$];
          axi_addr_t highs[$];
          rc = $fscanf(fd, "%d %d %d %d", a, b, c, d);
          for (int i = 0; i < int'(d); i++) begin
            rc += $fscanf(fd, "%h %h", e, f);
            lows.push_back(e[AXI_ADDR_W-1:0]);
            highs.push_back(f[AXI_ADDR_W-1:0]);
          end
          fill_span(int'(a), int'(b), int'(c), lows, highs);
        end
        "GENAFTER": begin
          rc = $fscanf(fd, "%d %h %d %d %d %d", a, b, c, d, e, f);
          gen_after(int'(a), b[31:0], int'(c), int'(d), int'(e), f);
        end
        "GENBEFORE": begin
          rc = $fscanf(fd, "%d %h %d %d %d %d", a, b, c, d, e, f);
          gen_before(int'(a), b[31:0], int'(c), int'(d), int'(e), f);
        end
        "GENOLD": begin
          rc = $fscanf(fd, "%d", a);
          $display("tb_top %s: %0d pulse records of the old generation timed from the write, at least %0d expected",
                   test, gen_before_count, a);
          check(gen_before_count >= int'(a), $sformatf(
                "%0d pulse records of the old generation timed, fewer than %0d", gen_before_count, a));
        end
        "GENCOUNT": begin
          rc = $fscanf(fd, "%d", a);
          $display("tb_top %s: %0d pulse records timed by their generation, at least %0d expected",
                   test, gen_after_count, a);
          check(gen_after_count >= int'(a), $sformatf(
                "%0d pulse records timed by their generation, fewer than %0d", gen_after_count, a));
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
    int fd;
    board.close_dump();

    // Template reads with their cycles, for the timing checks
    fd = $fopen("template_reads.txt", "w");
    if (fd != 0) begin
      foreach (mt_read.ar_log[i]) begin
        $fwrite(fd, "%0d %h\n", mt_read.ar_at[mt_read.ar_serial[i]], mt_read.ar_log[i]);
      end
      $fclose(fd);
    end

    // First beat of every stream load, for the window arrival cycles
    fd = $fopen("sources.txt", "w");
    if (fd != 0) begin
      foreach (sources[p]) begin
        foreach (sources[p].load_index[k]) begin
          $fwrite(fd, "%0d %0d %0d %0d\n", p, sources[p].load_index[k], sources[p].load_cycle[k],
                  sources[p].load_gaps[k]);
        end
      end
      $fclose(fd);
    end
    $display("tb_top %s: %0d passed, %0d failed", test, checks_passed, checks_failed);
    if (checks_failed != 0 || checks_passed == 0) $fatal(1);
    $finish;
  endtask

endclass
