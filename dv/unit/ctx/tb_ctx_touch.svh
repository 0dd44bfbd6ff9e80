// =============================================================================
// tb_ctx_touch.svh : touch side of the cache and context warmth model
// =============================================================================

// ---------------------------------------------------------------------------
// Cache stand-in, one touch per site
// ---------------------------------------------------------------------------
bit     t_open        [NUM_SITES];
bit     t_taken       [NUM_SITES];
bit     t_live        [NUM_SITES];
bit     t_full        [NUM_SITES];
bit     t_strobed     [NUM_SITES];
int     t_ctx         [NUM_SITES];
int     t_gen         [NUM_SITES];
longint t_base        [NUM_SITES];
int     t_offer       [NUM_SITES];
int     t_done_at     [NUM_SITES];
int     touch_min = 4;
int     touch_max = 40;
bit     touch_hold;
int     cancel_pct;

// Offers and done strobes seen, for the directed cases
int     touch_log_ctx [$];
int     touch_log_gen [$];
int     touch_log_at  [$];
int     done_log_ctx  [$];
int     done_log_at   [$];
bit     done_log_full [$];
int     n_touches;
int     n_cold_done;

// A done strobe waits one cycle, as in the job table's input register
bit     pend_done;
int     pend_ctx;
int     pend_gen;
bit     pend_full;

// ---------------------------------------------------------------------------
// Warmth of each context
// ---------------------------------------------------------------------------
bit     m_warm        [NUM_CTX];
longint m_warm_base   [NUM_CTX];
int     m_warm_gen    [NUM_CTX];
bit     m_warm_now    [NUM_CTX];
bit     m_warm_start  [NUM_CTX];
longint m_base_start  [NUM_CTX];
int     m_gen_start   [NUM_CTX];
bit     m_due_start   [NUM_CTX];
int     m_gen_prev    [NUM_CTX];
longint m_base_prev   [NUM_CTX];
bit     m_hard_prev   [NUM_CTX];
bit     m_need_prev1  [NUM_CTX];
bit     m_need_prev2  [NUM_CTX];
int     m_ready_at    [NUM_CTX];

function automatic void touch_reset();
  for (int s = 0; s < NUM_SITES; s++) begin
    t_open[s]    = 0;
    t_taken[s]   = 0;
    t_strobed[s] = 0;
    t_done_at[s] = NEVER;
  end
  for (int c = 0; c < NUM_CTX; c++) begin
    m_warm[c]       = 0;
    m_warm_now[c]   = 0;
    m_warm_start[c] = 0;
    m_gen_prev[c]   = 0;
    m_base_prev[c]  = 0;
    m_hard_prev[c]  = 0;
    m_need_prev1[c] = 0;
    m_need_prev2[c] = 0;
    m_ready_at[c]   = -1;
  end
  pend_done = 0;
  touch_hold = 0;
  cancel_pct = 0;
  touch_min = 4;
  touch_max = 40;
  touch_log_ctx.delete();
  touch_log_gen.delete();
  touch_log_at.delete();
  done_log_ctx.delete();
  done_log_at.delete();
  done_log_full.delete();
endfunction

// A touch has a reason when a cold context has an active job, or when a
// real-time job waits for a touch not yet sent
function automatic bit model_need(input int c);
  int a;
  bit due;
  a = mact[c];
  if (mdown[c/CPS] || !mj[c][a].valid || mj[c][a].aborting) return 0;
  due = 0;
  for (int j = 0; j < 2; j++) due |= mj[c][j].valid && mj[c][j].touch_due && !mj[c][j].touch_sent;
  return !m_warm[c] || due;
endfunction

// An event that ends a touch early may answer it with full clear
function automatic void touch_cancel(input int s, input int now);
  if (t_open[s] && !t_strobed[s] && $urandom_range(0, 99) < cancel_pct) begin
    t_full[s] = 0;
    if (t_taken[s] && t_done_at[s] > now + 2) t_done_at[s] = now + 2;
  end
endfunction

// Touch offered in cycle now, granted in the cycle before
function automatic void touch_offered(input int now);
  int c;
  int s;
  c = int'(maint.ctx);
  s = int'(maint.site);
  check(s == c / CPS, "touch names the site of its context");
  check(!t_open[s], $sformatf("second open touch of site %0d (context %0d)", s, c));
  check(int'(maint.gen) == m_gen_prev[c], $sformatf(
        "touch generation %0d, current %0d", maint.gen, m_gen_prev[c]));
  check(longint'(maint.base) == m_base_prev[c], "touch base is the current TMPL_BASE");
  check(!m_hard_prev[c], "touch granted in a cycle of poison or site down");
  check(m_need_prev2[c], $sformatf("touch of context %0d without a cold job or a new real-time job",
                                   c));
  foreach (maint_op[i]) begin
    check(!(maint_op[i] == int'(TCM_INVAL_CTX) && maint_ctx[i] == c),
          "touch ahead of the invalidate of its context");
  end
  t_open[s]    = 1;
  t_taken[s]   = 0;
  t_live[s]    = 1;
  t_full[s]    = 1;
  t_strobed[s] = 0;
  t_ctx[s]     = c;
  t_gen[s]     = int'(maint.gen);
  t_base[s]    = longint'(maint.base);
  t_offer[s]   = now;
  t_done_at[s] = NEVER;
  n_touches++;
  touch_log_ctx.push_back(c);
  touch_log_gen.push_back(int'(maint.gen));
  touch_log_at.push_back(now);

  // It covers the jobs waiting for a touch when it was granted
  for (int j = 0; j < 2; j++) begin
    if (mj[c][j].valid && mj[c][j].touch_due && mj[c][j].accepted <= now - 2)
      mj[c][j].touch_sent = 1;
  end
endfunction

// Warmth step at the start of the model step of cycle now
function automatic void touch_step(input int now);
  bit cold[NUM_CTX];

  for (int c = 0; c < NUM_CTX; c++) begin
    m_warm_start[c] = m_warm[c];
    m_base_start[c] = m_warm_base[c];
    m_gen_start[c]  = m_warm_gen[c];
    m_due_start[c]  = mj[c][mact[c]].valid && mj[c][mact[c]].touch_due;
  end

  // Touch offered this cycle
  if (maint_valid && (!prev_maint_valid || prev_maint_ready) && maint.op == TCM_TOUCH) begin
    touch_offered(now);
  end
  if (maint_valid && maint_ready && maint.op == TCM_TOUCH) begin
    automatic int s = int'(maint.site);
    t_taken[s] = 1;
    if (!touch_hold) t_done_at[s] = now + $urandom_range(touch_min, touch_max);
    if (!t_full[s]) t_done_at[s] = now + 2;
  end

  // Cold events of this cycle
  for (int c = 0; c < NUM_CTX; c++) begin
    cold[c] = int'(ctx_cfg[c].gen) != m_gen_prev[c] || (poison_valid && poison_ctx[c]) ||
              site_down[c/CPS];
    if (cold[c] && t_open[c/CPS] && t_ctx[c/CPS] == c) touch_cancel(c / CPS, now);
  end

  // Done strobe of the last cycle
  for (int c = 0; c < NUM_CTX; c++) m_warm_now[c] = m_warm[c] && !cold[c];
  if (pend_done) begin
    automatic int c = pend_ctx;
    automatic int s = c / CPS;
    automatic bit warms;
    check(t_open[s] && t_ctx[s] == c, "done report of an open touch");
    warms = pend_full && t_live[s] && pend_gen == int'(ctx_cfg[c].gen) && !cold[c];
    for (int j = 0; j < 2; j++) begin
      if (warms && mj[c][j].touch_sent) mj[c][j].touch_due = 0;
      mj[c][j].touch_sent = 0;
    end
    n_cold_done += int'(!warms);
    if (warms) begin
      m_warm_now[c]  = 1;
      m_warm_base[c] = t_base[s];
      m_warm_gen[c]  = pend_gen;
    end
    t_open[s] = 0;
    pend_done = 0;
  end
  for (int s = 0; s < NUM_SITES; s++) begin
    if (t_open[s] && cold[t_ctx[s]]) t_live[s] = 0;
  end
  for (int c = 0; c < NUM_CTX; c++) begin
    m_warm[c]      = m_warm_now[c];
    m_gen_prev[c]  = int'(ctx_cfg[c].gen);
    m_base_prev[c] = longint'(ctx_cfg[c].tmpl_base);
    m_hard_prev[c] = (poison_valid && poison_ctx[c]) || site_down[c/CPS];
  end

  // Done strobe presented this cycle
  if (touch_done_valid) begin
    pend_done = 1;
    pend_ctx  = int'(touch_done.ctx);
    pend_gen  = int'(touch_done.gen);
    pend_full = touch_done.full;
    done_log_ctx.push_back(pend_ctx);
    done_log_at.push_back(now);
    done_log_full.push_back(pend_full);
  end
endfunction

// Ready stamp of every job, after this cycle's claims
function automatic void stamp_step(input int now);
  for (int c = 0; c < NUM_CTX; c++) begin
    for (int j = 0; j < 2; j++) begin
      if (mj[c][j].valid && !mj[c][j].ready && mj[c][j].claimed > 0 && m_warm_now[c] &&
          !mj[c][j].touch_due && (j != mact[c] || !mj[c][j].aborting)) begin
        mj[c][j].ready = 1;
        mj[c][j].ready_cycle = now;
        m_ready_at[c] = now;
      end
    end
  end
endfunction

// Watchdogs count the warm cycles after the one that started the job
function automatic void watchdog_step(input int now);
  for (int c = 0; c < NUM_CTX; c++) begin
    automatic int a = mact[c];
    if (mj[c][a].valid && !mj[c][a].aborting && mj[c][a].wdog != 0 &&
        mj[c][a].wd_start < now && m_warm_now[c] && !closed_now[c]) begin
      mj[c][a].wd_left--;
      if (mj[c][a].wd_left == 0) model_abort(c, 2, now);
    end
  end
endfunction

// Touch reasons seen by the requests of the next two cycles
function automatic void need_step();
  for (int c = 0; c < NUM_CTX; c++) begin
    m_need_prev2[c] = m_need_prev1[c];
    m_need_prev1[c] = model_need(c);
  end
endfunction

// Done strobe for the next cycle, one site at a time
function automatic void touch_drive(input int now);
  int best;
  best = -1;
  for (int s = 0; s < NUM_SITES; s++) begin
    if (t_open[s] && t_taken[s] && !t_strobed[s] && t_done_at[s] <= now + 1 &&
        (best < 0 || t_done_at[s] < t_done_at[best]))
      best = s;
  end
  if (best >= 0) begin
    t_strobed[best] = 1;
    touch_done_valid <= 1'b1;
    touch_done.ctx   <= CTX_W'(t_ctx[best]);
    touch_done.gen   <= gen_t'(t_gen[best]);
    touch_done.full  <= t_full[best];
  end else begin
    touch_done_valid <= 1'b0;
  end
endfunction

// Directed cases answer a held touch of site s in the next cycle
task automatic answer_touch(input int s, input bit full);
  check(t_open[s] && t_taken[s] && !t_strobed[s], $sformatf("site %0d holds a touch to answer", s));
  t_full[s] = full;
  t_done_at[s] = cyc;
endtask

// Wait for the touch offer of context c
task automatic wait_touch(input int c, input int limit, output int at);
  int seen;
  seen = touch_log_ctx.size();
  at = -1;
  for (int i = 0; i < limit && at < 0; i++) begin
    @(negedge clk);
    for (int k = seen; k < touch_log_ctx.size(); k++) if (touch_log_ctx[k] == c) at = touch_log_at[k];
  end
  check(at >= 0, $sformatf("touch of context %0d offered", c));
endtask
