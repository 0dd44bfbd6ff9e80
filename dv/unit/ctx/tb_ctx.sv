// =============================================================================
// tb_ctx.sv : job table unit testbench
// =============================================================================

module tb_ctx;
  import saw_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int CPS = CTX_PER_SITE;
  localparam int FLUSH = DRAIN_MAX + 8;
  localparam int DEPTH = CLAIM_DEPTH;
  localparam int NEVER = 32'h7FFF_FFFF;
  localparam int MAX_EXH = (QUANTUM - 32) / PULSE_WORK_EXH;
  localparam int MAX_CF = (QUANTUM - 32) / PULSE_WORK_CF;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                      clk = 1'b0;
  logic                      rst_n;
  ctx_cfg_t                  ctx_cfg          [  NUM_CTX];
  logic      [         31:0] cycle_in;
  logic                      global_enable;
  logic      [NUM_SITES-1:0] site_enable_last;
  logic      [NUM_SITES-1:0] site_enable;
  logic      [NUM_SITES-1:0] reset_hold;
  logic      [NUM_SITES-1:0] site_rst;
  logic      [NUM_SITES-1:0] site_down;
  logic      [NUM_SITES-1:0] site_keep;
  logic      [  NUM_CTX-1:0] job_active;
  logic      [  NUM_CTX-1:0] job_pending;
  logic      [         15:0] overrun_count    [  NUM_CTX];
  logic      [NUM_SITES-1:0] err_timeout;
  logic      [NUM_SITES-1:0] err_poison;
  logic      [NUM_SITES-1:0] err_bad_desc;
  logic      [NUM_SITES-1:0] claim_overrun;
  logic      [NUM_SITES-1:0] site_quiet;
  logic      [NUM_SITES-1:0] desc_valid;
  logic      [NUM_SITES-1:0] desc_ready;
  logic      [        255:0] desc             [NUM_SITES];
  logic                      cpl_valid;
  logic                      cpl_ready;
  cpl_t                      cpl;
  logic      [          1:0] cpl_reserve      [NUM_SITES];
  logic      [         15:0] cpl_credit       [NUM_SITES];
  logic                      site_err_valid;
  logic      [   SITE_W-1:0] site_err_site;
  logic                      commit_valid;
  commit_t                   commit;
  logic                      claim_valid;
  claim_t                    claim;
  logic                      release_valid;
  seg_id_t                   release_seg;
  logic      [NUM_SITES-1:0] site_flush;
  logic      [NUM_SITES-1:0] site_flushed;
  logic                      abandon_valid;
  logic      [    CTX_W-1:0] abandon_ctx;
  logic                      abandon_final;
  logic                      withdrawn_valid;
  logic      [    CTX_W-1:0] withdrawn_ctx;
  logic                      res_valid;
  result_t                   res;
  logic                      res_count;
  logic                      maint_valid;
  logic                      maint_ready;
  tc_maint_t                 maint;
  logic                      poison_valid;
  logic      [  NUM_CTX-1:0] poison_ctx;
  logic      [NUM_SITES-1:0] site_clean;
  logic                      touch_done_valid;
  tc_touch_done_t            touch_done;
  logic      [NUM_SITES-1:0] site_inval_req;
  logic      [NUM_SITES-1:0] site_inval_grant;
  logic      [NUM_SITES-1:0] site_inval_done;
  logic      [  NUM_CTX-1:0] sched_ready;
  logic      [  NUM_CTX-1:0] sched_rt;
  logic      [  NUM_CTX-1:0] sched_last;
  pulse_t                    sched_pulse      [  NUM_CTX];
  logic      [  NUM_CTX-1:0] sched_job_end;
  logic                      pick_valid;
  logic      [    CTX_W-1:0] pick_ctx;
  logic                      offer_valid;
  logic      [    CTX_W-1:0] offer_ctx;
  logic                      demote_valid;
  logic      [    CTX_W-1:0] demote_ctx;
  logic                      rewind_valid;
  logic      [    CTX_W-1:0] rewind_ctx;

  always #CLK_HALF clk = ~clk;

  saw_ctx dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_ctx_cfg         (ctx_cfg),
      .i_cycle           (cycle_in),
      .i_global_enable   (global_enable),
      .i_site_enable     (site_enable),
      .i_site_rst        (site_rst),
      .i_site_down       (site_down),
      .i_site_keep       (site_keep),
      .o_job_active      (job_active),
      .o_job_pending     (job_pending),
      .o_overrun_count   (overrun_count),
      .o_err_timeout     (err_timeout),
      .o_err_poison      (err_poison),
      .o_err_bad_desc    (err_bad_desc),
      .o_claim_overrun   (claim_overrun),
      .o_site_quiet      (site_quiet),
      .i_desc_valid      (desc_valid),
      .o_desc_ready      (desc_ready),
      .i_desc            (desc),
      .o_cpl_valid       (cpl_valid),
      .i_cpl_ready       (cpl_ready),
      .o_cpl             (cpl),
      .o_cpl_reserve     (cpl_reserve),
      .i_cpl_credit      (cpl_credit),
      .i_commit_valid    (commit_valid),
      .i_commit          (commit),
      .o_claim_valid     (claim_valid),
      .o_claim           (claim),
      .o_release_valid   (release_valid),
      .o_release_seg     (release_seg),
      .o_abandon_valid   (abandon_valid),
      .o_abandon_ctx     (abandon_ctx),
      .o_abandon_final   (abandon_final),
      .i_withdrawn_valid (withdrawn_valid),
      .i_withdrawn_ctx   (withdrawn_ctx),
      .i_res_valid       (res_valid),
      .i_res             (res),
      .o_res_count       (res_count),
      .o_maint_valid     (maint_valid),
      .i_maint_ready     (maint_ready),
      .o_maint           (maint),
      .i_poison_valid    (poison_valid),
      .i_poison_ctx      (poison_ctx),
      .i_touch_done_valid(touch_done_valid),
      .i_touch_done      (touch_done),
      .i_site_inval_req  (site_inval_req),
      .o_site_inval_grant(site_inval_grant),
      .o_site_inval_done (site_inval_done),
      .o_sched_ready     (sched_ready),
      .o_sched_rt        (sched_rt),
      .o_sched_last      (sched_last),
      .o_sched_pulse     (sched_pulse),
      .o_sched_job_end   (sched_job_end),
      .i_pick_valid      (pick_valid),
      .i_pick_ctx        (pick_ctx),
      .i_offer_valid     (offer_valid),
      .i_offer_ctx       (offer_ctx),
      .i_demote_valid    (demote_valid),
      .i_demote_ctx      (demote_ctx),
      .i_rewind_valid    (rewind_valid),
      .i_rewind_ctx      (rewind_ctx)
  );

  // The site sequencer runs as in the block. The test holds a reset request
  // as a level and restarts a halted site by raising its enable again.
  logic [NUM_SITES-1:0] reset_hold_d;
  logic [NUM_SITES-1:0] site_enable_d;
  logic [NUM_SITES-1:0] reset_strobe = '0;
  logic [NUM_SITES-1:0] restart_strobe = '0;
  logic [  CAUSE_W-1:0] fault_err_set   [NUM_SITES];
  logic [NUM_SITES-1:0] fault_halted;
  logic [NUM_SITES-1:0] fault_halt;
  logic [NUM_SITES-1:0] fault_restore;
  logic [NUM_SITES-1:0] fault_stat_clear;

  // The strobes are registered at the rising edge after the tests change a
  // level, so the sequencer sees each one at exactly one rising edge.
  always @(posedge clk) begin
    reset_strobe   <= rst_n ? reset_hold & ~reset_hold_d : '0;
    restart_strobe <= rst_n ? site_enable & ~site_enable_d : '0;
    reset_hold_d   <= rst_n ? reset_hold : '0;
    site_enable_d  <= rst_n ? site_enable : '1;
  end

  saw_fault u_fault (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_reset_req     (reset_strobe),
      .i_restart_req   (restart_strobe),
      .i_err_timeout   (err_timeout),
      .i_err_poison    (err_poison),
      .i_err_bad_desc  (err_bad_desc),
      .i_ring_err_valid(site_err_valid),
      .i_ring_err_site (site_err_site),
      .i_ring_err_code (2'b01),
      .i_seg_refused   ('0),
      .i_claim_overrun (claim_overrun),
      .i_ctx_quiet     (site_quiet),
      .i_seg_flushed   (site_flushed),
      .i_tc_clean      (site_clean),
      .i_q_quiet       ('1),
      .o_site_abort    (site_rst),
      .o_site_down     (site_down),
      .o_site_keep     (site_keep),
      .o_seg_flush     (site_flush),
      .o_tc_inval_req  (site_inval_req),
      .i_tc_inval_grant(site_inval_grant),
      .i_tc_inval_done (site_inval_done),
      .o_stat_clear    (fault_stat_clear),
      .o_halted        (fault_halted),
      .o_halt          (fault_halt),
      .o_restore       (fault_restore),
      .o_err_set       (fault_err_set)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int passed = 0;
  int cyc = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      $display("tb_ctx: FAIL at cycle %0d: %s", cyc, what);
      $display("tb_ctx: %0d passed, 1 failed", passed);
      $fatal(1, "tb_ctx: check failed");
    end
  endfunction

  assign cycle_in = 32'(cyc);

  // ---------------------------------------------------------------------------
  // Reference model of the job table
  // ---------------------------------------------------------------------------
  typedef struct {
    bit valid;
    int tag;
    int pulses;
    int wdog;
    bit prec;
    bit rt;
    bit rt_live;
    bit rt_over;
    bit skipped;
    bit aborting;
    int claimed;
    int done;
    int passed;
    int failed;
    int invalid;
    int overruns;
    int ready_cycle;
    bit ready;
    bit cf;
    int span;
    int main_min;
    int side_max;
    bit touch_due;
    bit touch_sent;
    int accepted;
    int wd_left;
    int wd_start;
  } mjob_t;

  mjob_t          mj              [  NUM_CTX] [2];
  int             mact            [  NUM_CTX];
  int             fseg            [  NUM_CTX] [$];
  int             fslot           [  NUM_CTX] [$];
  int             mdisp           [  NUM_CTX];
  int             moverrun        [  NUM_CTX];
  bit             mdown           [NUM_SITES];
  bit             mflushed        [NUM_SITES];
  int             mdown_at        [NUM_SITES];
  logic   [255:0] exp_rec         [  NUM_CTX] [$];
  logic   [255:0] exp_bad         [NUM_SITES] [$];
  int             exp_claim_seg   [        $];
  int             exp_claim_cnt   [        $];
  int             res_release_q   [        $];
  int             n_timeout       [NUM_SITES];
  int             n_poison        [NUM_SITES];
  int             n_bad           [NUM_SITES];
  int             n_records;
  int             n_results;
  bit             take_now;
  bit             take_prev;
  int             n_taken = 0;
  int             n_dropped = 0;
  int             exp_present     [  NUM_CTX] [$];
  bit             check_latency;
  int             n_latency;
  int             n_abandon;
  int             n_final         [  NUM_CTX];
  int             n_not_final     [  NUM_CTX];
  bit             closed_now      [  NUM_CTX];
  int             timeout_handoff;
  int             maint_op        [        $];
  int             maint_ctx       [        $];
  int             maint_site      [        $];
  longint         maint_base      [        $];
  bit             maint_optional  [        $];
  int             abort_at        [  NUM_CTX];
  int             job_ready_seen  [  NUM_CTX];
  int             commit_at       [NUM_SITES];
  int             accept_at       [NUM_SITES];
  int             timeout_at      [NUM_SITES];
  int             inval_at        [  NUM_CTX];

  function automatic logic [255:0] job_rec(input int lctx, input int status, input mjob_t j);
    logic [255:0] r;
    r = '0;
    r[7:0] = 8'h02;
    r[12:8] = 5'(lctx);
    r[23:16] = 8'(status);
    r[24] = j.rt_over;
    r[25] = j.skipped;
    r[26] = j.rt;
    r[63:32] = 32'(j.tag);
    r[79:64] = 16'(j.done);
    r[95:80] = 16'(j.passed);
    r[111:96] = 16'(j.failed);
    r[127:112] = 16'(j.invalid);
    r[159:128] = 32'(j.ready_cycle);
    r[207:192] = 16'(j.overruns);
    return r;
  endfunction

  function automatic logic [255:0] pulse_rec(input int lctx, input mjob_t j, input result_t x);
    logic [255:0] r;
    r = '0;
    r[7:0] = 8'h01;
    r[12:8] = 5'(lctx);
    r[23:16] = x.gen;
    r[24] = x.valid;
    r[25] = x.edge_hit;
    r[26] = x.pass;
    r[27] = x.mode;
    r[63:32] = 32'(j.tag);
    r[95:64] = x.timestamp[31:0];
    r[127:96] = x.timestamp[63:32];
    r[143:128] = x.rho;
    r[159:144] = x.rho_side;
    r[190:160] = x.rho2;
    r[199:192] = {x.lag[LAG_W-1], x.lag};
    r[203:200] = 4'(x.phase);
    r[223:208] = 16'(j.done);
    r[254:224] = x.seq[30:0];
    return r;
  endfunction

  function automatic void model_promote(input int c, input int now);
    mj[c][mact[c]].valid = 0;
    if (mj[c][1-mact[c]].valid) begin
      mact[c] = 1 - mact[c];
      mj[c][mact[c]].wd_left  = mj[c][mact[c]].wdog * 1024;
      mj[c][mact[c]].wd_start = now;
    end
  endfunction

  // Descriptor accepted in cycle now
  function automatic void model_accept(input int s, input logic [255:0] d, input int now);
    int lctx;
    int pulses;
    bit bad;
    mjob_t j;
    int c;
    int slot;
    lctx = int'(d[4:0]);
    pulses = int'(d[47:32]);
    bad = lctx >= CPS || pulses == 0 || d[7:5] != 0 || d[31:10] != 0 || d[63:48] != 0 ||
          d[95:80] != 0 || d[255:128] != 0;
    j = '{default: 0};
    j.valid = 1;
    j.tag = int'(d[127:96]);
    j.pulses = pulses;
    j.wdog = int'(d[79:64]);
    j.prec = d[9];
    j.ready_cycle = now;
    if (bad) begin
      exp_bad[s].push_back(job_rec(lctx, 1, j));
      n_bad[s]++;
      return;
    end
    c = s * CPS + lctx;
    j.cf = ctx_cfg[c].mode == MODE_COARSE_FINE;
    j.span = int'(ctx_cfg[c].span);
    j.main_min = int'(ctx_cfg[c].main_min);
    j.side_max = int'(ctx_cfg[c].side_max);
    j.rt = d[8] && (pulses <= (j.cf ? MAX_CF : MAX_EXH));
    j.rt_live = j.rt;
    j.rt_over = d[8] && !j.rt;
    j.touch_due = j.rt;
    j.accepted = now;
    j.wd_left = j.wdog * 1024;
    j.wd_start = now;
    if (!mj[c][mact[c]].valid) begin
      slot = mact[c];
    end else begin
      check(!mj[c][1-mact[c]].valid, "descriptor accepted into a full context");
      slot = 1 - mact[c];
    end
    mj[c][slot] = j;
  endfunction

  // Window committed on site s in cycle now, returns the expected claim count
  function automatic int model_commit(input int s, input int seg, input int now);
    int count;
    count = 0;
    if (mdown[s]) return 0;
    for (int c = s * CPS; c < (s + 1) * CPS; c++) begin
      int a;
      int slot;
      a = mact[c];
      slot = -1;
      if (mj[c][a].valid && !mj[c][a].aborting && mj[c][a].claimed < mj[c][a].pulses) slot = a;
      else if (mj[c][1-a].valid && mj[c][1-a].claimed < mj[c][1-a].pulses) slot = 1 - a;
      if (slot >= 0) begin
        if (fseg[c].size() < DEPTH) begin
          fseg[c].push_back(seg);
          fslot[c].push_back(slot);
          mj[c][slot].claimed++;
          count++;
        end else begin
          mj[c][slot].overruns++;
          mj[c][slot].skipped = 1;
          moverrun[c]++;
        end
      end
    end
    return count;
  endfunction

  // Result taken in cycle now
  function automatic void model_result(input result_t x, input int now);
    int c;
    int a;
    c = int'(x.ctx);
    a = mact[c];
    take_now = 0;
    if (mdown[c/CPS]) return;
    check(fseg[c].size() > 0 && mdisp[c] > 0, "result with no dispatched claim");
    check(int'(x.seg) == fseg[c][0], "result segment is the oldest claim");
    res_release_q.push_back(fseg[c][0]);
    void'(fseg[c].pop_front());
    void'(fslot[c].pop_front());
    mdisp[c]--;
    if (mj[c][a].aborting) begin
      model_try_close(c, now);
      return;
    end
    if (mj[c][a].prec) begin
      exp_rec[c].push_back(pulse_rec(c % CPS, mj[c][a], x));
      exp_present[c].push_back(check_latency ? now + 1 : -1);
    end
    take_now = 1;
    mj[c][a].done++;
    if (!x.valid) mj[c][a].invalid++;
    else if (x.pass) mj[c][a].passed++;
    else mj[c][a].failed++;
    if (mj[c][a].done == mj[c][a].pulses) begin
      exp_rec[c].push_back(job_rec(c % CPS, 0, mj[c][a]));
      exp_present[c].push_back(check_latency ? now + (mj[c][a].prec ? 2 : 1) : -1);
      model_promote(c, now);
      closed_now[c] = 1;
    end
  endfunction

  // Abort of the active job, its record carries the counts so far
  function automatic void model_abort(input int c, input int status, input int now);
    int a;
    a = mact[c];
    if (!mj[c][a].valid || mj[c][a].aborting) return;
    mj[c][a].aborting = 1;
    abort_at[c] = now;
    exp_rec[c].push_back(job_rec(c % CPS, status, mj[c][a]));
    exp_present[c].push_back(-1);
    if (status == 2) begin
      n_timeout[c/CPS]++;
    end else begin
      maint_op.push_back(int'(TCM_INVAL_CTX));
      maint_ctx.push_back(c);
      maint_site.push_back(c / CPS);
      maint_base.push_back(0);
      maint_optional.push_back(0);
      n_poison[c/CPS]++;
    end
    model_try_close(c, now);
  endfunction

  // An aborted job closes once none of its claims is left
  function automatic void model_try_close(input int c, input int now);
    int a;
    a = mact[c];
    if (mj[c][a].valid && mj[c][a].aborting && (fslot[c].size() == 0 || fslot[c][0] != a)) begin
      model_promote(c, now);
    end
  endfunction

  // Requests of the site not yet issued are dropped, one already offered may
  // still go out. The site invalidate follows the drain.
  function automatic void model_site_down(input int s, input int now);
    mdown[s] = 1;
    mdown_at[s] = now;
    foreach (maint_op[i]) if (maint_site[i] == s) maint_optional[i] = 1;
    maint_op.push_back(int'(TCM_INVAL_SITE));
    maint_ctx.push_back(s * CPS);
    maint_site.push_back(s);
    maint_base.push_back(0);
    maint_optional.push_back(0);
    for (int c = s * CPS; c < (s + 1) * CPS; c++) begin
      mj[c][0].valid = 0;
      mj[c][1].valid = 0;
      fseg[c].delete();
      fslot[c].delete();
      mdisp[c] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Window buffer model
  // ---------------------------------------------------------------------------
  int seg_ref[NUM_SEG];
  int seg_site[NUM_SEG];
  bit seg_busy[NUM_SEG];
  int seg_next;
  int commit_q_seg[$];
  int commit_q_site[$];

  function automatic int alloc_seg();
    for (int k = 0; k < NUM_SEG; k++) begin
      int s;
      s = (seg_next + k) % NUM_SEG;
      if (!seg_busy[s]) begin
        seg_busy[s] = 1;
        seg_next = s + 1;
        return s;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Correlator and normalizer model
  // ---------------------------------------------------------------------------
  typedef struct {
    int     c;
    int     ticket;
    int     seg;
    bit     cf;
    int     mac_done;
    int     res_time;
    pulse_t p;
  } flight_t;

  flight_t               flight                [        $];
  bit                    hang                  [  NUM_CTX];
  int                    last_res_time;
  int                    last_ctx_res          [  NUM_CTX];
  int                    last_ctx_mac          [  NUM_CTX];
  int                    work_min = 8;
  int                    work_max = 60;

  // ---------------------------------------------------------------------------
  // Ring and scheduler stand-ins
  // ---------------------------------------------------------------------------
  logic    [      255:0] desc_q                [NUM_SITES] [$];
  logic    [NUM_SITES-1:0] desc_taken;
  logic    [NUM_SITES-1:0] desc_popped;
  int                    ring_cap              [NUM_SITES];
  int                    ring_alloc            [NUM_SITES];
  int                    ring_unused           [NUM_SITES];
  int                    ring_free_at          [NUM_SITES] [$];
  int                    cpl_ready_pct = 100;
  int                    maint_ready_pct = 100;
  int                    first_present;
  bit                    prev_cpl_valid;
  bit                    prev_cpl_ready;
  bit                    offer_valid_r;
  pulse_t                offer_r;
  logic    [NUM_CTX-1:0] allow;
  int                    rr_last;
  bit                    pick_enable;
  int                    rewind_pct;

  always_comb begin
    pick_valid = 1'b0;
    pick_ctx   = '0;
    // saw_sched masks the global enable itself, as the job table's offers
    // see it one cycle late
    if (rst_n && pick_enable && global_enable && !offer_valid_r) begin
      for (int k = 1; k <= NUM_CTX; k++) begin
        int c;
        c = (rr_last + k) % NUM_CTX;
        if (!pick_valid && sched_ready[c] && allow[c]) begin
          pick_valid = 1'b1;
          pick_ctx   = CTX_W'(c);
        end
      end
    end
  end

  assign offer_valid = offer_valid_r;
  assign offer_ctx   = offer_r.ctx;

  // ---------------------------------------------------------------------------
  // Stimulus state driven by the tests
  // ---------------------------------------------------------------------------
  int commit_site_q[$];
  int commit_gap;
  bit auto_results;
  bit keep_site_flights;
  int poison_req_mask;
  bit poison_req;
  int rewind_req;
  int demote_req;
  int withdrawn_req;
  int withdrawn_seg;
  int flush_seen[NUM_SITES];
  bit released_after_flush;

  bit prev_maint_valid;
  bit prev_maint_ready;

  `include "tb_ctx_touch.svh"

  // ---------------------------------------------------------------------------
  // Per-cycle model step
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > 3000000) $fatal(1, "tb_ctx: watchdog");

    if (!rst_n) begin
      site_enable_last <= site_enable;
      offer_valid_r <= 1'b0;
      commit_valid <= 1'b0;
      res_valid <= 1'b0;
      poison_valid <= 1'b0;
      rewind_valid <= 1'b0;
      demote_valid <= 1'b0;
      withdrawn_valid <= 1'b0;
      site_err_valid <= 1'b0;
      touch_done_valid <= 1'b0;
      prev_maint_valid <= 1'b0;
      take_prev = 0;
    end else begin
      automatic int now = cyc;

      // Touches, done reports and warmth of this cycle
      touch_step(now);
      prev_maint_valid <= maint_valid;
      prev_maint_ready <= maint_ready;

      // Records handed to the ring writer
      if (cpl_valid && (!prev_cpl_valid || prev_cpl_ready)) first_present = now;
      prev_cpl_valid <= cpl_valid;
      prev_cpl_ready <= cpl_ready;
      if (cpl_valid && cpl_ready) begin
        automatic int s = int'(cpl.site);
        automatic logic [255:0] d = cpl.data;
        automatic logic [255:0] e;
        automatic bit is_job = d[7:0] == 8'h02;
        automatic int present = -1;
        n_records++;
        check(ring_unused[s] > 0, $sformatf(
              "record without a reservation, site %0d type %0d", s, d[7:0]));
        ring_unused[s]--;
        ring_free_at[s].push_back(now + 5 + $urandom_range(0, 30));
        if (is_job) check(int'(d[191:160]) == first_present, "DONE_CYCLE is the handoff cycle");
        if (is_job && d[23:16] != 8'd1) job_ready_seen[s*CPS+int'(d[12:8])] = int'(d[159:128]);
        if (is_job && d[23:16] == 8'd2) timeout_handoff = now;
        if (is_job) d[191:160] = '0;
        if (is_job && d[23:16] == 8'd1) begin
          check(exp_bad[s].size() > 0, "unexpected BAD_DESCRIPTOR record");
          e = exp_bad[s].pop_front();
        end else begin
          automatic int c = s * CPS + int'(d[12:8]);
          check(int'(d[12:8]) < CPS && exp_rec[c].size() > 0, $sformatf(
                "unexpected record type %0d for context %0d", d[7:0], c));
          e = exp_rec[c].pop_front();
          present = exp_present[c].pop_front();
        end
        if (d != e) begin
          $display("tb_ctx: got      %h", d);
          $display("tb_ctx: expected %h", e);
        end
        check(d == e, "record fields");
        if (present >= 0) begin
          check(first_present == present, $sformatf(
                "record handed %0d cycles after the result, expected %0d",
                first_present - present + (is_job && d[7:0] == 8'h02 ? 2 : 1),
                is_job ? 2 : 1
                ));
          n_latency++;
        end
      end

      // Reservations against the ring room seen this cycle
      for (int s = 0; s < NUM_SITES; s++) begin
        check(int'(cpl_reserve[s]) <= int'(cpl_credit[s]) || site_rst[s],
              "reservation beyond credit");
        ring_alloc[s] += int'(cpl_reserve[s]);
        ring_unused[s] += int'(cpl_reserve[s]);
        while (ring_free_at[s].size() > 0 && ring_free_at[s][0] <= now) begin
          void'(ring_free_at[s].pop_front());
          ring_alloc[s]--;
        end
      end

      // Releases: result releases in order, else a claim of an aborted job
      if (release_valid) begin
        automatic int sg = int'(release_seg);
        check(seg_busy[sg] && seg_ref[sg] > 0, "release of an unreferenced segment");
        // A result taken in the last cycle before the site went down still
        // releases its claim
        check(!mdown[seg_site[sg]] || now == mdown_at[seg_site[sg]] + 1,
              "release of a segment of a site going down");
        seg_ref[sg]--;
        if (seg_ref[sg] == 0) seg_busy[sg] = 0;
        if (res_release_q.size() > 0 && res_release_q[0] == sg) begin
          void'(res_release_q.pop_front());
        end else begin
          automatic bit found = 0;
          for (int c = 0; c < NUM_CTX && !found; c++) begin
            if (fseg[c].size() > 0 && fseg[c][0] == sg && mj[c][fslot[c][0]].aborting &&
                fslot[c][0] == mact[c]) begin
              void'(fseg[c].pop_front());
              void'(fslot[c].pop_front());
              found = 1;
              model_try_close(c, now);
            end
          end
          check(found, "release matches a claim of an aborted job");
        end
      end

      // Claim answer for the commit of the previous cycle
      if (claim_valid) begin
        automatic int sg = exp_claim_seg.pop_front();
        automatic int n = exp_claim_cnt.pop_front();
        check(int'(claim.seg) == sg, "claim answer names the committed segment");
        check(int'(claim.count) == n, $sformatf("claim count %0d, expected %0d", claim.count, n));
        seg_ref[sg] = int'(claim.count);
        if (claim.count == 0 && !mdown[seg_site[sg]]) seg_busy[sg] = 0;
      end

      // Commit presented this cycle
      if (commit_valid) begin
        commit_at[int'(commit.site)] = now;
        exp_claim_seg.push_back(int'(commit.seg));
        exp_claim_cnt.push_back(model_commit(int'(commit.site), int'(commit.seg), now));
      end
      stamp_step(now);

      // Take report for the result of the previous cycle
      check(res_count == take_prev, $sformatf(
            "take report %0d for the result of the previous cycle, expected %0d", res_count,
            take_prev));

      // Result presented this cycle, before an abort of the same cycle. A
      // result that meets its site down is dropped, like one of an aborted
      // job, and only a result that reaches its job's counts is reported.
      for (int c = 0; c < NUM_CTX; c++) closed_now[c] = 0;
      take_now = 0;
      if (res_valid) begin
        n_results++;
        model_result(res, now);
        take_now = take_now && !site_down[int'(res.ctx)/CPS];
        if (take_now) n_taken++;
        else n_dropped++;
      end
      take_prev = take_now;

      // Watchdog expiry in the model
      watchdog_step(now);

      // Poison presented this cycle
      if (poison_valid) begin
        for (int c = 0; c < NUM_CTX; c++)
        if (poison_ctx[c] && !closed_now[c]) model_abort(c, 3, now);
      end

      // Demotion presented this cycle
      if (demote_valid) begin
        automatic int c = int'(demote_ctx);
        if (mj[c][mact[c]].valid && mj[c][mact[c]].rt_live) begin
          mj[c][mact[c]].rt_live = 0;
          mj[c][mact[c]].rt_over = 1;
        end
      end

      // Descriptor acceptance
      for (int s = 0; s < NUM_SITES; s++) begin
        if (desc_valid[s] && desc_ready[s]) begin
          accept_at[s] = now;
          model_accept(s, desc_q[s][0], now);
          desc_taken[s] <= !desc_taken[s];
        end
      end

      // Dispatch: payload from the oldest undispatched claim of the active job
      if (pick_valid) begin
        automatic int c = int'(pick_ctx);
        automatic pulse_t p = sched_pulse[c];
        automatic mjob_t j = mj[c][mact[c]];
        check(mdisp[c] < fseg[c].size(), "dispatch with no claimed window");
        check(fslot[c][mdisp[c]] == mact[c], "dispatch of a pending job's window");
        check(int'(p.seg) == fseg[c][mdisp[c]], "dispatched segment in claim order");
        check(int'(p.ctx) == c && int'(p.site) == c / CPS, "dispatched context and site");
        check(p.mode == (j.cf ? MODE_COARSE_FINE : MODE_EXHAUSTIVE), "dispatched mode latched");
        check(
            int'(p.span) == j.span && int'(p.main_min) == j.main_min &&
              int'(p.side_max) == j.side_max,
            "dispatched limits latched");
        check(sched_rt[c] == j.rt_live, "real-time class");
        check(m_warm_start[c], $sformatf("dispatch of cold context %0d", c));
        check(!m_due_start[c], "dispatch of a real-time job before its touch was answered");
        check(longint'(p.tmpl_base) == m_base_start[c] && int'(p.gen) == m_gen_start[c],
              "dispatched base and generation of the warm touch");
        check(sched_last[c] == (j.done + mdisp[c] + 1 == j.pulses), "last pulse flag");
        // The offers see a cleared site enable one cycle late, so one pulse
        // may still leave in the cycle after it falls
        check(!mdown[c/CPS] && global_enable && (site_enable[c/CPS] || site_enable_last[c/CPS]),
              $sformatf("dispatch of an enabled site, down %0d global %0d site %0d", mdown[c/CPS],
                        global_enable, site_enable[c/CPS]));
        mdisp[c]++;
        rr_last <= c;
        offer_valid_r <= 1'b1;
        offer_r <= p;
      end else if (offer_valid_r) begin
        automatic flight_t f;
        automatic int start;
        offer_valid_r <= 1'b0;
        f.c = int'(offer_r.ctx);
        f.ticket = int'(offer_r.ticket);
        f.seg = int'(offer_r.seg);
        f.cf = offer_r.mode == MODE_COARSE_FINE;
        f.p = offer_r;
        start = now;
        // Pulses of one context finish their MAC cycles in dispatch order
        f.mac_done = hang[f.c] ? NEVER : start + $urandom_range(work_min, work_max);
        if (f.mac_done != NEVER && f.mac_done <= last_ctx_mac[f.c])
          f.mac_done = last_ctx_mac[f.c] + 1;
        if (f.mac_done != NEVER) last_ctx_mac[f.c] = f.mac_done;
        f.res_time = (f.mac_done == NEVER) ? NEVER : f.mac_done + $urandom_range(6, DRAIN_MAX - 8);
        if (f.res_time != NEVER && f.res_time <= last_ctx_res[f.c])
          f.res_time = last_ctx_res[f.c] + 1;
        if (f.res_time != NEVER) last_ctx_res[f.c] = f.res_time;
        flight.push_back(f);
      end

      // Abandon in the correlator: pulses past their last MAC still finish
      if (abandon_valid) begin
        automatic int c = int'(abandon_ctx);
        automatic int kept = 0;
        n_abandon++;
        if (abandon_final) n_final[c]++;
        else n_not_final[c]++;
        for (int i = flight.size() - 1; i >= 0; i--) begin
          if (flight[i].c == c) begin
            if (flight[i].mac_done <= now) kept++;
            else flight.delete(i);
          end
        end
        if (!mdown[c/CPS]) mdisp[c] = kept;
        last_ctx_res[c] = 0;
        foreach (flight[i]) if (flight[i].c == c) last_ctx_res[c] = flight[i].res_time;
      end

      // Withdraw of the newest pulse of a context, which has run no MAC cycle
      if (withdrawn_valid) begin
        automatic int c = int'(withdrawn_ctx);
        automatic int newest = -1;
        foreach (flight[i]) if (flight[i].c == c) newest = i;
        check(newest >= 0 && flight[newest].mac_done > now, "withdraw of a started pulse");
        withdrawn_seg = flight[newest].seg;
        flight.delete(newest);
        mdisp[c]--;
        last_ctx_mac[c] = 0;
        last_ctx_res[c] = 0;
        foreach (flight[i]) begin
          if (flight[i].c == c) begin
            last_ctx_mac[c] = flight[i].mac_done;
            last_ctx_res[c] = flight[i].res_time;
          end
        end
      end

      // Next result, at least four cycles apart
      begin
        automatic int best = -1;
        foreach (flight[i]) begin
          if (flight[i].res_time <= now + 1 && (best < 0 || flight[i].res_time < flight[best].res_time))
            best = i;
        end
        if (best >= 0 && auto_results && now + 1 >= last_res_time + 4) begin
          automatic result_t x;
          automatic flight_t f = flight[best];
          // Keep per-context order when an older pulse of the context waits
          foreach (flight[i]) if (flight[i].c == f.c && flight[i].res_time < f.res_time) best = -2;
          if (best >= 0) begin
            flight.delete(best);
            x = '0;
            x.ticket = ticket_t'(f.ticket);
            x.ctx = CTX_W'(f.c);
            x.seg = seg_id_t'(f.seg);
            x.timestamp = {$urandom(), $urandom()};
            x.seq = $urandom();
            x.gen = gen_t'($urandom());
            x.lag = lag_t'($urandom_range(0, 63) - 32);
            x.phase = PHASE_W'($urandom());
            x.rho = rho_t'($urandom());
            x.rho_side = rho_t'($urandom());
            x.rho2 = rho2_t'($urandom());
            x.valid = $urandom_range(0, 3) != 0;
            x.pass = x.valid && $urandom_range(0, 1);
            x.edge_hit = $urandom_range(0, 7) == 0;
            x.mode = f.cf ? MODE_COARSE_FINE : MODE_EXHAUSTIVE;
            res <= x;
            res_valid <= 1'b1;
            last_res_time = now + 1;
          end else begin
            res_valid <= 1'b0;
          end
        end else begin
          res_valid <= 1'b0;
        end
      end

      // Site reset seen this cycle takes effect in the job table next cycle
      for (int s = 0; s < NUM_SITES; s++) begin
        if (site_rst[s] && !mdown[s]) begin
          model_site_down(s, now);
          if (!keep_site_flights) begin
            for (int i = flight.size() - 1; i >= 0; i--)
            if (flight[i].c / CPS == s) flight.delete(i);
          end
        end
        if (site_flush[s]) begin
          flush_seen[s]++;
          for (int sg = 0; sg < NUM_SEG; sg++) begin
            if (seg_busy[sg] && seg_site[sg] == s) begin
              seg_busy[sg] = 0;
              seg_ref[sg]  = 0;
            end
          end
        end
        site_flushed[s] <= site_flush[s] && flush_seen[s] > 3;
        site_clean[s]   <= site_flush[s] && flush_seen[s] > 6;
        if (!site_flush[s]) flush_seen[s] = 0;
        if (site_flush[s] && mdown[s]) mflushed[s] = 1;
        if (!site_rst[s] && !site_flush[s] && mdown[s] && mflushed[s] && site_enable[s]) begin
          mdown[s] = 0;
          mflushed[s] = 0;
        end
      end

      // Maintenance operations, in any order between contexts
      if (maint_valid && maint_ready && maint.op != TCM_TOUCH) begin
        automatic int hit = -1;
        for (int i = maint_op.size() - 1; i >= 0; i--) begin
          if (int'(maint.op) == maint_op[i] && int'(maint.site) == maint_site[i] &&
              (maint.op == TCM_INVAL_SITE || int'(maint.ctx) == maint_ctx[i]))
            hit = i;
        end
        if (maint.op == TCM_INVAL_CTX) inval_at[int'(maint.ctx)] = now;
        check(hit >= 0, $sformatf(
              "unexpected maintenance op %0d ctx %0d site %0d", maint.op, maint.ctx, maint.site));
        maint_op.delete(hit);
        maint_ctx.delete(hit);
        maint_site.delete(hit);
        maint_base.delete(hit);
        maint_optional.delete(hit);
      end

      // Error causes
      for (int s = 0; s < NUM_SITES; s++) begin
        if (err_timeout[s]) n_timeout[s]--;
        if (err_timeout[s] && timeout_at[s] < 0) timeout_at[s] = now;
        if (err_poison[s]) n_poison[s]--;
        if (err_bad_desc[s]) n_bad[s]--;
      end

      // Drive the next cycle
      for (int s = 0; s < NUM_SITES; s++) begin
        cpl_credit[s] <= 16'(ring_cap[s] - ring_alloc[s]);
      end
      cpl_ready <= $urandom_range(0, 99) < cpl_ready_pct;
      site_enable_last <= site_enable;
      maint_ready <= $urandom_range(0, 99) < maint_ready_pct;
      touch_drive(now);
      need_step();

      commit_valid <= 1'b0;
      if (commit_gap > 0) begin
        commit_gap--;
      end else if (commit_site_q.size() > 0) begin
        automatic int s = commit_site_q.pop_front();
        automatic int sg = alloc_seg();
        check(sg >= 0, "window buffer model out of segments");
        seg_site[sg] = s;
        seg_ref[sg]  = 0;
        commit_valid <= 1'b1;
        commit.site  <= SITE_W'(s);
        commit.seg   <= seg_id_t'(sg);
      end

      poison_valid <= poison_req;
      poison_ctx   <= NUM_CTX'(poison_req_mask);
      poison_req = 0;
      rewind_valid <= rewind_req >= 0;
      rewind_ctx   <= CTX_W'(rewind_req < 0 ? 0 : rewind_req);
      rewind_req = -1;
      if (rewind_pct > 0 && $urandom_range(0, 999) < rewind_pct) begin
        rewind_valid <= 1'b1;
        rewind_ctx   <= CTX_W'($urandom_range(0, NUM_CTX - 1));
      end
      demote_valid <= demote_req >= 0;
      demote_ctx   <= CTX_W'(demote_req < 0 ? 0 : demote_req);
      demote_req = -1;
      withdrawn_valid <= withdrawn_req >= 0;
      withdrawn_ctx   <= CTX_W'(withdrawn_req < 0 ? 0 : withdrawn_req);
      withdrawn_req = -1;
    end
  end

  // Descriptors are offered from the per-site queues. An accepted descriptor
  // leaves its queue after the edge that took it, as it would leave a
  // register, so the job table never meets the next one at that edge.
  always @(desc_taken) begin
    for (int s = 0; s < NUM_SITES; s++) begin
      if (desc_taken[s] != desc_popped[s]) void'(desc_q[s].pop_front());
    end
    desc_popped = desc_taken;
  end

  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      desc_valid[s] = rst_n && desc_q[s].size() > 0;
      desc[s] = (desc_q[s].size() > 0) ? desc_q[s][0] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers for the tests
  // ---------------------------------------------------------------------------
  function automatic logic [255:0] make_desc(input int lctx, input int pulses, input bit is_rt,
                                             input bit prec, input int wdog, input int tag);
    logic [255:0] d;
    d = '0;
    d[4:0] = 5'(lctx);
    d[8] = is_rt;
    d[9] = prec;
    d[47:32] = 16'(pulses);
    d[79:64] = 16'(wdog);
    d[127:96] = 32'(tag);
    return d;
  endfunction

  task automatic post(input int s, input logic [255:0] d);
    desc_q[s].push_back(d);
  endtask

  task automatic commits(input int s, input int n);
    repeat (n) commit_site_q.push_back(s);
  endtask

  // The tests run at the falling edge, where they cannot race the rising edge
  // at which the job table and the models sample. An input that must change
  // only after the next rising edge is written with an intra-assignment event
  // control. Verilator keeps one pending update per such statement, so none
  // of them may run twice before that edge.
  task automatic run(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Wait until ten cycles in a row leave nothing in flight anywhere
  task automatic settle(input int limit);
    int idle;
    idle = 0;
    for (int i = 0; i < limit && idle < 10; i++) begin
      bit busy;
      busy = commit_site_q.size() > 0 || flight.size() > 0 || offer_valid_r || cpl_valid ||
             res_valid || maint_valid || commit_valid || claim_valid || pick_valid;
      for (int s = 0; s < NUM_SITES; s++) busy |= desc_q[s].size() > 0 || t_open[s];
      for (int c = 0; c < NUM_CTX; c++)
      busy |= (mdisp[c] < fseg[c].size() && allow[c] && pick_enable);
      idle = busy ? 0 : idle + 1;
      @(negedge clk);
    end
    run(FLUSH + 20);
  endtask

  task automatic expect_drained(input string name);
    for (int c = 0; c < NUM_CTX; c++) begin
      check(exp_rec[c].size() == 0, $sformatf("%s: records of context %0d outstanding", name, c));
    end
    for (int s = 0; s < NUM_SITES; s++) begin
      check(exp_bad[s].size() == 0, $sformatf("%s: BAD_DESCRIPTOR records outstanding", name));
      check(n_timeout[s] == 0 && n_poison[s] == 0 && n_bad[s] == 0, $sformatf(
            "%s: error causes of site %0d", name, s));
      check(!t_open[s], $sformatf("%s: touch of site %0d left open", name, s));
    end
    foreach (maint_op[i]) begin
      check(maint_optional[i], $sformatf(
            "%s: maintenance op %0d of context %0d not issued", name, maint_op[i], maint_ctx[i]));
    end
  endtask

  task automatic expect_no_leak(input string name);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (fseg[c].size() != 0)
        $display(
            "tb_ctx: context %0d holds %0d claims, %0d dispatched, jobs %0d %0d",
            c,
            fseg[c].size(),
            mdisp[c],
            mj[c][0].valid,
            mj[c][1].valid
        );
    end
    for (int sg = 0; sg < NUM_SEG; sg++) begin
      check(!seg_busy[sg], $sformatf("%s: segment %0d still referenced", name, sg));
    end
  endtask

  task automatic set_cfg(input int c, input bit cf, input int span, input int main_min,
                         input int side_max);
    ctx_cfg[c].mode <= cf ? MODE_COARSE_FINE : MODE_EXHAUSTIVE;
    ctx_cfg[c].span <= SPAN_W'(span);
    ctx_cfg[c].main_min <= rho_t'(main_min);
    ctx_cfg[c].side_max <= rho_t'(side_max);
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    global_enable = 1'b1;
    site_enable = '1;
    reset_hold = '0;
    site_err_site = '0;
    pick_enable = 1;
    allow = '1;
    rr_last = NUM_CTX - 1;
    auto_results = 1;
    keep_site_flights = 0;
    commit_gap = 0;
    rewind_pct = 0;
    rewind_req = -1;
    demote_req = -1;
    withdrawn_req = -1;
    poison_req = 0;
    poison_req_mask = 0;
    cpl_ready_pct = 100;
    maint_ready_pct = 100;
    seg_next = 0;
    last_res_time = 0;
    n_records = 0;
    n_abandon = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      n_final[c] = 0;
      n_not_final[c] = 0;
    end
    check_latency = 0;
    flight.delete();
    commit_site_q.delete();
    exp_claim_seg.delete();
    exp_claim_cnt.delete();
    res_release_q.delete();
    maint_op.delete();
    maint_ctx.delete();
    maint_site.delete();
    maint_base.delete();
    maint_optional.delete();
    touch_reset();
    for (int sg = 0; sg < NUM_SEG; sg++) begin
      seg_ref[sg]  = 0;
      seg_busy[sg] = 0;
      seg_site[sg] = 0;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      mj[c][0] = '{default: 0};
      mj[c][1] = '{default: 0};
      mact[c]  = 0;
      fseg[c].delete();
      fslot[c].delete();
      mdisp[c] = 0;
      moverrun[c] = 0;
      exp_rec[c].delete();
      exp_present[c].delete();
      hang[c] = 0;
      abort_at[c] = -1;
      job_ready_seen[c] = -1;
      inval_at[c] = -1;
      last_ctx_res[c] = 0;
      last_ctx_mac[c] = 0;
      ctx_cfg[c] = '0;
      ctx_cfg[c].tmpl_base = line_addr_t'(64'h1000 * (c + 1));
      ctx_cfg[c].side_max = 16'h8000;
    end
    desc_popped = '0;
    desc_taken  = '0;
    for (int s = 0; s < NUM_SITES; s++) begin
      desc_q[s].delete();
      exp_bad[s].delete();
      ring_cap[s] = 64;
      ring_alloc[s] = 0;
      ring_unused[s] = 0;
      ring_free_at[s].delete();
      mdown[s] = 0;
      mflushed[s] = 0;
      n_timeout[s] = 0;
      n_poison[s] = 0;
      n_bad[s] = 0;
      flush_seen[s] = 0;
      commit_at[s] = -1;
      accept_at[s] = -1;
      timeout_at[s] = -1;
      cpl_credit[s] = 16'(ring_cap[s]);
      site_flushed[s] = 0;
      site_clean[s] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n <= @(posedge clk) 1'b1;
    @(negedge clk);
  endtask

  task automatic swap(input int c, input longint base);
    ctx_cfg[c].tmpl_base <= line_addr_t'(base);
    ctx_cfg[c].gen <= ctx_cfg[c].gen + 1'b1;
  endtask

  `include "tb_ctx_tests.svh"

endmodule
