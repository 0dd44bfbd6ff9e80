// =============================================================================
// tb_tc_tags.svh : cases of context-private lines
// =============================================================================

  // ---------------------------------------------------------------------------
  // Swap of one context on a shared template
  // ---------------------------------------------------------------------------
  // Contexts 2 and 3 of site 0 and context 9 of site 2 hold copies of one
  // template, and context 3 has a miss of its last line in flight. A swap of
  // context 2 purges only its own copy and leaves the sibling's fill alone.
  task automatic case_swap_sibling();
    line_addr_t old_base;
    line_addr_t new_base;
    line_addr_t last;
    int         m;
    int unsigned fills_before;
    $display("tb_tc: swap of one context leaves its sibling's copy");
    reset_dut(1'b0);
    issue_pct = 100;
    old_base  = line_addr_t'(34'h1_8000);
    new_base  = line_addr_t'(34'h1_9000);
    last      = old_base + TMPL_LINES - 1;
    ctx_cfg[2].tmpl_base <= @(posedge clk) old_base;
    ctx_cfg[3].tmpl_base <= @(posedge clk) old_base;
    ctx_cfg[9].tmpl_base <= @(posedge clk) old_base;
    for (int k = 0; k < TMPL_LINES; k++) begin
      read_line(2, 0, old_base + k, 1'b0, 1'b0);
      read_line(9, 2, old_base + k, 1'b1, 1'b0);
      if (k != TMPL_LINES - 1) begin
        read_line(3, 1, old_base + k, 1'b1, 1'b0);
      end
    end
    wait_quiet("three copies of the old template");

    hold_line[u64_t'(last)] = 1'b1;
    read_line(3, 1, last, 1'b0, 1'b0);
    wait_cycles(30);
    m = mshr_of(3, last);
    check(m >= 0, "no miss register for the sibling's last line");
    send_swap(2, old_base, new_base);
    wait_cycles(2);
    check(swap_pending[2], "swap of context 2 not pending");
    wait_until_pending_clear(2, "purge of context 2");
    check(!dut.u_mshr.drop_r[m], "swap of context 2 marked the sibling's fill to drop");
    for (int k = 0; k < TMPL_LINES; k++) begin
      check(!holds(2, old_base + k), $sformatf("line %0d of the swapped copy survived", k));
      check(holds(9, old_base + k), $sformatf("swap removed line %0d of site 2's copy", k));
      if (k != TMPL_LINES - 1) begin
        check(holds(3, old_base + k), $sformatf("swap removed line %0d of the sibling's copy", k));
      end
    end
    release_line(last);
    wait_quiet("sibling's fill");
    check(holds(3, last), "sibling's fill not installed after the swap");
    check(fills_of(last) == 3, "sibling's line fetched again");

    fills_before = 0;
    for (int k = 0; k < TMPL_LINES; k++) begin
      fills_before += fills_of(old_base + k);
    end
    clear_events();
    for (int k = 0; k < TMPL_LINES; k++) begin
      read_line(3, k % TC_STREAMS, old_base + k, k[0], 1'b0);
    end
    wait_quiet("sibling's reads after the swap");
    for (int k = 0; k < TMPL_LINES; k++) begin
      int set;
      set = int'(cache_set(3, old_base + k));
      check(events[set].size() == 1 && events[set][0] == {EV_HIT, 4'h0, 8'd3}, $sformatf(
            "sibling's line %0d does not hit after the swap", k));
      fills_before -= fills_of(old_base + k);
    end
    check(fills_before == 0, "sibling's reads after the swap caused fills");
  endtask

  // ---------------------------------------------------------------------------
  // Site invalidate with copies of every site
  // ---------------------------------------------------------------------------
  task automatic case_site_flush();
    line_addr_t base;
    line_addr_t held;
    int         ctx_list[8];
    int         m;
    $display("tb_tc: site invalidate with copies of one template in every site");
    reset_dut(1'b0);
    issue_pct = 100;
    base      = line_addr_t'(34'h1_C000);
    held      = line_addr_t'(34'h1_D005);
    ctx_list  = '{0, 1, 4, 5, 6, 7, 8, 12};
    foreach (ctx_list[i]) begin
      for (int k = 0; k < TMPL_LINES; k++) begin
        read_line(ctx_list[i], i % TC_STREAMS, base + k, k[0], 1'b0);
      end
    end
    wait_quiet("copies of eight contexts");
    hold_line[u64_t'(held)] = 1'b1;
    read_line(5, 0, held, 1'b0, 1'b1);
    read_line(8, 1, held, 1'b0, 1'b0);
    wait_cycles(30);
    m = mshr_of(5, held);
    check(m >= 0 && dut.u_mshr.want_r[m], "no live miss of context 5 before the invalidate");

    send_maint(TCM_INVAL_SITE, 4, 1, '0);
    wait_cycles(3);
    check(site_clean[1], "site 1 not clean after its invalidate");
    check(!dut.u_mshr.want_r[m], "miss of site 1 still has its requester");
    for (int s = 0; s < TC_SETS; s++) begin
      for (int w = 0; w < TC_WAYS; w++) begin
        if (dut.u_lookup.u_repl.valid_r[s][w]) begin
          check(ctx_site(dut.u_lookup.u_repl.owner_r[s][w]) != 1, $sformatf(
                "set %0d way %0d still held by context %0d", s, w,
                dut.u_lookup.u_repl.owner_r[s][w]));
        end
      end
    end
    for (int k = 0; k < TMPL_LINES; k++) begin
      foreach (ctx_list[i]) begin
        check(holds(ctx_list[i], base + k) == (ctx_site(ctx_id_t'(ctx_list[i])) != 1), $sformatf(
              "context %0d line %0d after the invalidate of site 1", ctx_list[i], k));
      end
    end
    release_line(held);
    wait_quiet("fills after the invalidate");
    check(!holds(5, held) && holds(8, held), "fill of site 1 installed or other site's lost");
    check(site_clean[1], "site 1 holds lines after its fill returned");

    clear_events();
    foreach (ctx_list[i]) begin
      if (ctx_site(ctx_id_t'(ctx_list[i])) != 1) begin
        for (int k = 0; k < TMPL_LINES; k++) begin
          read_line(ctx_list[i], 2, base + k, 1'b1, 1'b0);
        end
      end
    end
    wait_quiet("reads of the other sites");
    for (int k = 0; k < TMPL_LINES; k++) begin
      check(fills_of(base + k) == 8, $sformatf("line %0d fetched again by another site", k));
    end
    check(misses_in_events() == 0, "another site missed after the invalidate of site 1");
  endtask

  // ---------------------------------------------------------------------------
  // Real-time touch of a template a sibling holds
  // ---------------------------------------------------------------------------
  task automatic case_touch_own();
    line_addr_t base;
    $display("tb_tc: touch fills the context's own copy");
    reset_dut(1'b0);
    issue_pct = 100;
    base      = line_addr_t'(34'h2_0000);
    for (int k = 0; k < TMPL_LINES; k++) begin
      read_line(5, k % TC_STREAMS, base + k, k[0], 1'b0);
    end
    wait_quiet("sibling's copy");
    send_maint(TCM_TOUCH, 6, 1, base);
    wait_cycles(4);
    wait_quiet("touch of context 6");
    for (int k = 0; k < TMPL_LINES; k++) begin
      check(fills_of(base + k) == 2, $sformatf("touch did not fill line %0d once", k));
      check(holds(6, base + k) && holds(5, base + k), $sformatf(
            "line %0d missing from a copy after the touch", k));
    end

    clear_events();
    send_maint(TCM_TOUCH, 6, 1, base);
    wait_cycles(4);
    wait_quiet("second touch of context 6");
    for (int k = 0; k < TMPL_LINES; k++) begin
      read_line(6, k % TC_STREAMS, base + k, k[0], 1'b0);
    end
    wait_quiet("reads after the touch");
    for (int k = 0; k < TMPL_LINES; k++) begin
      check(fills_of(base + k) == 2, $sformatf("line %0d fetched again after the touch", k));
    end
    check(misses_in_events() == 0, "resident copy missed after the touch");
  endtask

  function automatic int misses_in_events();
    int count;
    count = 0;
    for (int s = 0; s < TC_SETS; s++) begin
      foreach (events[s][e]) begin
        count += int'(events[s][e][15:12] == EV_MISS);
      end
    end
    return count;
  endfunction
