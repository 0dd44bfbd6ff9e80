// =============================================================================
// tb_tc_slots.svh : slot order, prefetch share and cancel cases
// =============================================================================

  // ---------------------------------------------------------------------------
  // Prefetch share of the miss registers
  // ---------------------------------------------------------------------------
  // Slot 0 runs and slot 1 prefetches. The prefetch may take two of the four
  // registers while the running slot waits for nothing, a hit of the running
  // slot passes the held prefetch misses, and the running slot still finds a
  // register for its own misses.
  task automatic case_prefetch_share();
    line_addr_t warm;
    line_addr_t ahead[3];
    line_addr_t own;
    line_addr_t late;
    line_addr_t own2;
    line_addr_t ahead2;
    $display("tb_tc: prefetch holding its share of miss registers");
    reset_dut(1'b0);
    issue_pct = 100;
    run_valid = 1'b1;
    run_slot  = 2'd0;
    warm      = spread_line(12'h600, 20);
    own       = spread_line(12'h620, 30);
    late      = spread_line(12'h630, 31);
    own2      = spread_line(12'h631, 32);
    ahead2    = spread_line(12'h632, 33);
    read_line(1, 0, warm, 1'b0, 1'b0);
    wait_quiet("warm line of the running slot");

    hold_all = 1'b1;
    for (int k = 0; k < 3; k++) begin
      ahead[k] = spread_line(12'h610 + k, 21 + k);
      read_line(6, 1, ahead[k], k[0], 1'b0);
    end
    wait_cycles(40);
    check(busy_mshrs() == 2, "prefetch holds other than two miss registers");
    check(fills_of(ahead[0]) == 1 && fills_of(ahead[1]) == 1, "first prefetch misses not fetched");
    check(fills_of(ahead[2]) == 0, "prefetch fetched past its share");

    read_line(1, 0, warm, 1'b1, 1'b0);
    wait_responses(0, 2, "hit of the running slot behind prefetch misses");
    check(responses[1] == 0, "prefetch answered while its fills are held");

    read_line(1, 0, own, 1'b0, 1'b0);
    read_line(1, 0, warm, 1'b0, 1'b0);
    wait_cycles(40);
    check(busy_mshrs() == 3 && fills_of(own) == 1, "miss of the running slot found no register");
    check(responses[0] == 2, "hit of the running slot passed its own earlier miss");

    // The prefetching slot starts to run, so its oldest held miss takes the
    // last register although the slot already holds two, and its next miss
    // waits for a register
    run_slot = 2'd1;
    read_line(6, 1, late, 1'b1, 1'b0);
    wait_cycles(40);
    check(busy_mshrs() == TC_MSHRS && fills_of(ahead[2]) == 1,
          "held miss of the new running slot found no register");
    check(fills_of(late) == 0, "miss of the running slot passed its own older miss");

    hold_all = 1'b0;
    wait_quiet("fills after the switch");
    check(responses[0] == 4 && responses[1] == 4, "reads answered after the fills");
    check(fills_of(ahead[2]) == 1 && fills_of(late) == 1, "held misses not fetched once");
    check(fills_of(warm) == 1 && fills_of(own) == 1, "line of the running slot fetched again");

    // A prefetch miss waits while the running slot waits for a fill, and is
    // fetched once the running slot has no read left waiting
    hold_line[u64_t'(own2)] = 1'b1;
    read_line(1, 1, own2, 1'b0, 1'b0);
    wait_cycles(20);
    read_line(6, 2, ahead2, 1'b0, 1'b0);
    wait_cycles(40);
    check(busy_mshrs() == 1 && fills_of(ahead2) == 0,
          "prefetch miss took a register while the running slot waits");
    release_line(own2);
    wait_quiet("prefetch after the running slot's fill");
    check(fills_of(own2) == 1 && fills_of(ahead2) == 1, "lines after the running slot's fill");
    run_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Reads without a register
  // ---------------------------------------------------------------------------
  // Six misses of the running slot find four registers. The two left over
  // take registers as soon as fills retire, both before the first of them
  // returns, and not one fill at a time behind the in-order replay.
  task automatic case_fetch_together();
    line_addr_t  lines[6];
    int unsigned waited;
    $display("tb_tc: reads without a register start their fills together");
    reset_dut(1'b0);
    issue_pct   = 100;
    latency_min = 30;
    latency_max = 30;
    run_valid   = 1'b1;
    run_slot    = 2'd0;
    hold_all    = 1'b1;
    for (int k = 0; k < 6; k++) begin
      lines[k] = spread_line(12'h670 + k, 70 + k);
      read_line(2, 0, lines[k], 1'b0, 1'b0);
    end
    wait_cycles(40);
    check(busy_mshrs() == TC_MSHRS && fills_of(lines[4]) == 0 && fills_of(lines[5]) == 0,
          "misses past the four registers issued");

    hold_all = 1'b0;
    waited   = 0;
    while (fills_of(lines[5]) == 0 && responses[0] < 5 && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(fills_of(lines[4]) == 1 && fills_of(lines[5]) == 1 && responses[0] <= 4,
          "second miss without a register waited for the fill of the first");
    wait_quiet("misses without a register");
    check(responses[0] == 6, "misses without a register not answered");
    for (int k = 0; k < 6; k++) begin
      check(fills_of(lines[k]) == 1, "miss without a register fetched other than once");
    end
    run_valid   = 1'b0;
    latency_min = 2;
    latency_max = 40;
  endtask

  // ---------------------------------------------------------------------------
  // Running reads ahead of other streams
  // ---------------------------------------------------------------------------
  // Slot 1 runs with twelve reads waiting on one held fill, and the misses of
  // slot 2 find no register while it waits. When that fill installs, slot 0
  // starts to run and reads its resident template one beat every cycle. The
  // replays of slot 1, the register fetches of slot 2 and the install of a
  // second fill of slot 1 are then pending, and every running read must
  // still be taken in the cycle it is offered and answered with the latency
  // of a lone hit in an idle cache.
  int unsigned run_first_install;
  int unsigned run_first_replay;
  int unsigned run_first_fetch;
  int unsigned run_first_refused;

  always @(posedge clk) begin
    if (rst_n && timed_on[0]) begin
      if (rd_valid && !rd_ready && (current.stream == stream_id_t'(0))) begin
        run_first_refused++;
      end
      if (dut.u_issue.read_issue && (dut.u_issue.req.slot == slot_t'(0))) begin
        run_first_install += int'(dut.u_issue.i_resolve_valid);
        run_first_replay  += int'(dut.u_issue.replay_valid[1]);
        run_first_fetch   += int'(dut.u_issue.fetch_ok[2]);
      end
    end
  end

  task automatic case_run_first();
    localparam int unsigned TEMPLATE = 16;
    localparam int unsigned BURST = 4 * TEMPLATE;
    localparam int unsigned WAITING = 12;
    line_addr_t      template[TEMPLATE];
    line_addr_t      held;
    line_addr_t      second;
    line_addr_t      ahead[2];
    longint unsigned lone;
    int unsigned     answered;
    int unsigned     waited;
    $display("tb_tc: running reads ahead of installs, replays and fetches of other slots");
    reset_dut(1'b0);
    issue_pct = 100;
    run_valid = 1'b1;
    run_slot  = 2'd0;
    for (int k = 0; k < TEMPLATE; k++) begin
      template[k] = spread_line(12'h6a0 + k, 90 + k);
      read_line(1, 0, template[k], 1'b0, 1'b0);
    end
    held     = spread_line(12'h6c0, 110);
    second   = spread_line(12'h6c1, 111);
    ahead[0] = spread_line(12'h6c2, 112);
    ahead[1] = spread_line(12'h6c3, 113);
    wait_quiet("template of the running slot");

    // Latency of a lone hit
    timed_on[0] = 1'b1;
    timed_accept[0].delete();
    timed_latency[0].delete();
    read_line(1, 0, template[0], 1'b1, 1'b0);
    wait_quiet("lone hit");
    check(timed_latency[0].size() == 1, "lone hit not answered once");
    lone = timed_latency[0].pop_front();
    void'(timed_accept[0].pop_front());

    // Slot 1 runs and waits, slot 2 misses without a register
    run_slot = 2'd1;
    hold_line[u64_t'(held)] = 1'b1;
    hold_line[u64_t'(second)] = 1'b1;
    for (int k = 0; k < WAITING; k++) begin
      read_line(6, 1, held, k[0], 1'b0);
    end
    read_line(6, 1, second, 1'b0, 1'b0);
    read_line(10, 2, ahead[0], 1'b0, 1'b0);
    read_line(10, 2, ahead[1], 1'b1, 1'b0);
    wait_cycles(40);
    check(fills_of(held) == 1 && fills_of(second) == 1, "misses of the running slot not fetched");
    check(fills_of(ahead[0]) == 0 && fills_of(ahead[1]) == 0,
          "prefetch fetched while the running slot waits");

    // Burst of slot 0, released when the held fill installs
    issue_pct = 0;
    for (int k = 0; k < BURST; k++) begin
      read_line(1, 0, template[(k/2)%TEMPLATE], k[0], 1'b0);
    end
    run_first_install = 0;
    run_first_replay  = 0;
    run_first_fetch   = 0;
    run_first_refused = 0;
    answered          = responses[0];
    release_line(held);
    waited = 0;
    while (!(dut.u_lookup.install && (line_addr_t'(dut.u_lookup.s2_r.line) == held))) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        check(1'b0, "timed out waiting for the held fill to install");
      end
    end
    run_slot  = 2'd0;
    issue_pct = 100;
    wait_cycles(4);
    release_line(second);
    wait_responses(0, answered + BURST, "burst of the running slot");

    // Every running read taken at once and answered like a lone hit
    check(run_first_refused == 0, $sformatf(
          "running slot refused %0d times", run_first_refused));
    check(timed_latency[0].size() == BURST, "burst not answered once per read");
    check(timed_accept[0][BURST-1] - timed_accept[0][0] == BURST - 1,
          "burst reads not taken in consecutive cycles");
    for (int k = 0; k < BURST; k++) begin
      check(timed_latency[0][k] == lone, $sformatf(
            "running read %0d answered in %0d cycles against %0d", k, timed_latency[0][k], lone));
    end
    check(run_first_install > 0 && run_first_replay > 0 && run_first_fetch > 0, $sformatf(
          "burst passed %0d installs, %0d replays and %0d fetches, not all three kinds",
          run_first_install,
          run_first_replay,
          run_first_fetch
          ));
    timed_on[0] = 1'b0;

    // The other slots complete
    wait_quiet("other slots after the burst");
    check(responses[1] == WAITING + 1 && responses[2] == 2, "reads of other slots not answered");
    check(fills_of(held) == 1 && fills_of(second) == 1 && fills_of(ahead[0]) == 1 &&
          fills_of(ahead[1]) == 1, "lines of other slots not fetched once");
    $display("tb_tc: burst of %0d reads in %0d cycles, hit latency %0d", BURST,
             timed_accept[0][BURST-1] - timed_accept[0][0] + 1, lone);
    $display("tb_tc: burst passed %0d install, %0d replay and %0d fetch cycles",
             run_first_install, run_first_replay, run_first_fetch);
    run_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Cancel by slot and epoch
  // ---------------------------------------------------------------------------
  // A cancel is raised for one cycle together with the epoch flip of its
  // slot, as the presenter does when the slot is released. Reads still owed
  // become written off, and a written-off read may be answered only under
  // its old epoch. Reads written off by an earlier cancel can no longer be
  // answered at all. A read still offered at the port when its slot is
  // cancelled is never answered, even when a later cancel brings its epoch
  // back, so reads are told apart by the cancel count, not the epoch.
  task automatic cancel_now(input int slot);
    cancel[slot] = 1'b1;
    epoch[slot]  = !epoch[slot];
    cancel_count[slot]++;
    stale_q[slot] = expect_q[slot];
    expect_q[slot].delete();
    @(negedge clk);
    cancel[slot] = 1'b0;
  endtask

  // Step to the falling edge in the cycle in which the condition holds
  task automatic wait_mid(input int what, input int slot, input string name);
    int unsigned waited;
    waited = 0;
    forever begin
      @(negedge clk);
      if (((what == 0) && (dut.u_lookup.s2_r.kind == OP_READ) &&
           (dut.u_lookup.s2_r.stream == stream_id_t'(slot))) ||
          ((what == 1) && dut.u_lookup.s3_r.valid &&
           (dut.u_lookup.s3_r.stream == stream_id_t'(slot))) ||
          ((what == 2) && rvalid && rready && rlast)) begin
        break;
      end
      waited++;
      if (waited > WAIT_LIMIT) begin
        check(1'b0, {"timed out waiting for ", name});
      end
    end
  endtask

  task automatic case_cancel_stages();
    line_addr_t line;
    int unsigned stale;
    $display("tb_tc: cancel with a read in the decision and data stages");
    reset_dut(1'b0);
    issue_pct = 100;
    line      = spread_line(12'h640, 40);
    read_line(3, 1, line, 1'b0, 1'b0);
    wait_quiet("warm line");

    // In the decision stage the hit is dropped and nothing is answered
    stale = stale_answers;
    read_line(3, 1, line, 1'b1, 1'b0);
    wait_mid(0, 1, "hit in the decision stage");
    cancel_now(1);
    wait_cycles(10);
    check(stale_answers == stale && responses[1] == 1, "read cancelled at decision was answered");
    check(stale_q[1].size() == 1, "cancelled read lost from the written-off list");

    // In the data stage the beat is already read and leaves with its old tag
    read_line(3, 1, line, 1'b1, 1'b0);
    wait_mid(1, 1, "hit in the data stage");
    cancel_now(1);
    wait_cycles(10);
    check(stale_answers == stale + 1, "beat read before the cancel not answered once");
    check(expect_q[1].size() == 0, "read of the new epoch outstanding");

    // The next read of the slot carries the new epoch and is answered
    read_line(3, 1, line, 1'b0, 1'b0);
    wait_quiet("read after the cancels");
    check(responses[1] == 3 && fills_of(line) == 1, "read after the cancels");
  endtask

  task automatic case_cancel_at_fill();
    line_addr_t  line;
    int          set;
    int unsigned answered;
    int unsigned stale;
    $display("tb_tc: cancel in the cycle the fill completes");
    reset_dut(1'b0);
    issue_pct   = 100;
    latency_min = 20;
    latency_max = 20;
    line        = spread_line(12'h650, 50);
    read_line(5, 2, line, 1'b0, 1'b0);
    read_line(5, 2, line, 1'b1, 1'b0);
    wait_mid(2, 2, "last beat of the fill");
    answered = responses[2];
    stale    = stale_answers;
    cancel_now(2);
    wait_quiet("fill after the cancel");
    check(responses[2] == answered && stale_answers == stale, "read answered after its cancel");
    check(holds(5, line), "fill of a cancelled read not installed for its context");
    clear_events();
    read_line(5, 2, line, 1'b1, 1'b0);
    wait_quiet("read after the installed fill");
    set = int'(cache_set(5, line));
    check(events[set].size() == 1 && events[set][0][15:12] == EV_HIT,
          "read after the cancel missed");
    check(fills_of(line) == 1, "line fetched again after the cancel");
    latency_min = 2;
    latency_max = 40;
  endtask

  // A rewind cancels the reads of a pulse stalled on a slow fill. The next
  // pulse in the slot is answered from a resident line at once, and the
  // replay of the rewound pulse hits the line that the fill installed.
  task automatic case_cancel_fill_on_bus();
    int          set;
    line_addr_t  slow;
    line_addr_t  warm;
    int unsigned stale;
    $display("tb_tc: cancel with a fill on the bus, then the replay");
    reset_dut(1'b0);
    issue_pct = 100;
    slow      = spread_line(12'h660, 60);
    warm      = spread_line(12'h661, 61);
    read_line(7, 0, warm, 1'b0, 1'b0);
    wait_quiet("warm line");

    hold_line[u64_t'(slow)] = 1'b1;
    for (int k = 0; k < 4; k++) begin
      read_line(7, 0, slow, k[0], 1'b0);
    end
    wait_cycles(30);
    check(fills_of(slow) == 1 && mshr_of(7, slow) >= 0, "slow fill not on the bus");
    stale = stale_answers;
    cancel_now(0);
    read_line(7, 0, warm, 1'b1, 1'b0);
    wait_responses(0, 2, "next pulse behind the cancelled reads");
    check(mshr_of(7, slow) >= 0, "fill of the cancelled reads left the bus early");

    release_line(slow);
    wait_quiet("slow fill after the cancel");
    check(stale_answers == stale, "cancelled read answered");
    check(holds(7, slow), "fill of the cancelled reads not installed");
    clear_events();
    read_line(7, 0, slow, 1'b0, 1'b0);
    read_line(7, 0, slow, 1'b1, 1'b0);
    wait_quiet("replay of the rewound pulse");
    set = int'(cache_set(7, slow));
    check(events[set].size() == 2 && events[set][0][15:12] == EV_HIT &&
          events[set][1][15:12] == EV_HIT, "replay missed the installed line");
    check(fills_of(slow) == 1, "slow line fetched again for the replay");
  endtask

  // Random reads on every slot with random cancels and a moving running slot
  task automatic case_cancel_stress(input int unsigned count);
    int unsigned cancels;
    int unsigned stale;
    $display("tb_tc: random reads with cancels");
    reset_dut(1'b0);
    issue_pct   = 90;
    latency_min = 1;
    latency_max = 60;
    run_valid   = 1'b1;
    cancels     = 0;
    stale       = stale_answers;
    for (int unsigned n = 0; n < count; n++) begin
      read_line($urandom_range(NUM_CTX - 1), $urandom_range(TC_STREAMS - 1), spread_line(
                12'hC00 + $urandom_range(15), 80 + $urandom_range(7)), 1'($urandom_range(1)), 1'b0);
      if ($urandom_range(15) == 0) begin
        wait_cycles($urandom_range(6) + 1);
        cancel_now($urandom_range(TC_STREAMS - 1));
        cancels++;
      end
      if ($urandom_range(31) == 0) begin
        run_slot = slot_t'($urandom_range(TC_STREAMS - 1));
      end
      while (issue_q.size() > 24) begin
        @(negedge clk);
      end
    end
    wait_quiet("random reads with cancels");
    $display("tb_tc: %0d cancels, %0d written-off reads answered", cancels, stale_answers - stale);
    check(cancels != 0 && stale_answers != stale, "no written-off read answered in random traffic");
    run_valid   = 1'b0;
    latency_min = 2;
    latency_max = 40;
  endtask
