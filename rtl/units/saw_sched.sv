// =============================================================================
// saw_sched.sv : deficit round robin, dispatch and real-time preemption
// =============================================================================

module saw_sched
  import saw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Registers
    input logic                 i_global_enable,
    input logic [          7:0] i_weight       [NUM_SITES],
    input logic [NUM_SITES-1:0] i_site_rst,

    // Job table
    input  logic   [NUM_CTX-1:0] i_ready,
    input  logic   [NUM_CTX-1:0] i_rt,
    input  logic   [NUM_CTX-1:0] i_last,
    input  pulse_t               i_pulse         [NUM_CTX],
    input  logic   [NUM_CTX-1:0] i_job_end,
    input  logic                 i_abandon_valid,
    input  logic   [  CTX_W-1:0] i_abandon_ctx,
    input  logic                 i_abandon_final,
    output logic                 o_pick_valid,
    output logic   [  CTX_W-1:0] o_pick_ctx,
    output logic                 o_offer_valid,
    output logic   [  CTX_W-1:0] o_offer_ctx,
    output logic                 o_demote_valid,
    output logic   [  CTX_W-1:0] o_demote_ctx,
    output logic                 o_rewind_valid,
    output logic   [  CTX_W-1:0] o_rewind_ctx,
    output logic                 o_withdraw_valid,
    output logic   [  CTX_W-1:0] o_withdraw_ctx,

    // Correlator
    output logic               o_disp_valid,
    input  logic               i_disp_ready,
    output pulse_t             o_disp,
    input  logic               i_occ_valid,
    input  logic   [CTX_W-1:0] i_occ_ctx,
    input  logic               i_start_valid,
    input  logic   [CTX_W-1:0] i_start_ctx,
    input  logic               i_end_valid,
    input  logic   [CTX_W-1:0] i_end_ctx,
    input  logic               i_boundary,
    input  logic               i_withdrawn_valid,
    input  logic   [CTX_W-1:0] i_withdrawn_ctx,
    input  mode_e              i_withdrawn_mode
);

  localparam int unsigned DEFICIT_W = 20;
  localparam int unsigned PENDING_W = 16;
  localparam int unsigned RT_CNT_W = $clog2(QUANTUM + 1);
  localparam int unsigned FLIGHT_W = 2;
  localparam int unsigned SETTLE = 2;

  // Wait allowed before a blocking real-time job is abandoned: the pulse of
  // the waiting job either sits behind it in the correlator or still has to be
  // dispatched, loaded and switched in.
  // The short quanta of the reduced proof builds scale both leads down.
  localparam int unsigned LEAD_SHORT = (QUANTUM > 128) ? SWITCH_MAX + 8 : QUANTUM / 4;
  localparam int unsigned LEAD_LONG = (QUANTUM > 128) ? 64 : QUANTUM / 2;

  // Cycles a background pulse may run without reaching a lag-group boundary
  // in front of a waiting real-time pulse before it is abandoned and replayed.
  // A pulse that is not stalled ends a group well within this, so only a
  // pulse held up by its fills is abandoned.
  localparam int unsigned HOLD_MAX = (QUANTUM > 128) ? 32 : QUANTUM / 4;
  localparam int unsigned HOLD_W = $clog2(HOLD_MAX + 1);

  localparam logic signed [DEFICIT_W-1:0] DEFICIT_MIN = {1'b1, {(DEFICIT_W - 1) {1'b0}}};
  localparam logic signed [DEFICIT_W-1:0] BORROW_LIMIT = -DEFICIT_W'(QUANTUM);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic [RT_CNT_W-1:0] rt_count_t;
  typedef logic [FLIGHT_W-1:0] flight_t;

  function automatic pending_t pulse_work(input mode_e mode);
    return (mode == MODE_COARSE_FINE) ? PENDING_W'(PULSE_WORK_CF) : PENDING_W'(PULSE_WORK_EXH);
  endfunction

  // Site and context steps of the round robins, wrapping without a divide
  function automatic logic [SITE_W-1:0] site_step(input logic [SITE_W-1:0] site, input int step);
    int unsigned value;
    value = int'(site) + step;
    if (value >= NUM_SITES) begin
      value = value - NUM_SITES;
    end
    return SITE_W'(value);
  endfunction

  function automatic logic [LCTX_W-1:0] local_step(input logic [LCTX_W-1:0] index, input int step);
    int unsigned value;
    value = int'(index) + step;
    if (value >= CTX_PER_SITE) begin
      value = value - CTX_PER_SITE;
    end
    return LCTX_W'(value);
  endfunction

  function automatic deficit_t credit_of(input logic [7:0] weight);
    return DEFICIT_W'(CREDIT_UNIT) * DEFICIT_W'((weight == '0) ? 8'd1 : weight);
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  deficit_t                  deficit_r       [NUM_SITES];
  deficit_t                  deficit_nxt     [NUM_SITES];
  pending_t                  pending_r       [NUM_SITES];
  pending_t                  pending_nxt     [NUM_SITES];
  logic      [NUM_SITES-1:0] has_credit_r;
  logic      [NUM_SITES-1:0] may_borrow_r;
  logic      [   LCTX_W-1:0] rr_r            [NUM_SITES];
  logic      [   LCTX_W-1:0] rr_nxt          [NUM_SITES];
  logic      [   SITE_W-1:0] turn_r;
  logic      [   SITE_W-1:0] turn_nxt;
  logic      [   SITE_W-1:0] rt_site_r;
  logic      [   SITE_W-1:0] rt_site_nxt;
  logic      [          1:0] settle_r;
  logic      [          1:0] settle_nxt;
  logic                      cur_valid_r;
  logic                      cur_valid_nxt;
  logic      [    CTX_W-1:0] cur_ctx_r;
  logic      [    CTX_W-1:0] cur_ctx_nxt;
  flight_t                   flight_rt_r     [  NUM_CTX];
  flight_t                   flight_rt_nxt   [  NUM_CTX];
  flight_t                   flight_bg_r     [  NUM_CTX];
  flight_t                   flight_bg_nxt   [  NUM_CTX];
  logic      [  NUM_CTX-1:0] rt_started_r;
  logic      [  NUM_CTX-1:0] rt_started_nxt;
  logic      [  NUM_CTX-1:0] rt_closed_r;
  logic      [  NUM_CTX-1:0] rt_closed_nxt;
  logic      [  NUM_CTX-1:0] mac_started_r;
  logic      [  NUM_CTX-1:0] mac_started_nxt;
  rt_count_t                 wait_r          [  NUM_CTX];
  rt_count_t                 wait_nxt        [  NUM_CTX];
  rt_count_t                 occ_r           [  NUM_CTX];
  rt_count_t                 occ_nxt         [  NUM_CTX];
  logic                      disp_valid_r;
  pulse_t                    disp_r;

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------
  logic      [  NUM_CTX-1:0] withdraw_mask;
  logic      [  NUM_CTX-1:0] ready_v;
  logic      [  NUM_CTX-1:0] is_cur;
  logic      [  NUM_CTX-1:0] rt_elig;
  logic      [  NUM_CTX-1:0] rt_cand;
  logic      [  NUM_CTX-1:0] bg_cand;
  logic      [  NUM_CTX-1:0] room;
  logic      [NUM_SITES-1:0] bg_any;
  logic      [NUM_SITES-1:0] site_ready;
  logic      [NUM_SITES-1:0] site_flight;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ready_v[c] = i_ready[c] && !i_site_rst[ctx_site(CTX_W'(c))];
      is_cur[c]  = cur_valid_r && (cur_ctx_r == CTX_W'(c));
      rt_elig[c] = i_rt[c] && may_borrow_r[ctx_site(CTX_W'(c))] && (flight_bg_r[c] == '0);
      rt_cand[c] = ready_v[c] && rt_elig[c] && !is_cur[c] && room[c];
      bg_cand[c] = ready_v[c] && !rt_elig[c] && !is_cur[c] && !withdraw_mask[c];
    end
    for (int s = 0; s < NUM_SITES; s++) begin
      bg_any[s]      = |bg_cand[s*CTX_PER_SITE+:CTX_PER_SITE];
      site_ready[s]  = |ready_v[s*CTX_PER_SITE+:CTX_PER_SITE];
      site_flight[s] = disp_valid_r && (disp_r.site == SITE_W'(s));
      for (int k = 0; k < CTX_PER_SITE; k++) begin
        site_flight[s] = site_flight[s] || (flight_rt_r[s*CTX_PER_SITE+k] != '0) ||
                         (flight_bg_r[s*CTX_PER_SITE+k] != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  logic              can_load;
  logic              sel_cur;
  logic              sel_rt;
  logic              sel_bg;
  logic              load;
  logic              advance;
  logic [SITE_W-1:0] next_turn;
  logic [ CTX_W-1:0] rt_pick;
  logic [ CTX_W-1:0] bg_pick;
  logic [ CTX_W-1:0] pick;
  logic [SITE_W-1:0] pick_site;
  logic              pick_rt;

  // A real-time job dispatches another pulse only while its occupancy and the
  // nominal work it has in flight stay under Q, so a demoted job leaves at
  // most one pulse behind at nominal speed. One cycle of margin covers the
  // pick register. The rule holds for a job that wins the turn back after
  // waiting for a window as well as for the holder of the turn.
  logic              cur_room;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [RT_CNT_W+1:0] budget;
      budget = (RT_CNT_W + 2)'(occ_r[c]) + 1'b1;
      for (int k = 0; k < 3; k++) begin
        if (32'(flight_rt_r[c]) > k) begin
          budget = budget + (RT_CNT_W + 2)'(pulse_work(i_pulse[c].mode));
        end
      end
      room[c] = 32'(budget) < QUANTUM;
    end
  end

  assign cur_room = room[cur_ctx_r];

  // Real-time jobs take turns by site, lowest context first within a site
  always_comb begin
    logic found;
    logic [SITE_W-1:0] site;
    found   = 1'b0;
    rt_pick = '0;
    for (int step = 1; step <= NUM_SITES; step++) begin
      site = site_step(rt_site_r, step);
      for (int k = CTX_PER_SITE - 1; k >= 0; k--) begin
        if (!found && rt_cand[int'(site)*CTX_PER_SITE+k]) begin
          rt_pick = CTX_W'(int'(site) * CTX_PER_SITE + k);
        end
      end
      if (!found && (|rt_cand[int'(site)*CTX_PER_SITE+:CTX_PER_SITE])) begin
        found = 1'b1;
      end
    end
  end

  // Background work of the site in turn, its real-time jobs first
  always_comb begin
    logic [CTX_PER_SITE-1:0] candidates;
    logic [CTX_PER_SITE-1:0] rt_candidates;
    logic found;
    logic [LCTX_W-1:0] index;
    candidates    = '0;
    rt_candidates = '0;
    for (int k = 0; k < CTX_PER_SITE; k++) begin
      candidates[k]    = bg_cand[int'(turn_r)*CTX_PER_SITE+k];
      rt_candidates[k] = candidates[k] && i_rt[int'(turn_r)*CTX_PER_SITE+k];
    end
    found = 1'b0;
    index = '0;
    if (rt_candidates != '0) begin
      for (int k = CTX_PER_SITE - 1; k >= 0; k--) begin
        if (rt_candidates[k]) begin
          index = LCTX_W'(k);
        end
      end
    end else begin
      for (int step = 1; step <= CTX_PER_SITE; step++) begin
        if (!found && candidates[local_step(rr_r[turn_r], step)]) begin
          found = 1'b1;
          index = local_step(rr_r[turn_r], step);
        end
      end
    end
    bg_pick = CTX_W'(int'(turn_r) * CTX_PER_SITE + int'(index));
  end

  // Next site with background work, the current one last, and the sites
  // without background work that the turn passes over on its way
  logic [NUM_SITES-1:0] passed;

  always_comb begin
    logic found;
    found     = 1'b0;
    next_turn = turn_r;
    passed    = '0;
    for (int step = 1; step <= NUM_SITES; step++) begin
      if (!found && bg_any[site_step(turn_r, step)]) begin
        found     = 1'b1;
        next_turn = site_step(turn_r, step);
      end else if (!found) begin
        passed[site_step(turn_r, step)] = 1'b1;
      end
    end
  end

  // The offer register loads only while the next slot is free, so a loaded
  // pulse is taken at once and the payload never waits on a stale decision.
  assign can_load = !disp_valid_r && i_disp_ready && i_global_enable && (settle_r == '0);
  assign sel_cur  = cur_valid_r && i_rt[cur_ctx_r] && ready_v[cur_ctx_r] && cur_room;
  assign sel_rt   = !cur_valid_r && (|rt_cand);
  assign sel_bg   = bg_any[turn_r] && has_credit_r[turn_r];
  assign advance  = can_load && !sel_cur && !sel_rt && !sel_bg && (|bg_any);

  // Pick register
  // The selection is registered one cycle ahead of the load, so the job
  // table's ready flags reach the pick through a single mux instead of the
  // round-robin searches. A pick that is stale by the load cycle is dropped
  // and the fresh selection loads one cycle later. A background pick still
  // loads when a real-time job has become ready since, so real-time flags
  // that change every cycle cannot hold background work off. The real-time
  // pulse then takes the next slot by eviction.
  logic             pick_valid_r;
  logic             pick_cur_r;
  logic             pick_rt_r;
  logic [CTX_W-1:0] pick_ctx_r;
  logic             pick_cur_ok;
  logic             pick_rt_ok;
  logic             pick_bg_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_cur_r   <= 1'b0;
      pick_rt_r    <= 1'b0;
      pick_ctx_r   <= '0;
    end else begin
      pick_valid_r <= sel_cur || sel_rt || sel_bg;
      pick_cur_r   <= sel_cur;
      pick_rt_r    <= !sel_cur && sel_rt;
      pick_ctx_r   <= sel_cur ? cur_ctx_r : (sel_rt ? rt_pick : bg_pick);
    end
  end

  assign pick_cur_ok = pick_cur_r && cur_valid_r && (cur_ctx_r == pick_ctx_r) && i_rt[pick_ctx_r] &&
                       ready_v[pick_ctx_r];
  assign pick_rt_ok = pick_rt_r && !cur_valid_r && rt_cand[pick_ctx_r];
  assign pick = pick_ctx_r;
  assign pick_rt = pick_cur_r || pick_rt_r;
  assign pick_site = ctx_site(pick);
  assign pick_bg_ok = !pick_cur_r && !pick_rt_r && !sel_cur && has_credit_r[turn_r] &&
                      bg_cand[pick_ctx_r] && (pick_site == turn_r);
  assign load = can_load && pick_valid_r && (pick_cur_ok || pick_rt_ok || pick_bg_ok);

  // ---------------------------------------------------------------------------
  // Real-time waits, abandon and demotion
  // ---------------------------------------------------------------------------
  logic [NUM_CTX-1:0] rt_waiting;
  logic [NUM_CTX-1:0] due;
  logic [NUM_CTX-1:0] over;
  logic [NUM_CTX-1:0] no_room;
  logic               trigger;
  logic [  CTX_W-1:0] waiter;
  logic [  CTX_W-1:0] blocker;
  logic               over_any;
  logic [  CTX_W-1:0] over_ctx;
  logic               finish;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      rt_waiting[c] = i_rt[c] && may_borrow_r[ctx_site(CTX_W'(c))] && !mac_started_r[c] &&
          (ready_v[c] || (flight_rt_r[c] != '0));
      due[c] = rt_waiting[c] &&
               (32'(wait_r[c]) >= QUANTUM - ((flight_rt_r[c] != '0) ? LEAD_SHORT : LEAD_LONG));
      // Occupancy counts only while a pulse is in flight, so a job left
      // without room and without a pulse would never reach Q.
      no_room[c] = (is_cur[c] || ready_v[c]) && !room[c] && (flight_rt_r[c] == '0) &&
                   !(pick_valid_r && (pick_ctx_r == CTX_W'(c)));
      over[c] = i_rt[c] && rt_started_r[c] && ((32'(occ_r[c]) >= QUANTUM) || no_room[c]);
    end
  end

  // A waiting job past its limit abandons the real-time job of another site
  // that stands in front of it. The turn blocks only while its context is
  // ready. A turn whose context is not ready is given up in the next cycle,
  // and its pulses still in flight block through flight_block.
  logic [NUM_SITES-1:0] flight_block;
  logic [    CTX_W-1:0] flight_blocker[NUM_SITES];
  logic [  NUM_CTX-1:0] cur_block;
  logic [  NUM_CTX-1:0] blocked;

  always_comb begin
    for (int w = 0; w < NUM_SITES; w++) begin
      flight_block[w]   = 1'b0;
      flight_blocker[w] = '0;
      for (int b = NUM_CTX - 1; b >= 0; b--) begin
        if ((flight_rt_r[b] != '0) && (ctx_site(CTX_W'(b)) != SITE_W'(w))) begin
          flight_block[w]   = 1'b1;
          flight_blocker[w] = CTX_W'(b);
        end
      end
    end
  end

  always_comb begin
    trigger = 1'b0;
    waiter  = '0;
    blocker = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      cur_block[c] = cur_valid_r && ready_v[cur_ctx_r] && !is_cur[c] &&
          (ctx_site(cur_ctx_r) != ctx_site(CTX_W'(c)));
      blocked[c] = cur_block[c] || flight_block[ctx_site(CTX_W'(c))];
      if (due[c] && blocked[c]) begin
        trigger = 1'b1;
        waiter  = CTX_W'(c);
        blocker = cur_block[c] ? cur_ctx_r : flight_blocker[ctx_site(CTX_W'(c))];
      end
    end
  end

  always_comb begin
    over_any = 1'b0;
    over_ctx = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (over[c]) begin
        over_any = 1'b1;
        over_ctx = CTX_W'(c);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next-slot eviction
  // ---------------------------------------------------------------------------
  // A background pulse waiting in the next slot would hold a real-time pulse
  // back by a whole pulse. It has not started, so it is abandoned and rerun,
  // unless its context also owns the running pulse, which would be lost too.
  logic             next_valid_r;
  logic             next_rt_r;
  logic [CTX_W-1:0] next_ctx_r;
  logic             evict_wait_r;
  logic             rt_wants_slot;
  logic             evict;

  assign rt_wants_slot = (sel_cur || sel_rt) && i_global_enable;
  assign evict = rt_wants_slot && !disp_valid_r && !i_disp_ready && next_valid_r && !next_rt_r &&
                 !evict_wait_r && !trigger &&
                 ((32'(flight_rt_r[next_ctx_r]) + 32'(flight_bg_r[next_ctx_r])) == 1) &&
                 !(sel_cur && (cur_ctx_r == next_ctx_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      next_rt_r    <= 1'b0;
      next_ctx_r   <= '0;
      evict_wait_r <= 1'b0;
    end else begin
      if (disp_valid_r && i_disp_ready) begin
        next_valid_r <= 1'b1;
        next_rt_r    <= disp_r.rt;
        next_ctx_r   <= disp_r.ctx;
      end else if (i_disp_ready || (i_abandon_valid && (i_abandon_ctx == next_ctx_r)) ||
                   (i_withdrawn_valid && (i_withdrawn_ctx == next_ctx_r))) begin
        next_valid_r <= 1'b0;
      end
      if (evict) begin
        evict_wait_r <= 1'b1;
      end else if (i_disp_ready) begin
        evict_wait_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stalled background pulse
  // ---------------------------------------------------------------------------
  // A background pulse stalled on its fills reaches no preemption point, so a
  // real-time pulse waiting behind it is held for the whole fill. Once it has
  // waited HOLD_MAX cycles the background context is rewound. The count runs
  // on while the waiting job changes, so a waiter that takes over after an
  // abandon does not start a fresh limit behind the same pulse.
  // Each group end of the running pulse restarts the count and blocks a rewind
  // in the cycle that reports it. The real-time pulse may need more than
  // HOLD_MAX cycles to be dispatched and loaded (a W = 128 window behind an
  // eviction), and a rewind then would drop a pulse that is preempted in time.
  logic              bg_running;
  logic              rt_held;
  logic              stall_drop;
  logic [HOLD_W-1:0] hold_r;

  always_comb begin
    bg_running = i_occ_valid && (flight_rt_r[i_occ_ctx] == '0) &&
                 !(i_abandon_valid && (i_abandon_ctx == i_occ_ctx));
    rt_held = next_valid_r && next_rt_r && (next_ctx_r != i_occ_ctx);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (rt_waiting[c] && (CTX_W'(c) != i_occ_ctx) && i_global_enable) begin
        rt_held = 1'b1;
      end
    end
    rt_held = rt_held && bg_running;
  end

  assign stall_drop = rt_held && (32'(hold_r) >= HOLD_MAX) && !trigger && !evict && !i_boundary;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else if (!rt_held || stall_drop || i_boundary) begin
      hold_r <= '0;
    end else if (32'(hold_r) < HOLD_MAX) begin
      hold_r <= hold_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Next-slot withdraw
  // ---------------------------------------------------------------------------
  // A background pulse in the next slot whose context has another pulse in
  // the correlator cannot be evicted by an abandon, which would drop the
  // running or suspended pulse too. The correlator withdraws it alone and
  // reports it, and its context offers it again. The context is kept from
  // the pick until the job table has stepped back, because its offer still
  // names the pulse after the withdrawn one. The report also clears the copy
  // of the next slot, because the released slot may keep the correlator from
  // taking a dispatch for a few cycles, and an eviction decided on the stale
  // copy would abandon the running pulse of the context.
  localparam int unsigned WITHDRAW_TURN = 3;

  logic             withdraw;
  logic             withdraw_valid_r;
  logic [CTX_W-1:0] withdraw_ctx_r;
  logic [      1:0] withdraw_wait_r;

  assign withdraw = rt_wants_slot && !disp_valid_r && !i_disp_ready && next_valid_r &&
                    !next_rt_r && !evict_wait_r && (withdraw_wait_r == '0) && !trigger &&
                    !stall_drop &&
                    ((32'(flight_rt_r[next_ctx_r]) + 32'(flight_bg_r[next_ctx_r])) > 1) &&
                    !(sel_cur && (cur_ctx_r == next_ctx_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      withdraw_valid_r <= 1'b0;
      withdraw_ctx_r   <= '0;
      withdraw_wait_r  <= '0;
    end else begin
      withdraw_valid_r <= withdraw;
      if (withdraw) begin
        withdraw_ctx_r  <= next_ctx_r;
        withdraw_wait_r <= 2'(WITHDRAW_TURN);
      end else if (withdraw_wait_r != '0) begin
        withdraw_wait_r <= withdraw_wait_r - 1'b1;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      withdraw_mask[c] = (withdraw_wait_r != '0) && (withdraw_ctx_r == CTX_W'(c));
    end
  end

  assign o_withdraw_valid = withdraw_valid_r;
  assign o_withdraw_ctx   = withdraw_ctx_r;

  // Work of the pulse that the correlator reports withdrawn
  // The mode comes with the report, because the context's offer may already
  // name the first pulse of its next job, which can be in the other mode.
  pending_t withdrawn_work;

  assign withdrawn_work = pulse_work(i_withdrawn_mode);

  // Rewind and demote strobes
  // Both are registered, so the job table acts on them one cycle after the
  // decision. A context picked in that cycle is still caught, because the job
  // table holds its abandon until the pick and the offer have passed.
  logic             rewind_valid_r;
  logic [CTX_W-1:0] rewind_ctx_r;
  logic             demote_valid_r;
  logic [CTX_W-1:0] demote_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rewind_valid_r <= 1'b0;
      demote_valid_r <= 1'b0;
    end else begin
      rewind_valid_r <= trigger || evict || stall_drop;
      demote_valid_r <= trigger || over_any;
    end
  end

  always_ff @(posedge i_clk) begin
    rewind_ctx_r <= trigger ? blocker : (evict ? next_ctx_r : i_occ_ctx);
    demote_ctx_r <= trigger ? blocker : over_ctx;
  end

  assign o_rewind_valid = rewind_valid_r;
  assign o_rewind_ctx   = rewind_ctx_r;
  assign o_demote_valid = demote_valid_r;
  assign o_demote_ctx   = demote_ctx_r;

  // ---------------------------------------------------------------------------
  // Switch cycles
  // ---------------------------------------------------------------------------
  // Admission leaves no room for a switch per pulse, so the first SWITCH_MAX
  // cycles that a pulse occupies the correlator before its first MAC cycle
  // are kept out of real-time occupancy. They are still charged to the site.
  // A pulse enters after an idle cycle, after the last MAC cycle of the
  // pulse before it, or in place of a pulse of another context.
  localparam int unsigned SWITCH_CNT_W = $clog2(SWITCH_MAX + 1);

  logic                    occ_seen_r;
  logic                    occ_last_r;
  logic [       CTX_W-1:0] occ_ctx_r;
  logic                    switch_on_r;
  logic [SWITCH_CNT_W-1:0] switch_count_r;
  logic                    pulse_entered;
  logic                    switch_cycle;
  logic [SWITCH_CNT_W-1:0] switch_count;
  logic                    switch_free;

  assign pulse_entered = !occ_seen_r || occ_last_r || (i_occ_ctx != occ_ctx_r);
  assign switch_cycle  = i_occ_valid && !i_start_valid && (pulse_entered || switch_on_r);
  assign switch_count  = pulse_entered ? '0 : switch_count_r;
  assign switch_free   = switch_cycle && (32'(switch_count) < SWITCH_MAX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_seen_r     <= 1'b0;
      occ_last_r     <= 1'b0;
      occ_ctx_r      <= '0;
      switch_on_r    <= 1'b0;
      switch_count_r <= '0;
    end else begin
      occ_seen_r  <= i_occ_valid;
      occ_last_r  <= i_end_valid;
      occ_ctx_r   <= i_occ_ctx;
      switch_on_r <= switch_cycle;
      if (!switch_cycle) begin
        switch_count_r <= '0;
      end else if (32'(switch_count) < SWITCH_MAX) begin
        switch_count_r <= switch_count + 1'b1;
      end else begin
        switch_count_r <= switch_count;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_comb begin
    cur_valid_nxt   = cur_valid_r;
    cur_ctx_nxt     = cur_ctx_r;
    rt_site_nxt     = rt_site_r;
    turn_nxt        = turn_r;
    settle_nxt      = (settle_r != '0) ? settle_r - 1'b1 : settle_r;
    rr_nxt          = rr_r;
    flight_rt_nxt   = flight_rt_r;
    flight_bg_nxt   = flight_bg_r;
    rt_started_nxt  = rt_started_r;
    rt_closed_nxt   = rt_closed_r;
    mac_started_nxt = mac_started_r;
    occ_nxt         = occ_r;
    finish          = 1'b0;

    // Job boundaries
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_job_end[c]) begin
        rt_started_nxt[c]  = 1'b0;
        rt_closed_nxt[c]   = 1'b0;
        mac_started_nxt[c] = 1'b0;
        occ_nxt[c]         = '0;
        if (is_cur[c]) begin
          cur_valid_nxt = 1'b0;
          finish        = 1'b1;
        end
      end
    end

    // Pulse ends, real-time pulses first within a context
    if (i_end_valid) begin
      if (flight_rt_r[i_end_ctx] != '0) begin
        flight_rt_nxt[i_end_ctx] = flight_rt_r[i_end_ctx] - 1'b1;
        if ((flight_rt_r[i_end_ctx] == FLIGHT_W'(1)) && rt_closed_r[i_end_ctx]) begin
          finish = 1'b1;
        end
      end else if (flight_bg_r[i_end_ctx] != '0) begin
        flight_bg_nxt[i_end_ctx] = flight_bg_r[i_end_ctx] - 1'b1;
      end
    end

    // First MAC cycle of a real-time job
    if (i_start_valid && rt_started_r[i_start_ctx] && i_rt[i_start_ctx]) begin
      mac_started_nxt[i_start_ctx] = 1'b1;
    end

    // Real-time occupancy
    if (i_occ_valid && !switch_free && rt_started_r[i_occ_ctx] && i_rt[i_occ_ctx] &&
        (32'(occ_r[i_occ_ctx]) < QUANTUM)) begin
      occ_nxt[i_occ_ctx] = occ_r[i_occ_ctx] + 1'b1;
    end

    // The turn is held only while its job has a pulse to run, so a job that
    // waits for its next window lets another site's real-time job in. A job
    // that ended in the cycle of its pick leaves a context that is no longer
    // real-time, and gives the turn up too.
    if (cur_valid_r && (!ready_v[cur_ctx_r] || !i_rt[cur_ctx_r])) begin
      cur_valid_nxt = 1'b0;
    end

    // Dispatch
    if (load) begin
      if (pick_rt) begin
        flight_rt_nxt[pick]  = flight_rt_nxt[pick] + 1'b1;
        rt_started_nxt[pick] = 1'b1;
        rt_closed_nxt[pick]  = i_last[pick];
        if (pick_rt_r) begin
          rt_site_nxt   = pick_site;
          cur_ctx_nxt   = pick;
          cur_valid_nxt = !i_last[pick];
        end else if (i_last[pick]) begin
          cur_valid_nxt = 1'b0;
        end
      end else begin
        flight_bg_nxt[pick] = flight_bg_nxt[pick] + 1'b1;
        rr_nxt[pick_site]   = LCTX_W'(32'(pick) & (CTX_PER_SITE - 1));
      end
    end

    // Turn change, credit is added below
    if (advance) begin
      turn_nxt   = next_turn;
      settle_nxt = 2'(SETTLE);
    end

    // A withdrawn pulse has left the correlator unstarted
    if (i_withdrawn_valid && (flight_bg_nxt[i_withdrawn_ctx] != '0)) begin
      flight_bg_nxt[i_withdrawn_ctx] = flight_bg_nxt[i_withdrawn_ctx] - 1'b1;
    end

    // Abandoned contexts hold no pulse in the correlator
    if (i_abandon_valid) begin
      flight_rt_nxt[i_abandon_ctx] = '0;
      flight_bg_nxt[i_abandon_ctx] = '0;
    end

    // Abandon of a blocking job, the waiter goes next
    if (trigger) begin
      flight_rt_nxt[blocker] = '0;
      flight_bg_nxt[blocker] = '0;
      finish                 = 1'b1;
      if (!cur_valid_r || is_cur[blocker]) begin
        cur_valid_nxt = 1'b1;
        cur_ctx_nxt   = waiter;
        rt_site_nxt   = ctx_site(waiter);
      end
    end else if (over_any) begin
      rt_closed_nxt[over_ctx] = 1'b1;
      if (is_cur[over_ctx]) begin
        cur_valid_nxt = 1'b0;
      end
    end

    // Waits restart whenever a real-time job ahead finishes. Cycles with
    // dispatch disabled are not counted, because no job could be switched in.
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!rt_waiting[c] || finish || i_job_end[c]) begin
        wait_nxt[c] = '0;
      end else if (i_global_enable && (32'(wait_r[c]) < QUANTUM)) begin
        wait_nxt[c] = wait_r[c] + 1'b1;
      end else begin
        wait_nxt[c] = wait_r[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Deficits
  // ---------------------------------------------------------------------------
  // Projected deficit, less the work dispatched and not yet charged
  deficit_t                 projected    [NUM_SITES];
  logic                     passed_light;
  logic     [NUM_SITES-1:0] owed_r;
  logic     [NUM_SITES-1:0] owed_nxt;
  logic     [NUM_SITES-1:0] owed_set;

  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      projected[s] = deficit_r[s] - $signed({{(DEFICIT_W - PENDING_W) {1'b0}}, pending_r[s]});
    end
  end

  // A final abandon drops pulses of an aborted job, which never run again.
  // Their work stays pending and is charged one cycle at a time while the
  // site has no pulse in flight, as if they still ran, so neither a cleared
  // pending count nor a visit to a site in debt gives the site their credit.
  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      owed_set[s] = i_abandon_valid && i_abandon_final && (ctx_site(i_abandon_ctx) == SITE_W'(s)) &&
          ((flight_rt_r[i_abandon_ctx] != '0) || (flight_bg_r[i_abandon_ctx] != '0));
    end
  end

  // The turn leaves a site that has work but a credit below one pulse
  assign passed_light = bg_any[turn_r] && (32'(credit_of(i_weight[turn_r])) < PULSE_WORK_EXH);

  // Every occupied cycle is charged to the site of its context. The projected
  // deficit subtracts the work dispatched and not yet charged, so the next
  // pulse is chosen before the running one ends.
  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      logic     charge;
      logic     owed_cycle;
      logic     spend;
      logic     capped;
      deficit_t value;
      pending_t add;
      pending_t refund;
      charge = i_occ_valid && (ctx_site(i_occ_ctx) == SITE_W'(s));
      owed_cycle = owed_r[s] && !site_flight[s] && (pending_r[s] != '0);
      spend = charge || owed_cycle;
      add = (load && (pick_site == SITE_W'(s))) ? pulse_work(i_pulse[pick].mode) : '0;
      refund = (i_withdrawn_valid && (ctx_site(i_withdrawn_ctx) == SITE_W'(s))) ? withdrawn_work :
          '0;

      // A visit never leaves more than one credit, so a site that is visited
      // again while the others are idle does not bank credit ahead of them.
      // A turn that passes over a site whose credit is below a pulse can come
      // back while the last pulse of s is still uncharged, so that visit tests
      // the projected deficit and keeps the credit the pulse is about to use.
      capped = (passed_light && (turn_r != SITE_W'(s))) ? (projected[s] > 0) : (deficit_r[s] > 0);
      value = deficit_r[s];
      if (advance && (next_turn == SITE_W'(s))) begin
        value = capped ? credit_of(i_weight[s]) : value + credit_of(i_weight[s]);
      end

      // A site passed over is repaid one credit, up to a deficit of zero, so
      // that a site whose only work is real-time comes back above the
      // borrowing limit without a visit of its own.
      if (advance && passed[s] && (value < 0)) begin
        value = (value + credit_of(i_weight[s]) > 0) ? '0 : value + credit_of(i_weight[s]);
      end
      if (spend && (deficit_r[s] != DEFICIT_MIN)) begin
        value = value - 1'b1;
      end
      if (!site_ready[s] && !site_flight[s] && (value > 0)) begin
        value = '0;
      end
      deficit_nxt[s] = value;

      pending_nxt[s] = pending_r[s] + add;
      if (spend && (pending_r[s] != '0)) begin
        pending_nxt[s] = pending_nxt[s] - 1'b1;
      end
      // A withdrawn pulse is never charged
      pending_nxt[s] = (pending_nxt[s] > refund) ? pending_nxt[s] - refund : '0;
      if (!site_flight[s] && (add == '0) && !owed_r[s]) begin
        pending_nxt[s] = '0;
      end
      owed_nxt[s] = owed_set[s] || (owed_r[s] && (pending_nxt[s] != '0));
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r        <= SITE_W'(NUM_SITES - 1);
      rt_site_r     <= SITE_W'(NUM_SITES - 1);
      settle_r      <= '0;
      cur_valid_r   <= 1'b0;
      cur_ctx_r     <= '0;
      rt_started_r  <= '0;
      rt_closed_r   <= '0;
      mac_started_r <= '0;
      has_credit_r  <= '0;
      may_borrow_r  <= '0;
      owed_r        <= '0;
      disp_valid_r  <= 1'b0;
      for (int s = 0; s < NUM_SITES; s++) begin
        deficit_r[s] <= '0;
        pending_r[s] <= '0;
        rr_r[s]      <= LCTX_W'(CTX_PER_SITE - 1);
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        flight_rt_r[c] <= '0;
        flight_bg_r[c] <= '0;
        wait_r[c]      <= '0;
        occ_r[c]       <= '0;
      end
    end else begin
      turn_r        <= turn_nxt;
      rt_site_r     <= rt_site_nxt;
      settle_r      <= settle_nxt;
      cur_valid_r   <= cur_valid_nxt;
      cur_ctx_r     <= cur_ctx_nxt;
      rt_started_r  <= rt_started_nxt;
      rt_closed_r   <= rt_closed_nxt;
      mac_started_r <= mac_started_nxt;
      owed_r        <= owed_nxt;
      if (load) begin
        disp_valid_r <= 1'b1;
      end else if (i_disp_ready) begin
        disp_valid_r <= 1'b0;
      end
      for (int s = 0; s < NUM_SITES; s++) begin
        deficit_r[s] <= deficit_nxt[s];
        pending_r[s] <= pending_nxt[s];
        rr_r[s] <= rr_nxt[s];
        // An idle site is clamped in this cycle, so it has no credit next cycle
        has_credit_r[s] <= (projected[s] > 0) && (site_ready[s] || site_flight[s]);
        may_borrow_r[s] <= projected[s] > BORROW_LIMIT;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        flight_rt_r[c] <= flight_rt_nxt[c];
        flight_bg_r[c] <= flight_bg_nxt[c];
        wait_r[c]      <= wait_nxt[c];
        occ_r[c]       <= occ_nxt[c];
      end
    end
  end

  // Cleared in reset, so that the offered context is known from the first cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_r <= '0;
    end else if (load) begin
      disp_r    <= i_pulse[pick];
      disp_r.rt <= pick_rt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_pick_valid  = load;
  assign o_pick_ctx    = pick;
  assign o_offer_valid = disp_valid_r;
  assign o_offer_ctx   = disp_r.ctx;
  assign o_disp_valid  = disp_valid_r;
  assign o_disp        = disp_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned WAIT_W = 24;

  logic        [WAIT_W-1:0] wait_work_r   [NUM_SITES];
  int unsigned              credit_sum;
  logic                     rt_turn_stuck;

  assign rt_turn_stuck = cur_valid_r && i_rt[cur_ctx_r] && rt_started_r[cur_ctx_r] && !cur_room &&
                         (flight_rt_r[cur_ctx_r] == '0) && !(pick_valid_r && pick_cur_r);

  // Work dispatched to other sites between two turns of a backlogged site,
  // counted at nominal pulse work so that cache stalls do not stretch it.
  // A withdraw reported in a load cycle is refunded in that cycle.
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SITES; s++) begin
      logic [WAIT_W:0] work;
      work = {1'b0, wait_work_r[s]};
      if (load) begin
        work = work + (WAIT_W + 1)'(pulse_work(i_pulse[pick].mode));
      end
      if (i_withdrawn_valid && (ctx_site(i_withdrawn_ctx) != SITE_W'(s))) begin
        work = (work > (WAIT_W + 1)'(withdrawn_work)) ? work - (WAIT_W + 1)'(withdrawn_work) : '0;
      end
      if (!i_rst_n || !bg_any[s] || (advance && (next_turn == SITE_W'(s))) ||
          (load && (pick_site == SITE_W'(s)))) begin
        wait_work_r[s] <= '0;
      end else begin
        wait_work_r[s] <= WAIT_W'(work);
      end
    end
  end

  always_comb begin
    credit_sum = 0;
    for (int s = 0; s < NUM_SITES; s++) begin
      credit_sum += int'(credit_of(i_weight[s])) + PULSE_WORK_EXH;
    end
  end

  a_offer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_disp_valid && !i_disp_ready |=> o_disp_valid && $stable(
      o_disp
  ));

  a_load_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !disp_valid_r && i_disp_ready);

  a_no_dispatch_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> i_global_enable);

  a_no_dispatch_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !i_site_rst[ctx_site(
      pick
  )] && i_ready[pick]);

  a_bg_needs_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && !pick_rt |-> has_credit_r[ctx_site(
      pick
  )] && ctx_site(
      pick
  ) == turn_r);

  a_rt_within_borrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && pick_rt_r |-> may_borrow_r[ctx_site(
      pick
  )]);

  a_turn_on_exhaustion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   advance |-> !(bg_any[turn_r] && has_credit_r[turn_r]));

  // The debt limit of a site follows from a_rt_within_borrow and this rule at
  // nominal pulse work. Stall and recompute cycles are charged too, so the
  // limit itself is proved on the formal harness and not asserted here.
  a_rt_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && pick_cur_r |-> 32'(occ_r[pick]) < QUANTUM);

  a_cur_is_rt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && pick_cur_r |-> i_rt[cur_ctx_r]);

  a_turn_needs_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cur_valid_r && !ready_v[cur_ctx_r] && !trigger |=> !cur_valid_r);

  // The real-time turn is never held for long without room and without a pulse
  a_rt_turn_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rt_turn_stuck ##1 rt_turn_stuck ##1 rt_turn_stuck |=> !rt_turn_stuck);

  a_one_abandon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trigger |-> blocker != waiter);

  // Only a ready job or one with real-time pulses in flight is abandoned
  a_blocker_holds_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   trigger |-> ready_v[blocker] || (flight_rt_r[blocker] != '0));

  // The job table steps back before the withdrawn context can be picked
  a_withdraw_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_withdrawn_valid |-> !(load && (pick == i_withdrawn_ctx)));

  a_withdraw_background :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   withdraw |-> !evict && !trigger && !stall_drop && !next_rt_r);

  a_rt_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && pick_rt_r |-> room[pick_ctx_r]);

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_site_check
    // A visit made while work is uncharged adds the credit on top of it
    a_deficit_upper :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) deficit_r[s] <= $signed(
        DEFICIT_W'(CREDIT_UNIT * 255 + 16 * PULSE_WORK_EXH)
    ));

    a_visit_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     advance && (next_turn == SITE_W'(s)) |-> deficit_nxt[s] - $signed(
        {{(DEFICIT_W - PENDING_W) {1'b0}}, pending_r[s]}
    ) <= credit_of(
        i_weight[s]
    ));

    // The backlogged-site wait bound with every other site allowed to borrow
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     32'(wait_work_r[s]) <= credit_sum - (int'(credit_of(
        i_weight[s]
    )) + PULSE_WORK_EXH) + (NUM_SITES - 1) * (2 * QUANTUM + PULSE_WORK_EXH));
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_check
    a_flight_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     32'(flight_rt_r[c]) + 32'(flight_bg_r[c]) <= 3);

    a_rt_after_bg :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     load && pick_rt && pick == CTX_W'(c) |-> flight_bg_r[c] == '0);

    a_wait_enabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !i_global_enable |-> (wait_nxt[c] == '0) || (wait_nxt[c] == wait_r[c]));

    a_rt_wait_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     rt_waiting[c] && blocked[c] |-> 32'(wait_r[c]) < QUANTUM);
  end
`endif

endmodule
