// =============================================================================
// tb_ctx_warm.svh : warm and cold context cases of the job table testbench
// =============================================================================

// The cache stand-in answers a held touch in the cycle after answer_touch.
// The job table registers the strobe, so the context is warm one cycle later
// and offers its pulse the cycle after that.
localparam int WARM_AFTER = 1;
localparam int OFFER_AFTER = 2;

// Count the cycles in which a context offers a pulse
task automatic watch_ready(input int c, input int n, output int offered);
  offered = 0;
  repeat (n) begin
    @(negedge clk);
    offered += int'(sched_ready[c]);
  end
endtask

// Touch offers of one context in the log from index first on
function automatic int touches_of(input int c, input int first);
  int n;
  n = 0;
  for (int k = first; k < touch_log_ctx.size(); k++) n += int'(touch_log_ctx[k] == c);
  return n;
endfunction

// Answer the held touch of site s and return the cycle of its done strobe
task automatic answer_now(input int s, input bit full, output int strobe);
  answer_touch(s, full);
  strobe = cyc + 1;
  @(negedge clk);
  check(touch_done_valid && int'(touch_done.ctx) == t_ctx[s], "done strobe in the next cycle");
endtask

// ---------------------------------------------------------------------------
// Cold after reset, warm after a full touch of the current generation
// ---------------------------------------------------------------------------
task automatic test_cold_start();
  int c;
  int at;
  int strobe;
  int offered;
  reset_all();
  $display("tb_ctx: case cold_start from cycle %0d", cyc);
  c = 1;
  touch_hold = 1;
  post(0, make_desc(1, 2, 0, 1, 0, 32'hC01D_0001));
  wait_touch(c, 20, at);
  check(touch_log_gen[$] == 0, "touch of generation 0 after reset");
  commits(0, 2);
  watch_ready(c, 40, offered);
  check(offered == 0, "cold context offers no pulse");
  answer_now(0, 1, strobe);
  check(!sched_ready[c], "not offered in the cycle of the done strobe");
  @(negedge clk);
  check(!sched_ready[c], "not offered in the cycle the context turns warm");
  @(negedge clk);
  check(cyc == strobe + OFFER_AFTER && sched_ready[c], "offered two cycles after the done strobe");
  touch_hold = 0;
  settle(20000);
  check(job_ready_seen[c] == strobe + WARM_AFTER, $sformatf(
        "READY_CYCLE %0d, the context turned warm in %0d", job_ready_seen[c], strobe + WARM_AFTER));
  check(touches_of(c, 0) == 1, "one touch for the job");
  expect_drained("cold_start");
  expect_no_leak("cold_start");
endtask

// ---------------------------------------------------------------------------
// A swap between the issue and the answer of a touch leaves the context cold
// ---------------------------------------------------------------------------
task automatic test_stale_touch();
  int c;
  int s;
  int at;
  int strobe;
  int offered;
  reset_all();
  $display("tb_ctx: case stale_touch from cycle %0d", cyc);
  s = 1;
  c = CPS + 2;
  touch_hold = 1;
  post(s, make_desc(2, 2, 0, 1, 0, 32'h57A1_0001));
  wait_touch(c, 20, at);
  commits(s, 2);
  run(5);
  swap(c, 64'h7_0000);
  run(3);
  answer_now(s, 1, strobe);
  check(int'(touch_done.gen) == 0, "stale done carries the old generation");
  watch_ready(c, 30, offered);
  check(offered == 0, "stale touch does not warm the context");
  check(touches_of(c, 0) == 2 && touch_log_gen[$] == 1, "new touch of the new generation");
  check(touch_log_at[$] > strobe, "new touch only after the old one was answered");
  answer_now(s, 1, strobe);
  run(OFFER_AFTER);
  check(sched_ready[c], "warm on the new generation");
  touch_hold = 0;
  settle(20000);
  check(job_ready_seen[c] == strobe + WARM_AFTER, "READY_CYCLE at the answer of the new touch");
  expect_drained("stale_touch");
  expect_no_leak("stale_touch");
endtask

// ---------------------------------------------------------------------------
// A cancelled touch leaves the context cold and a new touch follows
// ---------------------------------------------------------------------------
task automatic test_cancelled_touch();
  int c;
  int s;
  int at;
  int strobe;
  int offered;
  int accepted;
  reset_all();
  $display("tb_ctx: case cancelled_touch from cycle %0d", cyc);
  s = 2;
  c = 2 * CPS;
  touch_hold = 1;
  post(s, make_desc(0, 3, 0, 1, 0, 32'hCA9C_0001));
  wait_touch(c, 20, at);
  commits(s, 1);
  run(10);
  answer_now(s, 0, strobe);
  watch_ready(c, 30, offered);
  check(offered == 0, "cancelled touch does not warm the context");
  check(touches_of(c, 0) == 2 && touch_log_at[$] > strobe, "a new touch after the cancel");

  // Swap with a cancel, the next touch carries the new generation
  swap(c, 64'h9_0000);
  run(2);
  answer_now(s, 0, strobe);
  wait_touch(c, 40, at);
  check(touch_log_gen[$] == 1, "touch of the new generation after the swap");

  // Poisoned while cold, so the job was never ready
  accepted = accept_at[s];
  poison_req_mask = 1 << c;
  poison_req = 1;
  run(2);
  check(!m_warm[c], "still cold");
  answer_now(s, 0, strobe);
  touch_hold = 0;
  settle(20000);
  check(job_ready_seen[c] == accepted, $sformatf(
        "READY_CYCLE of a job never ready is its acceptance, %0d against %0d", job_ready_seen[c],
        accepted));
  expect_drained("cancelled_touch");
  expect_no_leak("cancelled_touch");
endtask

// ---------------------------------------------------------------------------
// A poisoned fill makes the context cold and invalidates its lines
// ---------------------------------------------------------------------------
task automatic test_poison_cold();
  int c;
  int s;
  int first;
  reset_all();
  $display("tb_ctx: case poison_cold from cycle %0d", cyc);
  s = 3;
  c = 3 * CPS + 1;
  work_min = 100;
  work_max = 150;
  post(s, make_desc(1, 4, 0, 1, 0, 32'h9C01_0001));
  post(s, make_desc(1, 2, 0, 1, 0, 32'h9C01_0002));
  run(4);
  commits(s, 3);
  while (mdisp[c] == 0) run(1);
  check(m_warm[c] && touches_of(c, 0) == 1, "warm after one touch");
  run(20);
  first = touch_log_ctx.size();
  poison_req_mask = 1 << c;
  poison_req = 1;
  run(3);
  check(!m_warm[c] && !sched_ready[c], "poison makes the context cold");
  commits(s, 2);
  settle(20000);
  check(inval_at[c] >= 0, "the context's lines were invalidated");
  check(touches_of(c, first) == 1, "one touch after the poison");
  for (int k = first; k < touch_log_ctx.size(); k++) begin
    if (touch_log_ctx[k] == c) check(touch_log_at[k] > inval_at[c], "touch after the invalidate");
  end
  work_min = 8;
  work_max = 60;
  expect_drained("poison_cold");
  expect_no_leak("poison_cold");
endtask

// ---------------------------------------------------------------------------
// A watchdog expiry keeps the lines and the warmth of the context
// ---------------------------------------------------------------------------
task automatic test_timeout_warm();
  int c;
  int s;
  int first;
  reset_all();
  $display("tb_ctx: case timeout_warm from cycle %0d", cyc);
  s = 0;
  c = 2;
  post(s, make_desc(2, 3, 0, 1, 1, 32'h7A40_0001));
  post(s, make_desc(2, 2, 0, 1, 0, 32'h7A40_0002));
  run(4);
  commits(s, 1);
  while (mdisp[c] == 0) run(1);
  hang[c] = 1;
  commits(s, 1);
  first = touch_log_ctx.size();
  while (abort_at[c] < 0) run(1);
  check(m_warm[c], "warm after the expiry");
  hang[c] = 0;
  commits(s, 3);
  settle(20000);
  check(inval_at[c] < 0, "no invalidate after a watchdog expiry");
  check(touches_of(c, first) == 0, "the pending job of a warm context needs no touch");
  check(job_ready_seen[c] >= abort_at[c], "pending job ready after the expiry");
  expect_drained("timeout_warm");
  expect_no_leak("timeout_warm");
endtask

// ---------------------------------------------------------------------------
// Real-time acceptance on a warm context touches it again
// ---------------------------------------------------------------------------
task automatic test_rt_accept_warm();
  int c;
  int s;
  int at;
  int strobe;
  int offered;
  int first;
  reset_all();
  $display("tb_ctx: case rt_accept_warm from cycle %0d", cyc);
  s = 1;
  c = CPS + 1;
  post(s, make_desc(1, 2, 0, 1, 0, 32'h47A0_0001));
  run(4);
  commits(s, 2);
  settle(20000);
  check(m_warm[c] && touches_of(c, 0) == 1, "warm after the first job");

  // Real-time job touched again and held until the answer
  touch_hold = 1;
  first = touch_log_ctx.size();
  post(s, make_desc(1, 2, 1, 1, 0, 32'h47A0_0002));
  wait_touch(c, 20, at);
  check(at == accept_at[s] + 2, "touch offered two cycles after the real-time acceptance");
  commits(s, 2);
  watch_ready(c, 40, offered);
  check(offered == 0 && sched_rt[c], "real-time job held until its touch is answered");
  answer_now(s, 1, strobe);
  run(OFFER_AFTER);
  check(sched_ready[c], "real-time job offered after the answer");
  touch_hold = 0;
  settle(20000);
  check(job_ready_seen[c] == strobe + WARM_AFTER, "READY_CYCLE at the answer of the touch");

  // Background job of a warm context, ready at its first window
  first = touch_log_ctx.size();
  post(s, make_desc(1, 1, 0, 1, 0, 32'h47A0_0003));
  run(20);
  commits(s, 1);
  settle(20000);
  check(touches_of(c, first) == 0, "no touch for a background job of a warm context");
  check(job_ready_seen[c] == commit_at[s], "READY_CYCLE at the first window");
  expect_drained("rt_accept_warm");
  expect_no_leak("rt_accept_warm");
endtask

// ---------------------------------------------------------------------------
// The watchdog does not count while the context is cold
// ---------------------------------------------------------------------------
task automatic test_watchdog_cold();
  int c;
  int s;
  int at;
  int strobe;
  int expiry;
  reset_all();
  $display("tb_ctx: case watchdog_cold from cycle %0d", cyc);
  s = 2;
  c = 2 * CPS + 3;
  touch_hold = 1;
  hang[c] = 1;
  post(s, make_desc(3, 3, 0, 1, 1, 32'h7DC0_0001));
  wait_touch(c, 20, at);
  commits(s, 1);
  run(1500);
  check(timeout_at[s] < 0 && abort_at[c] < 0, "no expiry while cold");
  answer_now(s, 1, strobe);
  expiry = strobe + WARM_AFTER + 1024 - 1;
  while (cyc <= expiry + 2) run(1);
  check(abort_at[c] == expiry, $sformatf("expiry in cycle %0d, expected %0d", abort_at[c], expiry));
  check(timeout_at[s] == expiry + 2, $sformatf(
        "TIMEOUT cause in cycle %0d, expected %0d", timeout_at[s], expiry + 2));
  touch_hold = 0;
  hang[c] = 0;
  settle(20000);
  expect_drained("watchdog_cold");
  expect_no_leak("watchdog_cold");
endtask

// ---------------------------------------------------------------------------
// One open touch per site, and sites do not wait for each other
// ---------------------------------------------------------------------------
task automatic test_touch_per_site();
  int strobe;
  int n0;
  int first0;
  int other;
  reset_all();
  $display("tb_ctx: case touch_per_site from cycle %0d", cyc);
  touch_hold = 1;
  post(0, make_desc(0, 1, 0, 1, 0, 32'h0E50_0001));
  post(0, make_desc(1, 1, 0, 1, 0, 32'h0E50_0002));
  post(1, make_desc(0, 1, 0, 1, 0, 32'h0E50_0003));
  run(4);
  commits(0, 1);
  commits(1, 1);
  run(60);
  n0 = touches_of(0, 0) + touches_of(1, 0);
  check(n0 == 1, $sformatf("one touch of site 0 open, %0d offered", n0));
  check(touches_of(CPS, 0) == 1, "site 1 touched while site 0 holds its touch");
  check(t_open[0] && t_open[1], "both sites hold a touch");
  first0 = t_ctx[0];
  other = (first0 == 0) ? 1 : 0;
  answer_now(1, 1, strobe);
  answer_now(0, 1, strobe);
  run(10);
  check(touches_of(other, 0) == 1, "the other context of site 0 takes its turn");
  for (int k = 0; k < touch_log_ctx.size(); k++) begin
    if (touch_log_ctx[k] == other) check(touch_log_at[k] > strobe, "second touch after the first");
  end
  answer_now(0, 1, strobe);
  touch_hold = 0;
  settle(20000);
  expect_drained("touch_per_site");
  expect_no_leak("touch_per_site");
endtask

// ---------------------------------------------------------------------------
// A done report meeting a swap or a poisoned fill in one cycle
// ---------------------------------------------------------------------------
task automatic test_touch_meet();
  int c;
  int s;
  int at;
  int strobe;
  int offered;
  int first;
  reset_all();
  $display("tb_ctx: case touch_meet from cycle %0d", cyc);
  s = 3;
  c = 3 * CPS + 2;
  touch_hold = 1;
  post(s, make_desc(2, 2, 0, 1, 0, 32'h3EE7_0001));
  wait_touch(c, 20, at);
  commits(s, 1);
  run(5);

  // The swap shows in the cycle of the done strobe
  answer_now(s, 1, strobe);
  swap(c, 64'h5_0000);
  watch_ready(c, 20, offered);
  check(offered == 0, "done report and swap in one cycle leave the context cold");
  check(touch_log_gen[$] == 1 && touch_log_at[$] > strobe, "touch of the new generation follows");
  answer_now(s, 1, strobe);
  run(OFFER_AFTER);
  check(sched_ready[c], "warm on the new generation");

  // A real-time job's touch answered in the cycle of a poisoned fill
  post(s, make_desc(2, 1, 1, 1, 0, 32'h3EE7_0002));
  wait_touch(c, 20, at);
  first = touch_log_ctx.size();
  answer_touch(s, 1);
  poison_req_mask = 1 << c;
  poison_req = 1;
  @(negedge clk);
  check(touch_done_valid && poison_valid, "done report and poison in one cycle");
  watch_ready(c, 10, offered);
  check(offered == 0 && !m_warm[c], "done report and poison in one cycle leave the context cold");
  touch_hold = 0;
  commits(s, 2);
  settle(20000);
  check(inval_at[c] >= 0, "poisoned context invalidated");
  check(touches_of(c, first) == 1, "one touch after the poison");
  expect_drained("touch_meet");
  expect_no_leak("touch_meet");
endtask
