// =============================================================================
// tb_ctx_tests.svh : directed and random cases of the job table testbench
// =============================================================================

// ---------------------------------------------------------------------------
// Claims, dispatch and records of plain jobs
// ---------------------------------------------------------------------------
task automatic test_basic();
  int c0;
  int c1;
  reset_all();
  $display("tb_ctx: case basic from cycle %0d", cyc);
  c0 = 0;
  c1 = CPS + 1;
  set_cfg(c0, 0, 3, 16'h4000, 16'h2000);
  set_cfg(c1, 1, 7, 16'h6000, 16'h1000);
  check_latency = 1;
  n_latency = 0;
  run(2);
  post(0, make_desc(0, 5, 0, 1, 0, 32'hA0A0_0001));
  post(1, make_desc(1, 3, 0, 0, 0, 32'hB1B1_0002));
  run(4);
  check(job_active[c0] && job_active[c1], "jobs active after acceptance");
  commits(0, 5);
  commits(1, 3);
  settle(20000);
  check(!job_active[c0] && !job_active[c1], "jobs closed");
  check(n_latency == 7, "every record of the case was timed");
  expect_drained("basic");
  expect_no_leak("basic");
endtask

// ---------------------------------------------------------------------------
// Claim FIFO overrun and WINDOW_SKIPPED
// ---------------------------------------------------------------------------
task automatic test_overrun();
  int c;
  reset_all();
  $display("tb_ctx: case overrun from cycle %0d", cyc);
  c = 2 * CPS + 2;
  allow[c] = 0;
  post(2, make_desc(2, 20, 0, 1, 0, 32'hC0DE_0003));
  run(4);
  commits(2, DEPTH + 2);
  run(3 * (DEPTH + 2) + 10);
  check(overrun_count[c] == 16'd2, "two windows skipped by the full FIFO");
  check(moverrun[c] == 2, "model agrees on the skipped windows");
  allow[c] = 1;
  run(200);
  commits(2, 4);
  settle(20000);
  check(overrun_count[c] == 16'd2, "overrun count kept across the job");
  expect_drained("overrun");
  expect_no_leak("overrun");
endtask

// ---------------------------------------------------------------------------
// The pending job claims once the active job holds its count
// ---------------------------------------------------------------------------
task automatic test_pending_claims();
  int ca;
  int cb;
  reset_all();
  $display("tb_ctx: case pending_claims from cycle %0d", cyc);
  ca = 3 * CPS + 1;
  cb = 3 * CPS;
  allow[ca] = 0;
  allow[cb] = 0;
  post(3, make_desc(1, 2, 0, 1, 0, 32'h0000_1111));
  post(3, make_desc(1, 3, 0, 1, 0, 32'h0000_2222));
  post(3, make_desc(0, 6, 0, 0, 0, 32'h0000_3333));
  run(6);
  check(job_active[ca] && job_pending[ca], "active and pending job on one context");
  commits(3, 7);
  run(30);
  check(fseg[ca].size() == 5 && fseg[cb].size() == 6, "claims of both jobs held");
  allow[ca] = 1;
  allow[cb] = 1;
  settle(20000);
  check(!job_pending[ca] && !job_active[ca], "pending job promoted and closed");
  expect_drained("pending");
  expect_no_leak("pending");
endtask

// ---------------------------------------------------------------------------
// BAD_DESCRIPTOR cases
// ---------------------------------------------------------------------------
task automatic test_bad_descriptors();
  logic [255:0] d;
  int bits[$];
  reset_all();
  $display("tb_ctx: case bad_descriptors from cycle %0d", cyc);
  post(1, make_desc(CPS, 2, 0, 1, 0, 32'hBAD0_0001));
  post(1, make_desc(31, 2, 0, 1, 0, 32'hBAD0_0002));
  post(1, make_desc(0, 0, 0, 1, 0, 32'hBAD0_0003));
  bits = '{5, 7, 10, 31, 48, 63, 80, 95, 128, 160, 200, 255};
  foreach (bits[i]) begin
    d = make_desc(1, 2, 1, 1, 0, 32'hBAD1_0000 + i);
    d[bits[i]] = 1'b1;
    post(1, d);
  end
  post(1, make_desc(1, 1, 0, 1, 0, 32'h600D_0001));
  run(60);
  for (int c = CPS; c < 2 * CPS; c++) begin
    if (c != CPS + 1) check(!job_active[c], "a bad descriptor takes no context");
  end
  commits(1, 1);
  settle(20000);
  expect_drained("bad descriptors");
  expect_no_leak("bad descriptors");
endtask

// ---------------------------------------------------------------------------
// Every descriptor bit set alone on a good descriptor
// ---------------------------------------------------------------------------
// A reserved bit gives BAD_DESCRIPTOR, a field bit gives a job that runs. The
// upper pulse-count bits are left out because those jobs would need thousands
// of windows.
task automatic test_descriptor_bits();
  logic [255:0] d;
  bit busy;
  reset_all();
  $display("tb_ctx: case descriptor_bits from cycle %0d", cyc);
  for (int b = 0; b < 256; b++) begin
    if (b >= 35 && b < 48) continue;
    d = make_desc(1, 1, 0, 1, 0, 32'hB175_0000 + b);
    d[b] = 1'b1;
    post(3, d);
  end

  // Windows until every job of the site has its pulses
  busy = 1'b1;
  for (int k = 0; k < 600 && busy; k++) begin
    busy = desc_q[3].size() > 0;
    for (int c = 3 * CPS; c < 4 * CPS; c++) busy |= mj[c][0].valid || mj[c][1].valid;
    if (busy) begin
      commits(3, 1);
      run(60);
    end
  end
  check(!busy, "descriptor bit case finished its jobs");
  settle(20000);
  expect_drained("descriptor bits");
  expect_no_leak("descriptor bits");
endtask

// ---------------------------------------------------------------------------
// Real-time admission at the limit and one past it
// ---------------------------------------------------------------------------
task automatic test_admission();
  int c;
  reset_all();
  $display("tb_ctx: case admission from cycle %0d", cyc);
  c = 1;
  set_cfg(c, 0, 4, 16'h3000, 16'h7000);
  run(2);
  post(0, make_desc(1, MAX_EXH, 1, 1, 0, 32'h0AD0_0001));
  post(0, make_desc(1, MAX_EXH + 1, 1, 1, 0, 32'h0AD0_0002));
  run(4);
  check(sched_rt[c], "job at the exhaustive limit is real-time");
  commits(0, 2 * MAX_EXH + 1);
  settle(20000);
  set_cfg(c, 1, 4, 16'h3000, 16'h7000);
  run(2);
  post(0, make_desc(1, MAX_CF, 1, 0, 0, 32'h0AD0_0003));
  post(0, make_desc(1, MAX_CF + 1, 1, 0, 0, 32'h0AD0_0004));
  commits(0, 2 * MAX_CF + 1);
  settle(20000);
  expect_drained("admission");
  expect_no_leak("admission");
endtask

// ---------------------------------------------------------------------------
// A configuration write in the cycle of acceptance is not seen by the job
// ---------------------------------------------------------------------------
task automatic test_mode_change();
  int c;
  reset_all();
  $display("tb_ctx: case mode_change from cycle %0d", cyc);
  c = CPS;
  set_cfg(c, 0, 2, 16'h1000, 16'h3000);
  allow[c] = 0;
  run(2);
  post(1, make_desc(0, 4, 0, 1, 0, 32'h3D00_0001));
  @(negedge clk);
  check(desc_q[1].size() == 0, "descriptor accepted in its first cycle");
  set_cfg(c, 1, 9, 16'h5555, 16'h0AAA);
  run(2);
  check(ctx_cfg[c].mode == MODE_COARSE_FINE, "configuration changed");
  allow[c] = 1;
  commits(1, 4);
  settle(20000);
  post(1, make_desc(0, 2, 0, 1, 0, 32'h3D00_0002));
  commits(1, 2);
  settle(20000);
  expect_drained("mode change");
  expect_no_leak("mode change");
endtask

// ---------------------------------------------------------------------------
// Watchdog expiry: TIMEOUT, claims released once, pending job goes on
// ---------------------------------------------------------------------------
task automatic test_watchdog();
  int c;
  int expire;
  reset_all();
  $display("tb_ctx: case watchdog from cycle %0d", cyc);
  c = 2 * CPS;
  post(2, make_desc(0, 5, 0, 1, 2, 32'h7D00_0001));
  run(1);
  post(2, make_desc(0, 2, 0, 1, 0, 32'h7D00_0002));
  run(4);
  commits(2, 1);
  while (mj[c][mact[c]].done < 1) run(1);
  hang[c] = 1;
  commits(2, 2);
  run(60);
  allow[c] = 0;
  commits(2, 1);
  run(20);
  check(fseg[c].size() == 3 && mdisp[c] == 2, "two hung pulses and one waiting claim");
  check(job_active[c], "job still active before expiry");
  while (abort_at[c] < 0) run(1);
  expire = abort_at[c];
  check(exp_rec[c].size() == 1, "TIMEOUT record expected at expiry");
  hang[c] = 0;
  allow[c] = 1;
  timeout_handoff = 0;
  run(FLUSH + 40);
  check(timeout_handoff >= expire + FLUSH && timeout_handoff <= expire + FLUSH + 40, $sformatf(
        "TIMEOUT record %0d cycles after expiry", timeout_handoff - expire));
  check(n_final[c] == 1 && n_not_final[c] == 0, "abandon of the expired job reported final");
  commits(2, 2);
  settle(20000);
  expect_drained("watchdog");
  expect_no_leak("watchdog");
endtask

// ---------------------------------------------------------------------------
// Poisoned fill aborts the jobs of the named contexts
// ---------------------------------------------------------------------------
task automatic test_poison();
  int c;
  int d;
  reset_all();
  $display("tb_ctx: case poison from cycle %0d", cyc);
  c = 3 * CPS + 2;
  d = 1 * CPS + 3;
  work_min = 100;
  work_max = 150;
  post(3, make_desc(2, 4, 0, 1, 0, 32'h9015_0001));
  post(1, make_desc(3, 6, 1, 1, 0, 32'h9015_0002));
  run(4);
  commits(3, 3);
  commits(1, 2);
  run(150);
  poison_req_mask = (1 << c) | (1 << d);
  poison_req = 1;
  run(300);
  check(n_final[c] == 1 && n_final[d] == 1, "abandons of the poisoned jobs reported final");
  check(n_not_final[c] == 0 && n_not_final[d] == 0, "every abandon of a poisoned job final");
  commits(1, 2);
  settle(20000);
  work_min = 8;
  work_max = 60;
  expect_drained("poison");
  expect_no_leak("poison");
endtask

// ---------------------------------------------------------------------------
// Results that meet an abort: counted in no record and never reported taken
// ---------------------------------------------------------------------------
// Wait until a pulse of context c has passed its last MAC cycle
task automatic wait_mac_done(input int c);
  bit found;
  found = 0;
  while (!found) begin
    foreach (flight[i]) if (flight[i].c == c && flight[i].mac_done < cyc) found = 1;
    if (!found) run(1);
  end
endtask

// The second pulse of each job finishes its MAC cycles before the abort, and
// its result is held back until the abort has been taken.
task automatic test_abort_results();
  int c;
  int d;
  int e;
  int s;
  int taken;
  int dropped;
  int waited;
  reset_all();
  $display("tb_ctx: case abort_results from cycle %0d", cyc);
  c = 1 * CPS + 1;
  d = 2 * CPS + 2;
  s = 3;
  e = s * CPS;

  // Watchdog expiry
  post(1, make_desc(1, 2, 0, 1, 1, 32'hAB00_0001));
  run(4);
  commits(1, 1);
  while (mj[c][mact[c]].done < 1) run(1);
  auto_results = 0;
  commits(1, 1);
  wait_mac_done(c);
  taken = n_taken;
  dropped = n_dropped;
  while (abort_at[c] < 0) run(1);
  auto_results = 1;
  run(FLUSH + 40);
  check(n_taken == taken && n_dropped == dropped + 1,
        "result after a watchdog expiry dropped and not reported");
  check(!job_active[c] && exp_rec[c].size() == 0, "TIMEOUT record with one pulse done");

  // Poisoned fill
  post(2, make_desc(2, 2, 0, 1, 0, 32'hAB00_0002));
  run(4);
  commits(2, 1);
  while (mj[d][mact[d]].done < 1) run(1);
  auto_results = 0;
  commits(2, 1);
  wait_mac_done(d);
  taken = n_taken;
  dropped = n_dropped;
  poison_req_mask = 1 << d;
  poison_req = 1;
  while (abort_at[d] < 0) run(1);
  auto_results = 1;
  run(FLUSH + 40);
  check(n_taken == taken && n_dropped == dropped + 1,
        "result after a poisoned fill dropped and not reported");
  check(!job_active[d] && exp_rec[d].size() == 0, "POISONED record with one pulse done");

  // Site reset
  keep_site_flights = 1;
  post(s, make_desc(0, 2, 0, 1, 0, 32'hAB00_0003));
  run(4);
  commits(s, 1);
  while (mj[e][mact[e]].done < 1) run(1);
  auto_results = 0;
  commits(s, 1);
  wait_mac_done(e);
  taken = n_taken;
  dropped = n_dropped;
  reset_hold[s] = 1'b1;
  while (!site_down[s]) run(1);
  auto_results = 1;
  waited = 0;
  while (!(site_flush[s] && site_quiet[s]) && waited < 2000) begin
    run(1);
    waited++;
  end
  check(n_taken == taken && n_dropped == dropped + 1,
        "result after a site reset dropped and not reported");
  run(50);
  reset_hold[s] = 1'b0;
  keep_site_flights = 0;
  repeat (3) @(negedge clk);
  post(s, make_desc(0, 1, 0, 1, 0, 32'hAB00_0004));
  commits(s, 1);
  settle(20000);
  $display("tb_ctx: abort_results: %0d results taken, %0d dropped", n_taken, n_dropped);
  expect_drained("abort_results");
  expect_no_leak("abort_results");
endtask

// ---------------------------------------------------------------------------
// Rewinds before and after demotion
// ---------------------------------------------------------------------------
task automatic test_rewind();
  int c;
  reset_all();
  $display("tb_ctx: case rewind from cycle %0d", cyc);
  c = 2;
  work_min = 150;
  work_max = 200;
  post(0, make_desc(2, 3, 1, 1, 0, 32'hAB00_0001));
  run(4);
  commits(0, 3);
  run(60);
  rewind_req = c;
  run(40);
  demote_req = c;
  run(120);
  check(!sched_rt[c], "demoted job is background");
  rewind_req = c;
  settle(20000);
  post(0, make_desc(2, 4, 0, 1, 0, 32'hAB00_0002));
  commits(0, 4);
  run(30);
  rewind_req = c;
  settle(20000);
  check(n_not_final[c] == 3 && n_final[c] == 0, "abandons of the rewinds not reported final");
  work_min = 8;
  work_max = 60;
  expect_drained("rewind");
  expect_no_leak("rewind");
endtask

// ---------------------------------------------------------------------------
// Withdraw of the newest pulse from the correlator's next slot
// ---------------------------------------------------------------------------
// The context steps back onto the withdrawn window and offers it again, the
// pulse in front is untouched, and the withdrawn pulse takes no second ring
// entry when it is dispatched again.
task automatic test_withdraw();
  int c;
  int in_flight;
  int released;
  reset_all();
  $display("tb_ctx: case withdraw from cycle %0d", cyc);
  c = CPS + 1;
  work_min = 300;
  work_max = 320;
  post(1, make_desc(1, 4, 0, 1, 0, 32'hAB00_0003));
  run(4);
  commits(1, 4);
  in_flight = 0;
  while (in_flight < 2) begin
    run(1);
    in_flight = 0;
    foreach (flight[i]) if (flight[i].c == c) in_flight++;
  end
  allow[c] = 0;
  run(2);
  check(mdisp[c] == 2 && !offer_valid_r, "two pulses of the context dispatched");
  released = n_records;
  withdrawn_req = c;
  run(4);
  check(sched_ready[c] && int'(sched_pulse[c].seg) == withdrawn_seg &&
          int'(sched_pulse[c].ticket) == 1, $sformatf(
        "withdrawn window offered again: ready %0d segment %0d ticket %0d, expected %0d",
        sched_ready[c], sched_pulse[c].seg, sched_pulse[c].ticket, withdrawn_seg));
  check(!sched_last[c], "last flag after the withdraw");
  in_flight = 0;
  foreach (flight[i]) if (flight[i].c == c) in_flight++;
  check(in_flight == 1 && n_records == released, "pulse in front of the withdrawn one untouched");
  allow[c] = 1;
  settle(20000);
  check(!job_active[c], "job with a withdrawn pulse closed");
  check(ring_unused[1] == 0, $sformatf("%0d ring entries reserved and never used", ring_unused[1]));
  work_min = 8;
  work_max = 60;
  expect_drained("withdraw");
  expect_no_leak("withdraw");
endtask

// ---------------------------------------------------------------------------
// Site reset and site error in mid-traffic
// ---------------------------------------------------------------------------
task automatic test_site_reset(input bit by_error);
  int s;
  int waited;
  int first;
  reset_all();
  $display("tb_ctx: case site_reset from cycle %0d", cyc);
  s = 2;
  work_min = 60;
  work_max = 120;
  for (int k = 0; k < NUM_SITES; k++) begin
    post(k, make_desc(0, 6, 0, 1, 0, 32'h5E00_0000 + k));
    post(k, make_desc(1, 4, 1, 1, 0, 32'h5E10_0000 + k));
    post(k, make_desc(1, 3, 0, 0, 0, 32'h5E20_0000 + k));
  end
  run(6);
  for (int k = 0; k < 5; k++) begin
    for (int t = 0; t < NUM_SITES; t++) commits(t, 1);
  end
  run(180);
  check(m_warm[s*CPS], "context 0 of the site warm before its abort");
  if (by_error) begin
    site_err_site  <= @(posedge clk) SITE_W'(s);
    site_err_valid <= @(posedge clk) 1'b1;
    @(negedge clk);
    site_err_valid <= @(posedge clk) 1'b0;
    @(negedge clk);
    site_enable[s] = 1'b0;
  end else begin
    reset_hold[s] = 1'b1;
  end
  waited = 0;
  while (!(site_flush[s] && site_quiet[s]) && waited < 2000) begin
    run(1);
    waited++;
  end
  check(site_flush[s] && site_quiet[s], "site drained, flushed and quiet");
  for (int c = s * CPS; c < (s + 1) * CPS; c++) begin
    check(n_not_final[c] >= 1 && n_final[c] == 0,
          "abandons of a site going down not reported final");
  end
  check(waited >= FLUSH, "flush only after the pulses have left");
  for (int c = s * CPS; c < (s + 1) * CPS; c++) begin
    check(!job_active[c] && !job_pending[c], "jobs of the reset site dropped");
  end
  run(50);
  if (by_error) site_enable[s] = 1'b1;
  else reset_hold[s] = 1'b0;
  first = touch_log_ctx.size();
  post(s, make_desc(3, 2, 0, 1, 0, 32'h5EAF_0001));
  // The restart reaches the sequencer as a register strobe
  repeat (3) @(negedge clk);
  check(!site_flush[s], "flush dropped when the site comes back");
  check(!m_warm[s*CPS], "context 0 of the site cold after its abort");
  post(s, make_desc(0, 1, 0, 1, 0, 32'h5EAF_0002));
  commits(s, 2);
  for (int t = 0; t < NUM_SITES; t++) if (t != s) commits(t, 10);
  settle(40000);
  check(touches_of(s * CPS, first) == 1, "context 0 touched again after the abort of its site");
  work_min = 8;
  work_max = 60;
  expect_drained(by_error ? "site error" : "site reset");
  expect_no_leak(by_error ? "site error" : "site reset");
endtask

// ---------------------------------------------------------------------------
// Random traffic with backpressure, small rings and abandons
// ---------------------------------------------------------------------------
task automatic test_random(input int rounds, input bit mid_reset);
  reset_all();
  $display("tb_ctx: case random from cycle %0d", cyc);
  n_touches = 0;
  n_cold_done = 0;
  cpl_ready_pct = 55;
  maint_ready_pct = 40;
  rewind_pct = 3;
  cancel_pct = 50;
  touch_min = 2;
  touch_max = 80;
  for (int s = 0; s < NUM_SITES; s++) ring_cap[s] = 5 + s;
  for (int c = 0; c < NUM_CTX; c++)
    set_cfg(c, $urandom_range(0, 1), $urandom_range(0, 31), $urandom(), $urandom());
  for (int r = 0; r < rounds; r++) begin
    for (int s = 0; s < NUM_SITES; s++) begin
      if (desc_q[s].size() < 3 && $urandom_range(0, 3) == 0) begin
        automatic logic [255:0] d;
        d = make_desc(
            $urandom_range(
                0, CPS - 1
            ),
            $urandom_range(
                1, 8
            ),
            $urandom_range(
                0, 1
            ),
            $urandom_range(
                0, 1
            ),
            0,
            $urandom()
        );
        if ($urandom_range(0, 15) == 0) begin
          automatic
          int
          pos[4] = '{
              $urandom_range(10, 31),
              $urandom_range(48, 63),
              $urandom_range(80, 95),
              $urandom_range(128, 255)
          };
          d[pos[$urandom_range(0, 3)]] = 1'b1;
        end
        if ($urandom_range(0, 31) == 0) d[47:32] = '0;
        post(s, d);
      end
      if ($urandom_range(0, 4) == 0) commits(s, 1);
    end
    if ($urandom_range(0, 9) == 0) begin
      automatic int c = $urandom_range(0, NUM_CTX - 1);
      set_cfg(c, $urandom_range(0, 1), $urandom_range(0, 31), $urandom(), $urandom());
    end
    if ($urandom_range(0, 20) == 0) allow[$urandom_range(0, NUM_CTX-1)] ^= 1'b1;
    // Swaps, most of them on a context whose touch is open
    if ($urandom_range(0, 2) == 0) begin
      automatic int s = $urandom_range(0, NUM_SITES - 1);
      if (t_open[s]) swap(t_ctx[s], longint'($urandom()) << 4);
      else if ($urandom_range(0, 11) == 0)
        swap($urandom_range(0, NUM_CTX - 1), longint'($urandom()) << 4);
    end
    if ($urandom_range(0, 60) == 0) global_enable = !global_enable;
    if (!global_enable && $urandom_range(0, 3) == 0) global_enable = 1'b1;
    run($urandom_range(5, 40));
    if (mid_reset && r == rounds / 2) begin
      reset_all();
      cpl_ready_pct   = 55;
      maint_ready_pct = 40;
      rewind_pct      = 3;
      cancel_pct      = 50;
      touch_min       = 2;
      touch_max       = 80;
      for (int s = 0; s < NUM_SITES; s++) ring_cap[s] = 5 + s;
    end
  end

  // Feed windows until every job has its pulses
  allow = '1;
  global_enable = 1'b1;
  rewind_pct = 0;
  for (int k = 0; k < 400; k++) begin
    automatic bit busy = 0;
    for (int s = 0; s < NUM_SITES; s++) busy |= desc_q[s].size() > 0;
    for (int c = 0; c < NUM_CTX; c++) busy |= mj[c][0].valid || mj[c][1].valid;
    if (!busy) break;
    for (int s = 0; s < NUM_SITES; s++) commits(s, 1);
    run(40);
  end
  settle(200000);
  $display("tb_ctx: random: %0d records, %0d abandons, %0d touches, %0d stale or cancelled",
           n_records, n_abandon, n_touches, n_cold_done);
  check(n_records > 150 && n_abandon > 5, "random traffic reached records and abandons");
  check(n_touches > 50 && n_cold_done > 5, "random traffic reached touches and stale answers");
  expect_drained("random");
  expect_no_leak("random");
endtask

// ---------------------------------------------------------------------------
// Global reset with a descriptor in the first cycle after it
// ---------------------------------------------------------------------------
task automatic test_first_cycle();
  reset_all();
  $display("tb_ctx: case first_cycle from cycle %0d", cyc);
  post(0, make_desc(0, 3, 0, 1, 0, 32'h1111_0000));
  commits(0, 2);
  run(40);
  rst_n = 1'b0;
  repeat (2) @(negedge clk);
  reset_all();
  rst_n = 1'b0;
  @(negedge clk);
  post(3, make_desc(1, 2, 0, 1, 0, 32'hF125_0001));
  rst_n <= @(posedge clk) 1'b1;
  @(negedge clk);
  @(negedge clk);
  check(desc_q[3].size() == 1, "no descriptor taken before the room flags have seen the credit");
  @(negedge clk);
  check(desc_q[3].size() == 0, "descriptor taken in the second cycle after reset");
  commits(3, 2);
  settle(20000);
  expect_drained("first cycle");
  expect_no_leak("first cycle");
endtask

// ---------------------------------------------------------------------------
// Completion drain stalled under full pulse load
// ---------------------------------------------------------------------------
task automatic test_record_stall();
  int expected;
  int stalled_results;
  reset_all();
  $display("tb_ctx: case record_stall from cycle %0d", cyc);
  work_min = 4;
  work_max = 12;
  for (int c = 0; c < NUM_CTX; c++) set_cfg(c, 1, 3, 16'h4000, 16'h2000);
  expected = 0;
  for (int s = 0; s < NUM_SITES; s++) begin
    for (int j = 0; j < 2; j++) begin
      for (int k = 0; k < CPS; k++) begin
        post(s, make_desc(k, 6, 0, 1, 0, 32'h5700_0000 + s * 256 + j * 16 + k));
        expected += 7;
      end
    end
  end
  run(40);
  check(&job_active && &job_pending, "every context holds two jobs");
  for (int s = 0; s < NUM_SITES; s++) commits(s, 12);

  // Hold the drain while every context has windows to run
  cpl_ready_pct   = 0;
  stalled_results = n_results;
  run(10000);
  stalled_results = n_results - stalled_results;
  $display("tb_ctx: record_stall: %0d results taken during the stall", stalled_results);
  check(stalled_results > 0, "results reached the job table during the stall");
  check(n_records == 0, "no record handed while the drain was held");

  cpl_ready_pct = 100;
  settle(200000);
  $display("tb_ctx: record_stall: %0d records of %0d", n_records, expected);
  check(n_records == expected, "every record of the stalled case arrived once");
  check(!(|job_active), "stalled jobs closed");
  expect_drained("record_stall");
  expect_no_leak("record_stall");
  work_min = 8;
  work_max = 60;
endtask

`include "tb_ctx_warm.svh"

// ---------------------------------------------------------------------------
// Sequence
// ---------------------------------------------------------------------------
initial begin
  rst_n = 1'b0;
  test_basic();
  test_overrun();
  test_pending_claims();
  test_bad_descriptors();
  test_descriptor_bits();
  test_admission();
  test_mode_change();
  test_watchdog();
  test_poison();
  test_abort_results();
  test_rewind();
  test_withdraw();
  test_site_reset(0);
  test_site_reset(1);
  test_first_cycle();
  test_record_stall();
  test_cold_start();
  test_stale_touch();
  test_cancelled_touch();
  test_poison_cold();
  test_timeout_warm();
  test_rt_accept_warm();
  test_watchdog_cold();
  test_touch_per_site();
  test_touch_meet();
  test_random(1500, 0);
  test_random(1500, 1);
  $display("tb_ctx: %0d records checked in the last case", n_records);
  $display("tb_ctx: %0d results taken, %0d dropped", n_taken, n_dropped);
  check(n_dropped > 0, "no result dropped");
  $display("tb_ctx: %0d passed, 0 failed", passed);
  $finish;
end
