// =============================================================================
// tb_tc_touch.svh : touch walks, their completion and register shares
// =============================================================================

// ---------------------------------------------------------------------------
// Monitors
// ---------------------------------------------------------------------------
// Fill bursts are classed by the address range they fetch, so the shares
// are counted from the bus alone. A burst is open from its address to its
// last beat, which is never longer than its register is held.
typedef enum int {
  FILL_RUN      = 0,
  FILL_PREFETCH = 1,
  FILL_TOUCH    = 2
} fill_class_e;

line_addr_t      class_base     [       3] [$];
fill_class_e     burst_class    [TC_MSHRS];
bit              burst_open     [TC_MSHRS];
int unsigned     open_count     [       3];
int unsigned     touch_max_run;
int unsigned     shared_max_run;
int unsigned     touch_max_idle;
longint unsigned issue_at       [TC_MSHRS];
longint unsigned fill_time_sum;
int unsigned     fill_time_max;
int unsigned     fill_count;

function automatic fill_class_e class_of(input line_addr_t line);
  for (int k = 0; k < 3; k++) begin
    foreach (class_base[k][i]) begin
      if ((line >= class_base[k][i]) && (line < class_base[k][i] + TMPL_LINES)) begin
        return fill_class_e'(k);
      end
    end
  end
  return FILL_RUN;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    for (int m = 0; m < TC_MSHRS; m++) begin
      burst_open[m] = 1'b0;
    end
    open_count = '{0, 0, 0};
  end else begin
    if (rvalid && rready && rlast && burst_open[rid]) begin
      burst_open[rid] = 1'b0;
      open_count[burst_class[rid]]--;
    end
    if (arvalid && arready) begin
      fill_class_e kind;
      kind              = class_of(line_addr_t'(araddr >> 6));
      burst_class[arid] = kind;
      burst_open[arid]  = 1'b1;
      issue_at[arid]    = cycle;
      open_count[kind]++;
      if (run_valid) begin
        touch_max_run = max_of(touch_max_run, open_count[FILL_TOUCH]);
        shared_max_run = max_of(shared_max_run, open_count[FILL_TOUCH] + open_count[FILL_PREFETCH]);
        check(open_count[FILL_TOUCH] <= 1, "two touch fills open while a pulse runs");
        check(open_count[FILL_TOUCH] + open_count[FILL_PREFETCH] <= 2,
              "touch and prefetch fills beyond two while a pulse runs");
      end else begin
        touch_max_idle = max_of(touch_max_idle, open_count[FILL_TOUCH]);
      end
    end
    if (dut.u_lookup.install) begin
      int unsigned took;
      took = int'(cycle - issue_at[dut.u_lookup.s2_r.mshr]);
      fill_time_sum += took;
      fill_time_max = max_of(fill_time_max, took);
      fill_count++;
    end
  end
end

function automatic int unsigned max_of(input int unsigned a, input int unsigned b);
  return (a > b) ? a : b;
endfunction

// Touch lookups in order, by site, and installs and fills of one
// context's old base after a swap of that context
int unsigned     touch_switches;
int              touch_last_site;
ctx_id_t         watch_ctx;
line_addr_t      watch_base;
bit              watch_on;
longint unsigned watch_swap_at;
int unsigned     late_installs;
int unsigned     late_fills;
int unsigned     maint_stall_max;
int unsigned     maint_stall;

always @(posedge clk) begin
  if (rst_n) begin
    if ((dut.u_lookup.s2_r.kind == OP_TOUCH) && !dut.u_lookup.abort2) begin
      int site;
      site = int'(ctx_site(dut.u_lookup.s2_r.ctx));
      if ((touch_last_site >= 0) && (site != touch_last_site)) begin
        touch_switches++;
      end
      touch_last_site = site;
    end
    if (watch_on && swap_valid && (swap_ctx == watch_ctx)) begin
      watch_swap_at = cycle;
    end
    if (watch_on && (cycle > watch_swap_at)) begin
      line_addr_t line;
      line = line_addr_t'(dut.u_lookup.s2_r.line);
      if (dut.u_lookup.install && (dut.u_lookup.s2_r.ctx == watch_ctx) &&
            (line >= watch_base) && (line < watch_base + TMPL_LINES)) begin
        late_installs++;
      end
      if ((dut.u_lookup.s2_r.ctx == watch_ctx) && (line >= watch_base) &&
            (line < watch_base + TMPL_LINES) && (dut.u_lookup.o_alloc || ((
            dut.u_lookup.s2_r.kind == OP_TOUCH) && !dut.u_lookup.abort2))) begin
        late_fills++;
      end
    end
    maint_stall = (maint_valid && !maint_ready) ? maint_stall + 1 : 0;
    maint_stall_max = max_of(maint_stall_max, maint_stall);
  end
end

function automatic int held_lines(input int ctx, input line_addr_t base);
  int count;
  count = 0;
  for (int k = 0; k < TMPL_LINES; k++) begin
    count += int'(holds(ctx, base + line_addr_t'(k)));
  end
  return count;
endfunction

task automatic send_touch_gen(input int ctx, input line_addr_t base, input gen_t gen);
  @(negedge clk);
  wait_touch_free(int'(ctx_site(ctx_id_t'(ctx))));
  maint_valid <= @(posedge clk) 1'b1;
  maint <= @(posedge clk) '{
      op: TCM_TOUCH,
      ctx: ctx_id_t'(ctx),
      site: ctx_site(ctx_id_t'(ctx)),
      base: base,
      gen: gen
  };
  @(negedge clk);
  while (!maint_ready) begin
    @(negedge clk);
  end
  maint_valid <= @(posedge clk) 1'b0;
endtask

task automatic touch(input int ctx, input line_addr_t base);
  send_maint(TCM_TOUCH, ctx, int'(ctx_site(ctx_id_t'(ctx))), base);
endtask

// ---------------------------------------------------------------------------
// Completion
// ---------------------------------------------------------------------------
// A touch of a resident template hits every line, fetches nothing and ends
// full with its generation. A touch of an absent one installs every line
// once, and every line is held when it reports.
task automatic case_touch_complete();
  line_addr_t base;
  line_addr_t cold;
  done_t      done;
  int         first_fills;
  $display("tb_tc: touch completion with all hits and with misses");
  reset_dut(1'b0);
  issue_pct      = 100;
  base           = line_addr_t'(34'h4_0000);
  cold           = line_addr_t'(34'h4_1000);
  ctx_cfg[5].gen = 8'd17;
  ctx_cfg[9].gen = 8'd3;
  for (int k = 0; k < TMPL_LINES; k++) begin
    read_line(5, k % TC_STREAMS, base + line_addr_t'(k), k[0], 1'b0);
  end
  wait_quiet("template of context 5");
  first_fills = 0;
  for (int k = 0; k < TMPL_LINES; k++) begin
    first_fills += int'(fills_of(base + line_addr_t'(k)));
  end
  check(first_fills == TMPL_LINES, "template not fetched once by the reads");
  clear_events();
  touch(5, base);
  wait_done(5, 2000, done);
  check(done.full && (done.gen == 8'd17), "touch of a resident template not full");
  for (int k = 0; k < TMPL_LINES; k++) begin
    check(fills_of(base + line_addr_t'(k)) == 1, "touch of a resident line fetched it");
  end
  check(misses_in_events() == 0, "touch of a resident template missed");
  check(hits_in_events() == TMPL_LINES, "touch did not access every line once");

  touch(9, cold);
  wait_done(9, 20000, done);
  check(done.full && (done.gen == 8'd3), "touch of an absent template not full");
  check(held_lines(9, cold) == TMPL_LINES, "line missing when the touch reported full");
  for (int k = 0; k < TMPL_LINES; k++) begin
    check(fills_of(cold + line_addr_t'(k)) == 1, "touch fetched a line other than once");
  end
  wait_quiet("touches");
endtask

function automatic int hits_in_events();
  int count;
  count = 0;
  for (int s = 0; s < TC_SETS; s++) begin
    foreach (events[s][e]) begin
      count += int'(events[s][e][15:12] == EV_HIT);
    end
  end
  return count;
endfunction

// A touch line that meets a read's miss of the same context merges into
// it, so the line is fetched once, and the touch reports only after it.
task automatic case_touch_merge();
  line_addr_t base;
  line_addr_t line;
  done_t      done;
  $display("tb_tc: touch merged into a read's miss");
  reset_dut(1'b0);
  issue_pct               = 100;
  base                    = line_addr_t'(34'h4_2000);
  line                    = base + 5;
  hold_line[u64_t'(line)] = 1'b1;
  read_line(6, 1, line, 1'b0, 1'b0);
  wait_cycles(30);
  check(mshr_of(6, line) >= 0, "read miss not in a register");
  touch(6, base);
  wait_cycles(400);
  check(done_q.size() == 0, "touch ended while one of its lines was still on the bus");
  check(fills_of(line) == 1, "touch fetched a line that a read had in flight");
  release_line(line);
  wait_done(6, 20000, done);
  check(done.full, "merged touch not full");
  check(fills_of(line) == 1, "merged line fetched twice");
  check(held_lines(6, base) == TMPL_LINES, "merged touch left a line out");
  wait_quiet("merged touch");
endtask

// A touch line answered with an error poisons the context and counts as
// answered, so the touch still ends full.
task automatic case_touch_error();
  line_addr_t base;
  line_addr_t bad;
  done_t      done;
  $display("tb_tc: touch with an errored fill");
  reset_dut(1'b0);
  issue_pct               = 100;
  base                    = line_addr_t'(34'h4_3000);
  bad                     = base + 7;
  error_line[u64_t'(bad)] = RESP_SLVERR;
  poison_allowed          = ctx_mask_t'(1) << 10;
  poison_count            = 0;
  touch(10, base);
  wait_done(10, 20000, done);
  check(done.full, "touch with an errored line not full");
  check(poison_count == 1 && poison_last == (ctx_mask_t'(1) << 10),
        "errored touch fill did not poison its context alone");
  check(!holds(10, bad), "errored touch fill installed");
  check(held_lines(10, base) == TMPL_LINES - 1, "touch left out a line without an error");
  wait_quiet("errored touch");
  error_line.delete();
endtask

// ---------------------------------------------------------------------------
// Early ends
// ---------------------------------------------------------------------------
// A swap in mid-touch ends it at once with full clear. After the swap no
// line of the old base is looked up, requested or installed, and no line
// is fetched twice. The touch of the new base, sent as the context table would, waits
// for the purge and then fills the new template.
task automatic case_touch_swap_cancel();
  line_addr_t old_base;
  line_addr_t new_base;
  done_t      done;
  gen_t       old_gen;
  $display("tb_tc: touch cancelled by a swap");
  reset_dut(1'b0);
  issue_pct             = 100;
  latency_min           = 40;
  latency_max           = 80;
  old_base              = line_addr_t'(34'h4_4000);
  new_base              = line_addr_t'(34'h4_5040);
  ctx_cfg[13].tmpl_base = old_base;
  old_gen               = ctx_cfg[13].gen;
  watch_ctx             = 13;
  watch_base            = old_base;
  watch_swap_at         = '1;
  late_installs         = 0;
  late_fills            = 0;
  watch_on              = 1'b1;
  touch(13, old_base);
  while (held_lines(
      13, old_base
  ) < 8) begin
    @(negedge clk);
  end
  check(held_lines(13, old_base) < TMPL_LINES, "touch finished first_fills the swap");
  send_swap(13, old_base, new_base);
  wait_done(13, 8, done);
  check(!done.full && (done.gen == old_gen), "touch cut by a swap not reported cancelled");
  touch(13, new_base);
  wait_until_pending_clear(13, "purge after a cancelled touch");
  wait_done(13, 20000, done);
  check(done.full && (done.gen == old_gen + 1'b1), "touch of the new base not full");
  wait_quiet("touch of the new base");
  watch_on = 1'b0;
  check(late_installs == 0, $sformatf(
        "%0d lines of the old base installed after the swap", late_installs));
  check(late_fills == 0, $sformatf(
        "%0d lines of the old base looked up or requested after the swap", late_fills));
  for (int k = 0; k < TMPL_LINES; k++) begin
    check(fills_of(old_base + line_addr_t'(k)) <= 1, "line of the cancelled touch fetched twice");
  end
  check(held_lines(13, old_base) == 0, "line of the old base left after the purge");
  check(held_lines(13, new_base) == TMPL_LINES, "touch of the new base left a line out");
  latency_min = 2;
  latency_max = 40;
endtask

// A site invalidate in mid-touch ends the touch with full clear and
// leaves no line of the site.
task automatic case_touch_site_reset();
  line_addr_t base;
  line_addr_t other;
  done_t      done;
  $display("tb_tc: site invalidate in mid-touch");
  reset_dut(1'b0);
  issue_pct   = 100;
  latency_min = 40;
  latency_max = 80;
  base        = line_addr_t'(34'h4_6000);
  other       = line_addr_t'(34'h4_7000);
  touch(1, base);
  touch(4, other);
  while (held_lines(
      1, base
  ) < 6) begin
    @(negedge clk);
  end
  send_maint(TCM_INVAL_SITE, 1, 0, '0);
  wait_done(1, 8, done);
  check(!done.full, "touch cut by a site invalidate reported full");
  wait_done(4, 20000, done);
  check(done.full, "touch of another site cut by the invalidate");
  wait_quiet("site invalidate in mid-touch");
  check(site_clean[0], "site 0 holds lines after its invalidate");
  check(held_lines(1, base) == 0, "line of the invalidated touch installed");
  check(held_lines(4, other) == TMPL_LINES, "touch of site 1 left a line out");
  latency_min = 2;
  latency_max = 40;
endtask

// A touch sent with an old generation ends at once and fetches nothing.
// A touch sent after its context's swap waits for the purge first_fills it
// fetches anything.
task automatic case_touch_stale();
  line_addr_t old_base;
  line_addr_t new_base;
  line_addr_t stale;
  done_t      done;
  $display("tb_tc: stale touch and touch behind a pending purge");
  reset_dut(1'b0);
  issue_pct      = 100;
  stale          = line_addr_t'(34'h4_8000);
  ctx_cfg[7].gen = 8'd9;
  send_touch_gen(7, stale, 8'd8);
  wait_done(7, 8, done);
  check(!done.full && done.gen == 8'd8, "stale touch not ended at once");
  for (int k = 0; k < TMPL_LINES; k++) begin
    check(fills_of(stale + line_addr_t'(k)) == 0, "stale touch fetched a line");
  end

  old_base = line_addr_t'(34'h4_9000);
  new_base = line_addr_t'(34'h4_A040);
  ctx_cfg[11].tmpl_base = old_base;
  slot_base[0] = old_base;
  slot_valid[0] = 1'b1;
  send_swap(11, old_base, new_base);
  touch(11, new_base);
  wait_cycles(200);
  check(dut.u_maint.walk_state_r[2] == 2'd1, "touch not held behind the pending purge");
  for (int k = 0; k < TMPL_LINES; k++) begin
    check(fills_of(new_base + line_addr_t'(k)) == 0, "touch fetched while its purge pends");
  end
  slot_valid[0] = 1'b0;
  wait_done(11, 20000, done);
  check(done.full, "held touch not full");
  check(held_lines(11, new_base) == TMPL_LINES, "held touch left a line out");
  wait_quiet("held touch");
endtask

// ---------------------------------------------------------------------------
// Register shares
// ---------------------------------------------------------------------------
// While a pulse runs and misses, the touches of two sites go line by line
// and a prefetch misses too. Touch fills never exceed one and touch and
// prefetch fills two. With the correlator empty, touches of two sites
// take all four registers.
task automatic case_touch_shares();
  line_addr_t  base0;
  line_addr_t  base5;
  line_addr_t  base8;
  line_addr_t  base12;
  line_addr_t  pre;
  done_t       done;
  int unsigned answered;
  $display("tb_tc: touches of two sites beside a running pulse that misses");
  reset_dut(1'b0);
  issue_pct   = 100;
  latency_min = 30;
  latency_max = 60;
  base0       = line_addr_t'(34'h5_0000);
  base5       = line_addr_t'(34'h5_1000);
  base8       = line_addr_t'(34'h5_2000);
  base12      = line_addr_t'(34'h5_3000);
  pre         = line_addr_t'(34'h5_4000);
  for (int k = 0; k < 3; k++) begin
    class_base[k].delete();
  end
  class_base[FILL_TOUCH].push_back(base0);
  class_base[FILL_TOUCH].push_back(base5);
  class_base[FILL_TOUCH].push_back(base8);
  class_base[FILL_TOUCH].push_back(base12);
  class_base[FILL_PREFETCH].push_back(pre);
  touch_max_run   = 0;
  shared_max_run  = 0;
  touch_max_idle  = 0;
  touch_switches  = 0;
  touch_last_site = -1;
  run_slot        = 2'd0;
  run_valid       = 1'b1;

  for (int k = 0; k < 24; k++) begin
    read_line(2, 0, spread_line(12'hC00 + k, k), 1'b0, 1'b0);
    if (k < 12) begin
      read_line(3, 1, pre + line_addr_t'(k), 1'b1, 1'b0);
    end
  end
  touch(0, base0);
  touch(5, base5);
  wait_done(0, 40000, done);
  check(done.full, "touch of site 0 beside a running pulse not full");
  wait_done(5, 40000, done);
  check(done.full, "touch of site 1 beside a running pulse not full");
  wait_quiet("touches beside a running pulse");
  answered = responses[0];
  check(answered == 24, "running pulse not answered in full");
  $display("tb_tc: running pulse: touch fills open at most %0d, with prefetches %0d",
           touch_max_run, shared_max_run);
  check(touch_max_run == 1, "touches never held their one register while the pulse ran");
  check(touch_switches >= 16, $sformatf(
        "touch lines of two sites not interleaved, %0d switches", touch_switches));

  run_valid = 1'b0;
  touch(8, base8);
  touch(12, base12);
  wait_done(8, 20000, done);
  check(done.full, "touch of site 2 not full");
  wait_done(12, 20000, done);
  check(done.full, "touch of site 3 not full");
  wait_quiet("touches with the correlator empty");
  $display("tb_tc: correlator empty: touch fills open at most %0d", touch_max_idle);
  check(touch_max_idle == TC_MSHRS,
        "touches did not take every register with the correlator empty");
  for (int k = 0; k < 3; k++) begin
    class_base[k].delete();
  end
  latency_min = 2;
  latency_max = 40;
endtask

task automatic run_touch_cases();
  maint_stall_max = 0;
  case_touch_complete();
  case_touch_merge();
  case_touch_error();
  case_touch_swap_cancel();
  case_touch_site_reset();
  case_touch_stale();
  case_touch_shares();
  check(maint_stall_max <= 2, $sformatf("maintenance channel held %0d cycles", maint_stall_max));
  if (fill_count != 0) begin
    $display("tb_tc: fill issue to install %0d cycles on average, %0d at most, over %0d fills",
             fill_time_sum / fill_count, fill_time_max, fill_count);
  end
endtask
