// =============================================================================
// tb_tc_races.svh : invalidates and swaps against reads and touches
// =============================================================================

  // ---------------------------------------------------------------------------
  // Site invalidate swept across the pipeline
  // ---------------------------------------------------------------------------
  // Site 1 has a hit, two misses and a held miss in flight. The invalidate is
  // sent after 0 to 23 cycles, so that it meets the reads in the tag and
  // decision stages, the fills on the bus, and the install and replay of the
  // held line. Every read must be answered, and the held line, requested long
  // before the invalidate, must not survive it. The other reads may be taken
  // after the invalidate and install their lines again.
  task automatic case_inval_sweep();
    line_addr_t warm;
    line_addr_t held;
    $display("tb_tc: site invalidate swept across reads, fills and replays");
    for (int delay = 0; delay < 24; delay++) begin
      reset_dut(1'b0);
      issue_pct   = 100;
      latency_min = 6;
      latency_max = 6;
      warm        = spread_line(12'h760 + delay, 80);
      held        = spread_line(12'h7a0 + delay, 82);
      read_line(4, 0, warm, 1'b0, 1'b0);
      wait_quiet("warm line");
      check(holds(4, warm), "warm line not installed");

      hold_line[u64_t'(held)] = 1'b1;
      read_line(6, 2, held, 1'b0, 1'b0);
      wait_cycles(12);
      read_line(4, 0, warm, 1'b1, 1'b0);
      read_line(5, 1, spread_line(12'h780 + delay, 81), 1'b0, 1'b0);
      read_line(4, 0, spread_line(12'h7c0 + delay, 83), 1'b0, 1'b0);
      release_line(held);
      fork
        begin
          wait_cycles(delay);
          send_maint(TCM_INVAL_SITE, 4, 1, '0);
        end
      join_none
      wait_cycles(delay + 4);
      wait_quiet("reads around a site invalidate");
      check(!holds(6, held), $sformatf("held line installed across an invalidate at delay %0d",
                                       delay));
    end
    latency_min = 2;
    latency_max = 40;
  endtask

  // ---------------------------------------------------------------------------
  // Swap of a context whose touch is held
  // ---------------------------------------------------------------------------
  // Context 3 runs a slow touch. Context 7 of another site starts at once
  // and is swapped in mid-walk, and its touch of the new base waits for the
  // purge. A touch of context 11 sent right after its own swap waits for
  // the purge and fetches the new base.
  task automatic case_touch_waits_swap();
    line_addr_t base3;
    line_addr_t old7;
    line_addr_t new7;
    line_addr_t old11;
    line_addr_t new11;
    done_t      done;
    $display("tb_tc: swaps of contexts whose touches run or wait");
    reset_dut(1'b0);
    issue_pct   = 100;
    latency_min = 60;
    latency_max = 120;
    base3       = line_addr_t'(34'h2_0000);
    old7        = line_addr_t'(34'h2_1000);
    new7        = line_addr_t'(34'h2_2040);
    old11       = line_addr_t'(34'h2_3000);
    new11       = line_addr_t'(34'h2_4040);
    ctx_cfg[3].tmpl_base  <= @(posedge clk) base3;
    ctx_cfg[7].tmpl_base  <= @(posedge clk) old7;
    ctx_cfg[11].tmpl_base <= @(posedge clk) old11;
    send_maint(TCM_TOUCH, 3, 0, base3);
    send_maint(TCM_TOUCH, 7, 1, old7);
    wait_cycles(4);
    check(dut.u_maint.walk_state_r[1] == 2'd2, "touch of context 7 not walking beside site 0");
    send_swap(7, old7, new7);
    wait_done(7, 8, done);
    check(!done.full, "swapped touch reported full");
    send_maint(TCM_TOUCH, 7, 1, new7);
    wait_quiet("touch of a context swapped while walking");
    wait_until_pending_clear(7, "purge of context 7");

    send_swap(11, old11, new11);
    send_maint(TCM_TOUCH, 11, 2, new11);
    wait_until_pending_clear(11, "purge of context 11");
    wait_quiet("touch held by a pending swap");
    for (int k = 0; k < TMPL_LINES; k++) begin
      check(holds(3, base3 + k), "running touch missed a line");
      check(holds(7, new7 + k), "touch of the new base missed a line");
      check(!holds(7, old7 + k), "line of the old base left after the purge");
      check(holds(11, new11 + k), "held touch missed a line of the new base");
      check(fills_of(old11 + k) == 0, "held touch fetched the old base");
    end
    latency_min = 2;
    latency_max = 40;
  endtask

  // ---------------------------------------------------------------------------
  // Site invalidate of a touch stopped by a swap
  // ---------------------------------------------------------------------------
  // A swap stops the touch of context 2, and a site invalidate follows 0 to
  // 5 cycles later. The touch ends exactly once, with full clear, and no
  // line of the site is left.
  task automatic case_touch_stop_flash();
    line_addr_t old_base;
    line_addr_t new_base;
    done_t      done;
    $display("tb_tc: site invalidate of a touch stopped by a swap");
    for (int delay = 0; delay < 6; delay++) begin
      reset_dut(1'b0);
      issue_pct   = 100;
      latency_min = 30;
      latency_max = 30;
      old_base    = line_addr_t'(34'h3_0000) + line_addr_t'(delay * 'h100);
      new_base    = line_addr_t'(34'h3_8000) + line_addr_t'(delay * 'h100);
      ctx_cfg[2].tmpl_base <= @(posedge clk) old_base;
      send_maint(TCM_TOUCH, 2, 0, old_base);
      wait_cycles(8);
      fork
        send_swap(2, old_base, new_base);
        begin
          wait_cycles(delay);
          send_maint(TCM_INVAL_SITE, 2, 0, '0);
        end
      join
      wait_until_pending_clear(2, "purge after a stopped touch");
      wait_quiet("touch stopped by a swap and an invalidate");
      wait_done(2, 0, done);
      check(!done.full, "stopped touch reported full");
      check(done_q.size() == 0, "stopped touch ended twice");
      check(site_clean[0], $sformatf("site 0 holds lines after an invalidate at delay %0d", delay));
      for (int k = 0; k < TMPL_LINES; k++) begin
        check(fills_of(new_base + k) == 0, "new base fetched with no touch of it");
      end
    end
    latency_min = 2;
    latency_max = 40;
  endtask
