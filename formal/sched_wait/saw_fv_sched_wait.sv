// =============================================================================
// saw_fv_sched_wait.sv : backlogged-site wait bound of the scheduler
// =============================================================================

module saw_fv_sched_wait
  import saw_pkg::*;
#(
    parameter int unsigned WEIGHT_MAX = 6,
    parameter bit          STEADY     = 1'b0,
    parameter bit          EXH_ONLY   = 1'b0,
    parameter bit          BORROW     = 1'b0,
    parameter bit          INDUCT     = 1'b0,
    parameter bit          LONE_DROP  = 1'b1,
    parameter int unsigned LOW_MIN    = 2,
    parameter bit          DROP_SLACK = 1'b0,
    parameter bit          LIGHT      = 1'b0
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic [   SITE_W-1:0]      i_watch,
    input logic [NUM_SITES-1:0][7:0] i_weight,
    input logic [  NUM_CTX-1:0]      i_ready,
    input logic [  NUM_CTX-1:0]      i_coarse_fine,
    input logic [  NUM_CTX-1:0]      i_job_end,
    input logic [  NUM_CTX-1:0]      i_job_rt,
    input logic [  NUM_CTX-1:0]      i_last,
    input logic                      i_boundary
);

  // Waits past 4,095 cycles need the wider count, which only the runs with
  // the full weight range take
  localparam int unsigned WORK_W = 8;
  localparam int unsigned WAIT_W = (WEIGHT_MAX > 6) ? 16 : 12;

  typedef logic [SITE_W-1:0] site_t;
  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [WORK_W-1:0] work_t;
  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [$clog2(LOW_MIN + 1)-1:0] low_t;

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Registers, latched in reset
  // ---------------------------------------------------------------------------
  site_t       watch_r;
  logic  [7:0] weight_r[NUM_SITES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= i_watch;
      for (int s = 0; s < NUM_SITES; s++) begin
        weight_r[s] <= i_weight[s];
      end
    end
  end

  // Without LIGHT the credit of every site covers one exhaustive pulse. With
  // LIGHT a weight may be as low as 0, which the scheduler takes as 1.
  localparam int unsigned WEIGHT_HEAVY = (PULSE_WORK_EXH + CREDIT_UNIT - 1) / CREDIT_UNIT;
  localparam int unsigned WEIGHT_MIN = LIGHT ? 0 : WEIGHT_HEAVY;

  always_comb begin
    if (!i_rst_n) begin
      assume (32'(i_watch) < NUM_SITES);
      for (int s = 0; s < NUM_SITES; s++) begin
        assume ((32'(i_weight[s]) >= WEIGHT_MIN) && (32'(i_weight[s]) <= WEIGHT_MAX));
      end
    end
  end

  function automatic int unsigned credit_of(input logic [7:0] weight);
    return CREDIT_UNIT * ((weight == '0) ? 1 : 32'(weight));
  endfunction

  // Visits a site with a debt just under one pulse needs to reach credit
  function automatic int unsigned visits_of(input logic [7:0] weight);
    int unsigned visits;
    visits = 1;
    for (int k = PULSE_WORK_EXH / CREDIT_UNIT; k >= 1; k--) begin
      if (k * credit_of(weight) >= PULSE_WORK_EXH) begin
        visits = k;
      end
    end
    return visits;
  endfunction

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  pulse_t pulse        [NUM_CTX];
  logic   pick_valid;
  ctx_t   pick_ctx;
  logic   offer_valid;
  ctx_t   offer_ctx;
  logic   demote_valid;
  ctx_t   demote_ctx;
  logic   rewind_valid;
  ctx_t   rewind_ctx;
  logic   disp_valid;
  logic   disp_ready;
  pulse_t disp;
  logic   occ_valid;
  ctx_t   occ_ctx;
  logic   start_valid;
  logic   end_valid;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      pulse[c]      = '0;
      pulse[c].ctx  = ctx_t'(c);
      pulse[c].site = ctx_site(ctx_t'(c));
      pulse[c].mode = (i_coarse_fine[c] && !EXH_ONLY) ? MODE_COARSE_FINE : MODE_EXHAUSTIVE;
    end
  end

  logic [NUM_CTX-1:0] rt_r;
  logic [NUM_CTX-1:0] job_end;
  logic [NUM_CTX-1:0] last;
  logic               abandon_valid_r;
  ctx_t               abandon_ctx_r;

  assign job_end = BORROW ? i_job_end : '0;
  assign last    = BORROW ? i_last : '0;

  saw_sched u_sched (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_global_enable  (1'b1),
      .i_weight         (weight_r),
      .i_site_rst       ('0),
      .i_ready          (i_ready),
      .i_rt             (rt_r),
      .i_last           (last),
      .i_pulse          (pulse),
      .i_job_end        (job_end),
      .i_abandon_valid  (abandon_valid_r),
      .i_abandon_ctx    (abandon_ctx_r),
      .i_abandon_final  (1'b0),
      .o_pick_valid     (pick_valid),
      .o_pick_ctx       (pick_ctx),
      .o_offer_valid    (offer_valid),
      .o_offer_ctx      (offer_ctx),
      .o_demote_valid   (demote_valid),
      .o_demote_ctx     (demote_ctx),
      .o_rewind_valid   (rewind_valid),
      .o_rewind_ctx     (rewind_ctx),
      .o_withdraw_valid (),
      .o_withdraw_ctx   (),
      .o_disp_valid     (disp_valid),
      .i_disp_ready     (disp_ready),
      .o_disp           (disp),
      .i_occ_valid      (occ_valid),
      .i_occ_ctx        (occ_ctx),
      .i_start_valid    (start_valid),
      .i_start_ctx      (occ_ctx),
      .i_end_valid      (end_valid),
      .i_end_ctx        (occ_ctx),
      .i_boundary       (i_boundary),
      .i_withdrawn_valid(1'b0),
      .i_withdrawn_ctx  ('0),
      .i_withdrawn_mode (MODE_EXHAUSTIVE)
  );

  // ---------------------------------------------------------------------------
  // Job table
  // ---------------------------------------------------------------------------
  // A ready flag drops on its own in the cycle after its pick, together with
  // every context of its site (ring room, enable), or alone at any other
  // time, when a template swap or a poisoned fill makes the context cold or
  // a watchdog aborts its job. A context that drops alone stays not ready
  // for LOW_MIN cycles, the cycle of the drop included, because a touch of
  // its template or the drain of the abort comes first. With no such
  // minimum, two contexts of a site that rose and dropped in turn every
  // cycle would make every registered pick stale. With LONE_DROP clear, a
  // flag never drops alone, and the whole site drops with it instead.
  logic [NUM_CTX-1:0] ready_r;
  logic [NUM_CTX-1:0] picked_r;
  logic [NUM_CTX-1:0] lone_drop;
  low_t               low_r     [NUM_CTX];

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      lone_drop[c] = 1'b0;
      if (ready_r[c] && !picked_r[c] && !i_ready[c]) begin
        for (int k = 0; k < NUM_CTX; k++) begin
          if ((k != c) && (ctx_site(ctx_t'(k)) == ctx_site(ctx_t'(c))) && i_ready[k]) begin
            lone_drop[c] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ready_r <= i_ready;
    for (int c = 0; c < NUM_CTX; c++) begin
      picked_r[c] <= pick_valid && (pick_ctx == ctx_t'(c));
      if (!i_rst_n) begin
        low_r[c] <= '0;
      end else if (lone_drop[c]) begin
        low_r[c] <= low_t'(1);
      end else if ((low_r[c] != '0) && (32'(low_r[c]) < LOW_MIN)) begin
        low_r[c] <= low_r[c] + 1'b1;
      end else begin
        low_r[c] <= '0;
      end
    end
  end

  always_comb begin
    if (started_r) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if ((low_r[c] != '0) && (32'(low_r[c]) < LOW_MIN)) begin
          assume (!i_ready[c]);
        end
        if (!LONE_DROP) begin
          assume (!lone_drop[c]);
        end
      end
    end
  end

  // Real-time jobs and abandons
  // A new job of a site other than the watched one may be real-time when
  // borrowing is allowed, and a demotion clears the flag in the next cycle.
  // A rewind becomes an abandon once neither the pick nor the offer names
  // the context, and the context is not ready until its abandon is issued.
  logic [NUM_CTX-1:0] abandon_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rt_r              <= '0;
      abandon_pending_r <= '0;
      abandon_valid_r   <= 1'b0;
      abandon_ctx_r     <= '0;
    end else begin
      abandon_valid_r <= 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (job_end[c]) begin
          rt_r[c] <= i_job_rt[c] && (ctx_site(ctx_t'(c)) != watch_r);
        end else if (demote_valid && (demote_ctx == ctx_t'(c))) begin
          rt_r[c] <= 1'b0;
        end
        if (rewind_valid && (rewind_ctx == ctx_t'(c))) begin
          abandon_pending_r[c] <= 1'b1;
        end
      end
      for (int c = NUM_CTX - 1; c >= 0; c--) begin
        if (abandon_pending_r[c] && !(rewind_valid && (rewind_ctx == ctx_t'(c))) &&
            !(offer_valid && (offer_ctx == ctx_t'(c))) &&
            !(pick_valid && (pick_ctx == ctx_t'(c)))) begin
          abandon_valid_r <= 1'b1;
          abandon_ctx_r   <= ctx_t'(c);
        end
      end
      if (abandon_valid_r) begin
        abandon_pending_r[abandon_ctx_r] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (abandon_pending_r[c] || (abandon_valid_r && (abandon_ctx_r == ctx_t'(c)))) begin
        assume (!i_ready[c]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Correlator
  // ---------------------------------------------------------------------------
  // A next slot and a running pulse. A pulse occupies the correlator for
  // exactly its nominal work, and a pulse waiting in the next slot starts in
  // the cycle after the running one ends.
  logic  next_valid_r;
  ctx_t  next_ctx_r;
  work_t next_work_r;
  logic  run_valid_r;
  ctx_t  run_ctx_r;
  work_t run_left_r;
  logic  run_first_r;
  logic  run_done;

  assign disp_ready  = !next_valid_r;
  assign occ_valid   = run_valid_r;
  assign occ_ctx     = run_ctx_r;
  assign start_valid = run_valid_r && run_first_r;
  assign end_valid   = run_valid_r && (run_left_r == work_t'(1));
  assign run_done    = !run_valid_r || end_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      next_ctx_r   <= '0;
      next_work_r  <= '0;
      run_valid_r  <= 1'b0;
      run_ctx_r    <= '0;
      run_left_r   <= '0;
      run_first_r  <= 1'b0;
    end else begin
      run_first_r <= 1'b0;
      if (run_valid_r) begin
        run_left_r <= run_left_r - 1'b1;
      end
      if (run_done) begin
        run_valid_r <= next_valid_r;
        run_ctx_r <= next_ctx_r;
        run_left_r <= next_work_r;
        run_first_r <= next_valid_r;
        next_valid_r <= 1'b0;
      end
      if (disp_valid && disp_ready) begin
        next_valid_r <= 1'b1;
        next_ctx_r <= disp.ctx;
        next_work_r  <= (disp.mode == MODE_COARSE_FINE) ? work_t'(PULSE_WORK_CF)
                                                        : work_t'(PULSE_WORK_EXH);
      end

      // An abandon drops the context's pulses, one offered in the same cycle too
      if (abandon_valid_r) begin
        if (run_done ? (next_ctx_r == abandon_ctx_r) : (run_ctx_r == abandon_ctx_r)) begin
          run_valid_r <= 1'b0;
        end
        if ((disp_valid && disp_ready) ? (disp.ctx == abandon_ctx_r) :
            (next_ctx_r == abandon_ctx_r)) begin
          next_valid_r <= 1'b0;
        end
      end
    end
  end

  // Group ends
  // saw_xcor reports a group end only in a cycle that a pulse occupies it.
  // The model runs every pulse whole, so a group end restarts the hold count
  // of a waiting real-time job but never preempts.
  always_comb begin
    if (started_r && i_boundary) begin
      assume (run_valid_r);
    end
  end

  // A job ends only after one of its pulses was picked and every pulse it
  // dispatched has left the correlator.
  logic [NUM_CTX-1:0] job_picked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_picked_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (job_end[c]) begin
          job_picked_r[c] <= 1'b0;
        end else if (pick_valid && (pick_ctx == ctx_t'(c))) begin
          job_picked_r[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_rst_n && started_r && job_end[c]) begin
        assume (job_picked_r[c] && !(pick_valid && (pick_ctx == ctx_t'(c))) &&
                !(disp_valid && (disp.ctx == ctx_t'(c))) &&
                !(next_valid_r && (next_ctx_r == ctx_t'(c))) &&
                !(run_valid_r && (run_ctx_r == ctx_t'(c))));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wait of the watched site
  // ---------------------------------------------------------------------------
  // The watched site waits while it has a ready pulse and none of its pulses
  // occupies the correlator.
  logic  backlogged;
  logic  served;
  wait_t wait_r;
  wait_t wait_bound;
  wait_t light_bound;

  always_comb begin
    backlogged = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_ready[c] && (ctx_site(ctx_t'(c)) == watch_r)) begin
        backlogged = 1'b1;
      end
    end
    wait_bound = '0;
    for (int s = 0; s < NUM_SITES; s++) begin
      if (site_t'(s) != watch_r) begin
        wait_bound = wait_bound + wait_t'(CREDIT_UNIT) * wait_t'(weight_r[s])
                     + wait_t'(PULSE_WORK_EXH);
        if (BORROW) begin
          wait_bound = wait_bound + wait_t'(2 * QUANTUM + PULSE_WORK_EXH);
        end
      end
    end
    if (LIGHT) begin
      wait_bound = light_bound;
    end
  end

  // Bound for every weight
  // The watched site needs up to V visits to clear its debt, and every other
  // site runs one credit per visit and one pulse of overshoot. A site that
  // the turn reaches past a light site keeps the uncharged part of its
  // running pulse, which can add one more pulse.
  always_comb begin
    wait_t credits;
    logic  passed;
    light_bound = '0;
    credits     = '0;
    for (int s = 0; s < NUM_SITES; s++) begin
      if (site_t'(s) != watch_r) begin
        passed = 1'b0;
        for (int t = 0; t < NUM_SITES; t++) begin
          if ((t != s) && (credit_of(weight_r[t]) < PULSE_WORK_EXH)) begin
            passed = 1'b1;
          end
        end
        credits     = credits + wait_t'(credit_of(weight_r[s]));
        light_bound = light_bound + wait_t'(passed ? 2 * PULSE_WORK_EXH : PULSE_WORK_EXH);
      end
    end
    light_bound = light_bound + wait_t'(visits_of(weight_r[watch_r])) * credits;
  end

  assign served = run_valid_r && (ctx_site(run_ctx_r) == watch_r);

  // In the steady variant the watched site is backlogged from reset on, so no
  // other site has run alone before it.
  always_comb begin
    if (STEADY && i_rst_n && started_r) begin
      assume (backlogged);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !backlogged || served) begin
      wait_r <= '0;
    end else if (wait_r != '1) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // Ready flags that dropped alone during the wait
  wait_t drops_r;
  wait_t drops_now;

  always_comb begin
    drops_now = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      drops_now = drops_now + wait_t'(lone_drop[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !backlogged || served) begin
      drops_r <= '0;
    end else if (drops_r <= wait_r) begin
      drops_r <= drops_r + drops_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (i_rst_n && started_r) begin
      if (DROP_SLACK) begin
        a_wait_bound_drops : assert (wait_r <= wait_bound + drops_r);
      end else begin
        a_wait_bound : assert (wait_r <= wait_bound);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hold restart
  // ---------------------------------------------------------------------------
  // The second cover reaches a group end in the cycle that the hold count
  // would otherwise rewind the running background pulse.
  localparam int unsigned HOLD_LIMIT = (QUANTUM > 128) ? 32 : QUANTUM / 4;

  always_comb begin
    if (i_rst_n && started_r) begin
      c_hold_restart : cover (u_sched.rt_held && (u_sched.hold_r != '0) && i_boundary);
      c_hold_limit_restart :
      cover (u_sched.rt_held && (32'(u_sched.hold_r) >= HOLD_LIMIT) && i_boundary);
    end
  end

  // ---------------------------------------------------------------------------
  // Strengthening invariants
  // ---------------------------------------------------------------------------
  // These make the wait bound k-inductive. The pending work and flight counts
  // of the scheduler match the pulses held by the correlator model, no visit
  // leaves more than one credit, and no site dispatches below a projected
  // deficit of zero, so its debt stays under one pulse.
  localparam int unsigned CTX_PER = NUM_CTX / NUM_SITES;

  function automatic int unsigned work_of(input mode_e mode);
    return (mode == MODE_COARSE_FINE) ? PULSE_WORK_CF : PULSE_WORK_EXH;
  endfunction

  int unsigned held_work [NUM_SITES];
  int unsigned held_count[  NUM_CTX];

  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      held_work[s] = 0;
      if (disp_valid && (disp.site == site_t'(s))) begin
        held_work[s] += work_of(disp.mode);
      end
      if (next_valid_r && (ctx_site(next_ctx_r) == site_t'(s))) begin
        held_work[s] += 32'(next_work_r);
      end
      if (run_valid_r && (ctx_site(run_ctx_r) == site_t'(s))) begin
        held_work[s] += 32'(run_left_r);
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      held_count[c] = 0;
      if (disp_valid && (disp.ctx == ctx_t'(c))) begin
        held_count[c] += 1;
      end
      if (next_valid_r && (next_ctx_r == ctx_t'(c))) begin
        held_count[c] += 1;
      end
      if (run_valid_r && (run_ctx_r == ctx_t'(c))) begin
        held_count[c] += 1;
      end
    end
  end

  always_comb begin
    if (started_r) begin
      a_watch_range : assert (32'(watch_r) < NUM_SITES);
      a_turn_range : assert (32'(u_sched.turn_r) < NUM_SITES);
      a_settle_range : assert (32'(u_sched.settle_r) <= 2);
      a_no_rt_turn : assert (BORROW || !u_sched.cur_valid_r);
      a_offer_whole :
      assert (!disp_valid || ((32'(disp.ctx) < NUM_CTX) && (disp.site == ctx_site(
          disp.ctx
      )) && (BORROW || !disp.rt) && (!EXH_ONLY || (disp.mode == MODE_EXHAUSTIVE))));
      a_next_whole :
      assert (!next_valid_r || ((32'(next_ctx_r) < NUM_CTX) && ((32'(next_work_r) ==
                                                                              PULSE_WORK_EXH) || (!EXH_ONLY && (32'(next_work_r) == PULSE_WORK_CF)))));
      a_run_whole :
      assert (!run_valid_r || ((32'(run_ctx_r) < NUM_CTX) && (run_left_r != '0) &&
                                             (32'(run_left_r) <= PULSE_WORK_EXH)));
      a_next_turn :
      assert (BORROW || ((!disp_valid || (disp.site == u_sched.turn_r)) &&
                                       (!next_valid_r || (ctx_site(
          next_ctx_r
      ) == u_sched.turn_r))));
    end
  end

  // One bit wider than the deficit, so the projection cannot wrap
  localparam int unsigned DEFICIT_W = 21;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_site
    deficit_t credit;
    deficit_t projected;

    deficit_t running;

    assign credit = LIGHT ? deficit_t'(credit_of(
        weight_r[s]
    )) : deficit_t'(CREDIT_UNIT) * deficit_t'(weight_r[s]);
    assign running = (run_valid_r && (ctx_site(
        run_ctx_r
    ) == site_t'(s))) ? deficit_t'(run_left_r) : '0;
    assign projected = deficit_t'(u_sched.deficit_r[s]) - deficit_t'(u_sched.pending_r[s]);

    always_comb begin
      if (started_r) begin
        a_weight_range :
        assert ((32'(weight_r[s]) >= WEIGHT_MIN) && (32'(weight_r[s]) <= WEIGHT_MAX));
        a_rr_range : assert (32'(u_sched.rr_r[s]) < CTX_PER);
        if (LIGHT) begin
          a_projected_cap : assert (projected <= credit);
          a_carry_cap : assert (deficit_t'(u_sched.deficit_r[s]) <= credit + running);
        end else begin
          a_credit_cap : assert (deficit_t'(u_sched.deficit_r[s]) <= credit);
        end
        a_debt_bound :
        assert (deficit_t'(u_sched.deficit_r[s]) >= -deficit_t'(2 * QUANTUM + PULSE_WORK_EXH));
        a_pending_range : assert (32'(u_sched.pending_r[s]) <= 16 * PULSE_WORK_EXH);
        if (!BORROW) begin
          a_pending_held : assert (32'(u_sched.pending_r[s]) == held_work[s]);
          a_debt_floor : assert (projected > -deficit_t'(PULSE_WORK_EXH));
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    always_comb begin
      if (started_r && !BORROW) begin
        a_flight_held :
        assert ((u_sched.flight_rt_r[c] == '0) && (32'(u_sched.flight_bg_r[c]) == held_count[c]));
      end
    end
  end

  // Invariants of the induction with borrowing
  if (BORROW && INDUCT) begin : g_borrow_induct
    for (genvar s = 0; s < NUM_SITES; s++) begin : g_site
      always_comb begin
        if (started_r && (site_t'(s) == watch_r)) begin
          a_watch_floor : assert (g_site[s].projected > -deficit_t'(PULSE_WORK_EXH));
        end
        if (started_r) begin
          a_borrow_pending_held :
          assert ((32'(u_sched.pending_r[s]) == held_work[s])
                  || ((held_work[s] == 0) && !u_sched.site_flight[s]));
        end
      end
    end

    for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
      always_comb begin
        if (started_r) begin
          a_borrow_flight_held :
          assert (32'(u_sched.flight_rt_r[c]) + 32'(u_sched.flight_bg_r[c]) <= held_count[c]);
          a_borrow_occ_range : assert (32'(u_sched.occ_r[c]) <= QUANTUM);
          a_borrow_wait_range : assert (32'(u_sched.wait_r[c]) <= QUANTUM);
          a_borrow_watch_bg :
          assert ((ctx_site(ctx_t'(c)) != watch_r) || (!rt_r[c] && (u_sched.flight_rt_r[c] == '0)));
        end
      end
    end
  end

endmodule
