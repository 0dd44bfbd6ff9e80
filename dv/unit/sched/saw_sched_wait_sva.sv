// =============================================================================
// saw_sched_wait_sva.sv : wait bound and deficit checks bound to saw_sched
// =============================================================================

module saw_sched_wait_sva
  import saw_pkg::*;
#(
    parameter int unsigned DEFICIT_W = 20,
    parameter int unsigned PENDING_W = 16,
    parameter int unsigned RT_CNT_W  = $clog2(QUANTUM + 1),
    parameter int unsigned LOW_MIN   = 2
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_global_enable,
    input logic        [          7:0] i_weight         [NUM_SITES],
    input logic        [NUM_SITES-1:0] i_site_rst,
    input logic        [  NUM_CTX-1:0] i_ready,
    input logic        [  NUM_CTX-1:0] i_rt,
    input logic        [  NUM_CTX-1:0] i_job_end,
    input logic                        i_abandon_valid,
    input logic        [    CTX_W-1:0] i_abandon_ctx,
    input logic                        i_abandon_final,
    input logic                        o_pick_valid,
    input logic        [    CTX_W-1:0] o_pick_ctx,
    input logic                        o_offer_valid,
    input logic        [    CTX_W-1:0] o_offer_ctx,
    input logic                        o_demote_valid,
    input logic        [    CTX_W-1:0] o_demote_ctx,
    input logic                        o_rewind_valid,
    input logic        [    CTX_W-1:0] o_rewind_ctx,
    input logic                        o_withdraw_valid,
    input logic                        o_disp_valid,
    input logic                        i_disp_ready,
    input pulse_t                      o_disp,
    input logic                        i_occ_valid,
    input logic        [    CTX_W-1:0] i_occ_ctx,
    input logic                        i_start_valid,
    input logic        [    CTX_W-1:0] i_start_ctx,
    input logic                        i_end_valid,
    input logic        [    CTX_W-1:0] i_end_ctx,
    input logic                        i_boundary,
    input logic                        i_withdrawn_valid,
    input logic        [    CTX_W-1:0] i_withdrawn_ctx,
    input logic signed [DEFICIT_W-1:0] deficit_r        [NUM_SITES],
    input logic        [PENDING_W-1:0] pending_r        [NUM_SITES],
    input logic        [   LCTX_W-1:0] rr_r             [NUM_SITES],
    input logic        [   SITE_W-1:0] turn_r,
    input logic        [          1:0] settle_r,
    input logic                        cur_valid_r,
    input logic        [          1:0] flight_rt_r      [  NUM_CTX],
    input logic        [          1:0] flight_bg_r      [  NUM_CTX],
    input logic        [ RT_CNT_W-1:0] occ_r            [  NUM_CTX],
    input logic        [ RT_CNT_W-1:0] wait_r           [  NUM_CTX]
);

  localparam int unsigned WAIT_W = 24;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned WEIGHT_MIN = (PULSE_WORK_EXH + CREDIT_UNIT - 1) / CREDIT_UNIT;

  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [SITE_W-1:0] site_t;
  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic signed [DEFICIT_W:0] wide_t;

  function automatic int unsigned work_of(input mode_e mode);
    return (mode == MODE_COARSE_FINE) ? PULSE_WORK_CF : PULSE_WORK_EXH;
  endfunction

  function automatic int unsigned credit_of(input logic [7:0] weight);
    return CREDIT_UNIT * ((weight == '0) ? 1 : 32'(weight));
  endfunction

  // Visits a site with a debt just under one pulse needs to reach credit
  function automatic int unsigned visits_of(input logic [7:0] weight);
    int unsigned visits;
    visits = 1;
    while (visits * credit_of(
        weight
    ) < PULSE_WORK_EXH) begin
      visits++;
    end
    return visits;
  endfunction

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The formal harness assumes these of saw_ctx. A ready flag that drops
  // alone, without its pick and while another context of its site stays
  // ready, stays low for LOW_MIN cycles, a rewound context is not ready
  // until its abandon, and a job ends only once its pulses have left the
  // correlator. An abandon follows a rewind, or is final and ends an aborted
  // job, which the formal harness never has. It assumes of saw_xcor that a
  // group end is reported only in an occupied cycle. The harness keeps a
  // rewound context idle in the cycle of its abandon and lets it become ready
  // right after. The testbench brings the context back for the abandon cycle
  // and drops it again while the correlator drains, so those cycles are not
  // checked.
  logic        [NUM_CTX-1:0] ready_r;
  logic        [NUM_CTX-1:0] picked_r;
  logic        [NUM_CTX-1:0] job_picked_r;
  logic        [NUM_CTX-1:0] rewound_r;
  logic        [NUM_CTX-1:0] named_r;
  logic        [NUM_CTX-1:0] abandoned_r;
  logic        [NUM_CTX-1:0] lone_drop;
  logic        [NUM_CTX-1:0] ready_drop_bad;
  int unsigned               low_r             [NUM_CTX];
  logic        [NUM_CTX-1:0] rewound_ready_bad;
  int unsigned               in_corr_r         [NUM_CTX];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r      <= '0;
      picked_r     <= '0;
      job_picked_r <= '0;
      rewound_r    <= '0;
      named_r      <= '0;
      abandoned_r  <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        in_corr_r[c] <= 0;
        low_r[c]     <= 0;
      end
    end else begin
      ready_r <= i_ready;
      for (int c = 0; c < NUM_CTX; c++) begin
        int unsigned count;
        picked_r[c] <= o_pick_valid && (o_pick_ctx == ctx_t'(c));
        abandoned_r[c] <= i_abandon_valid && (i_abandon_ctx == ctx_t'(c));
        named_r[c] <= (o_pick_valid && (o_pick_ctx == ctx_t'(c)))
                      || (o_offer_valid && (o_offer_ctx == ctx_t'(c)));
        if (i_job_end[c]) begin
          job_picked_r[c] <= 1'b0;
        end else if (o_pick_valid && (o_pick_ctx == ctx_t'(c))) begin
          job_picked_r[c] <= 1'b1;
        end
        if (o_rewind_valid && (o_rewind_ctx == ctx_t'(c))) begin
          rewound_r[c] <= 1'b1;
        end else if (i_abandon_valid && (i_abandon_ctx == ctx_t'(c))) begin
          rewound_r[c] <= 1'b0;
        end
        count = in_corr_r[c];
        if (o_disp_valid && i_disp_ready && (o_disp.ctx == ctx_t'(c))) begin
          count++;
        end
        if (i_end_valid && (i_end_ctx == ctx_t'(c)) && (count != 0)) begin
          count--;
        end
        if (i_withdrawn_valid && (i_withdrawn_ctx == ctx_t'(c)) && (count != 0)) begin
          count--;
        end
        if (i_abandon_valid && (i_abandon_ctx == ctx_t'(c))) begin
          count = 0;
        end
        in_corr_r[c] <= count;
        if (lone_drop[c]) begin
          low_r[c] <= 1;
        end else if ((low_r[c] != 0) && (low_r[c] < LOW_MIN)) begin
          low_r[c] <= low_r[c] + 1;
        end else begin
          low_r[c] <= 0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      lone_drop[c] = 1'b0;
      if (ready_r[c] && !picked_r[c] && !rewound_r[c] && !abandoned_r[c] && !i_ready[c]) begin
        for (int k = 0; k < NUM_CTX; k++) begin
          if ((k != c) && (ctx_site(ctx_t'(k)) == ctx_site(ctx_t'(c))) && i_ready[k]) begin
            lone_drop[c] = 1'b1;
          end
        end
      end
      ready_drop_bad[c] = (low_r[c] != 0) && (low_r[c] < LOW_MIN) && i_ready[c];
      rewound_ready_bad[c] = rewound_r[c] && i_ready[c]
                             && !(i_abandon_valid && (i_abandon_ctx == ctx_t'(c)));
    end
  end

  a_env_ready_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_drop_bad == '0)
  else
    $error(
        "ready rose within %0d cycles of dropping alone: now %b picked %b rewound %b",
        LOW_MIN,
        i_ready,
        picked_r,
        rewound_r
    );

  a_env_rewound_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rewound_ready_bad == '0);

  a_env_abandon_rewound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_abandon_valid |-> (rewound_r[i_abandon_ctx] || i_abandon_final)
                                       && !named_r[i_abandon_ctx]);

  a_env_boundary_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_boundary |-> i_occ_valid);

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_env
    a_env_job_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_job_end[c] |-> job_picked_r[c] && (in_corr_r[c] == 0)
                                      && !(o_pick_valid && (o_pick_ctx == ctx_t'(c)))
                                      && !(o_disp_valid && (o_disp.ctx == ctx_t'(c))));

    a_env_demote :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_demote_valid && (o_demote_ctx == ctx_t'(c)) && !i_job_end[c]
                     |=> !i_rt[c]);
  end

  // ---------------------------------------------------------------------------
  // Correlator contents
  // ---------------------------------------------------------------------------
  // Pulses taken by the correlator wait in order until they start. The
  // running pulse has the nominal work of its mode less its occupied cycles.
  ctx_t        queue_ctx_r   [    SLOTS];
  int unsigned queue_work_r  [    SLOTS];
  int unsigned queue_count_r;
  logic        run_valid_r;
  ctx_t        run_ctx_r;
  int unsigned run_left_r;
  int unsigned run_left;
  logic        run_valid;
  logic        over_nominal;
  int unsigned held_work     [NUM_SITES];
  int unsigned held_count    [  NUM_CTX];
  logic        queue_turn;

  assign run_valid = i_start_valid || run_valid_r;
  assign run_left = i_start_valid ? queue_work_r[0] : run_left_r;

  // Occupancy beyond the nominal work, a stall, a switch or a recompute
  assign over_nominal = (i_occ_valid
                         && (!run_valid || (run_left == 0)
                             || (ctx_t'(i_start_valid ? queue_ctx_r[0] : run_ctx_r) != i_occ_ctx)))
                        || (i_start_valid && ((queue_count_r == 0) || (i_start_ctx != queue_ctx_r[0])));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= 0;
      run_valid_r   <= 1'b0;
      run_ctx_r     <= '0;
      run_left_r    <= 0;
    end else begin
      int unsigned count;
      count = queue_count_r;
      if (i_start_valid && (count != 0)) begin
        run_valid_r <= 1'b1;
        run_ctx_r   <= queue_ctx_r[0];
        run_left_r  <= queue_work_r[0] - 32'(i_occ_valid);
        for (int n = 0; n < SLOTS - 1; n++) begin
          queue_ctx_r[n]  <= queue_ctx_r[n+1];
          queue_work_r[n] <= queue_work_r[n+1];
        end
        count--;
      end else if (run_valid_r && i_occ_valid && (run_left_r != 0)) begin
        run_left_r <= run_left_r - 1;
      end
      if (i_end_valid) begin
        run_valid_r <= 1'b0;
      end
      if (o_disp_valid && i_disp_ready && (count < SLOTS)) begin
        queue_ctx_r[count]  <= o_disp.ctx;
        queue_work_r[count] <= work_of(o_disp.mode);
        count++;
      end
      queue_count_r <= count;
    end
  end

  always_comb begin
    queue_turn = 1'b1;
    for (int s = 0; s < NUM_SITES; s++) begin
      held_work[s] = 0;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      held_count[c] = 0;
    end
    if (o_disp_valid) begin
      held_work[o_disp.site] += work_of(o_disp.mode);
      held_count[o_disp.ctx] += 1;
      queue_turn = o_disp.site == turn_r;
    end
    for (int n = 0; n < SLOTS; n++) begin
      if ((n < queue_count_r) && !((n == 0) && i_start_valid)) begin
        held_work[ctx_site(queue_ctx_r[n])] += queue_work_r[n];
        held_count[queue_ctx_r[n]] += 1;
        queue_turn = queue_turn && (ctx_site(queue_ctx_r[n]) == turn_r);
      end
    end
    if (run_valid) begin
      held_work[ctx_site(i_start_valid?queue_ctx_r[0] : run_ctx_r)] += run_left;
      held_count[i_start_valid?queue_ctx_r[0] : run_ctx_r] += 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Conditions of the proofs
  // ---------------------------------------------------------------------------
  // The wait bound needs the weights to hold still. The credit cap and the
  // invariants of the induction also need every credit to cover an
  // exhaustive pulse, and background work only, at nominal speed, with no
  // load or switch gaps between pulses, which a cleared nominal_r records.
  logic  [7:0] weight_r     [NUM_SITES];
  logic        weights_held;
  logic        weights_ok;
  logic        borrow_r;
  logic        nominal_r;
  logic        capped_r;
  logic        in_flight;
  logic        all_idle;
  wide_t       excess_r     [NUM_SITES];

  always_comb begin
    weights_held = i_global_enable && (i_site_rst == '0);
    weights_ok   = 1'b1;
    in_flight    = o_disp_valid;
    for (int s = 0; s < NUM_SITES; s++) begin
      weights_held = weights_held && (i_weight[s] == weight_r[s]);
      weights_ok   = weights_ok && (32'(i_weight[s]) >= WEIGHT_MIN);
    end
    weights_ok = weights_ok && weights_held;
    for (int c = 0; c < NUM_CTX; c++) begin
      in_flight = in_flight || (flight_bg_r[c] != '0) || (flight_rt_r[c] != '0);
    end
    all_idle = 1'b1;
    for (int s = 0; s < NUM_SITES; s++) begin
      all_idle = all_idle && (deficit_r[s] <= 0);
    end
  end

  // A weight change leaves the old credit in place until the deficits
  // are spent, so the credit cap is checked again from then on. Cycles
  // charged beyond the pending work deepen the debt by their number.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capped_r <= 1'b1;
      for (int s = 0; s < NUM_SITES; s++) begin
        excess_r[s] <= '0;
      end
    end else begin
      if (!weights_ok) begin
        capped_r <= 1'b0;
      end else if (all_idle) begin
        capped_r <= 1'b1;
      end
      for (int s = 0; s < NUM_SITES; s++) begin
        if (i_occ_valid && (ctx_site(i_occ_ctx) == site_t'(s)) && (pending_r[s] == '0)) begin
          excess_r[s] <= excess_r[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    weight_r <= i_weight;
    if (!i_rst_n) begin
      borrow_r  <= 1'b0;
      nominal_r <= 1'b1;
    end else begin
      borrow_r <= borrow_r || (i_rt != '0);
      if ((i_rt != '0) || o_rewind_valid || i_abandon_valid || over_nominal || !weights_ok) begin
        nominal_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wait of every site
  // ---------------------------------------------------------------------------
  // A site waits while one of its contexts is ready and none of its pulses
  // occupies the correlator. Load, switch, stall and recompute cycles are
  // charged beyond the nominal work, so they are left out of the count.
  wait_t site_wait_r[NUM_SITES];

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_site
    logic  backlogged;
    logic  served;
    logic  counted;
    wait_t bound;
    wide_t credit;
    wide_t projected;

    always_comb begin
      backlogged = 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_ready[c] && (ctx_site(ctx_t'(c)) == site_t'(s))) begin
          backlogged = 1'b1;
        end
      end
      // A site that the turn can reach past a light site may run one more pulse
      bound = '0;
      for (int t = 0; t < NUM_SITES; t++) begin
        if (t != s) begin
          logic passed;
          passed = 1'b0;
          for (int u = 0; u < NUM_SITES; u++) begin
            if ((u != t) && (credit_of(i_weight[u]) < PULSE_WORK_EXH)) begin
              passed = 1'b1;
            end
          end
          bound = bound + wait_t'(visits_of(i_weight[s]) * credit_of(i_weight[t])) +
              wait_t'(passed ? 2 * PULSE_WORK_EXH : PULSE_WORK_EXH);
          if (borrow_r) begin
            bound = bound + wait_t'(2 * QUANTUM + PULSE_WORK_EXH);
          end
        end
      end
    end

    assign served    = i_occ_valid && (ctx_site(i_occ_ctx) == site_t'(s));
    assign counted   = !over_nominal && !(in_flight && !i_occ_valid);
    assign credit    = wide_t'(CREDIT_UNIT) * wide_t'(i_weight[s]);
    assign projected = wide_t'(deficit_r[s]) - wide_t'({1'b0, pending_r[s]});

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !weights_held || !backlogged || served) begin
        site_wait_r[s] <= '0;
      end else if (counted && (site_wait_r[s] != '1)) begin
        site_wait_r[s] <= site_wait_r[s] + 1'b1;
      end
    end

    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) site_wait_r[s] <= bound);

    a_rr_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rr_r[s]) < CTX_PER_SITE);

    a_credit_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     weights_ok && capped_r |-> wide_t'(deficit_r[s]) <= credit);

    a_debt_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     wide_t'(deficit_r[s]) >= -wide_t'(2 * QUANTUM + PULSE_WORK_EXH) - excess_r[s]);

    a_pending_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pending_r[s]) <= 16 * PULSE_WORK_EXH);

    a_pending_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     nominal_r |-> 32'(pending_r[s]) == held_work[s]);

    a_debt_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     nominal_r |-> projected > -wide_t'(PULSE_WORK_EXH));
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    a_flight_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     nominal_r |-> (flight_rt_r[c] == '0) && (32'(flight_bg_r[c]) == held_count[c]));
  end

  a_turn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(turn_r) < NUM_SITES);

  a_offer_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_disp_valid |-> (32'(o_disp.ctx) < NUM_CTX) && (o_disp.site == ctx_site(
      o_disp.ctx
  )) && (borrow_r || !o_disp.rt));

  a_settle_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(settle_r) <= 2);

  a_no_rt_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !borrow_r |-> !cur_valid_r);

  a_next_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nominal_r |-> queue_turn);

  // ---------------------------------------------------------------------------
  // Invariants of the induction with borrowing
  // ---------------------------------------------------------------------------
  // A site that has never had a real-time job keeps its projected deficit
  // above -W_EXH, less the cycles charged beyond its pending work. The held
  // work and flight checks need a run without rewinds, withdraws, abandons or
  // stalls, which a cleared steady_r records. Real-time jobs are allowed.
  logic [NUM_SITES-1:0] rt_seen_r;
  logic                 steady_r;
  logic [NUM_SITES-1:0] site_flight;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rt_seen_r <= '0;
      steady_r  <= 1'b1;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_rt[c]) begin
          rt_seen_r[ctx_site(ctx_t'(c))] <= 1'b1;
        end
      end
      if (o_rewind_valid || o_withdraw_valid || i_abandon_valid || over_nominal || !weights_ok)
      begin
        steady_r <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_SITES; t++) begin
      site_flight[t] = o_disp_valid && (o_disp.site == site_t'(t));
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if ((flight_rt_r[c] != '0) || (flight_bg_r[c] != '0)) begin
        site_flight[ctx_site(ctx_t'(c))] = 1'b1;
      end
    end
  end

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_site_borrow
    a_watch_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !rt_seen_r[s] && !(|i_rt[s*CTX_PER_SITE+:CTX_PER_SITE])
                     |-> g_site[s].projected + excess_r[s] > -wide_t'(PULSE_WORK_EXH));

    a_borrow_pending_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     steady_r |-> (32'(pending_r[s]) == held_work[s])
                                  || ((held_work[s] == 0) && !site_flight[s]));
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_borrow
    a_borrow_flight_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     steady_r |-> 32'(flight_rt_r[c]) + 32'(flight_bg_r[c]) <= held_count[c]);

    a_borrow_occ_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(occ_r[c]) <= QUANTUM);

    a_borrow_wait_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_r[c]) <= QUANTUM);

    a_borrow_watch_bg :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !rt_seen_r[ctx_site(
        ctx_t'(c)
    )] |-> flight_rt_r[c] == '0);
  end

  // Cycles in which the invariants of the induction were checked
  int unsigned nominal_cycles;
  int unsigned steady_rt_cycles;

  initial begin
    nominal_cycles   = 0;
    steady_rt_cycles = 0;
  end

  always @(posedge i_clk) begin
    if (i_rst_n && nominal_r) begin
      nominal_cycles <= nominal_cycles + 1;
    end
    if (i_rst_n && steady_r && (i_rt != '0)) begin
      steady_rt_cycles <= steady_rt_cycles + 1;
    end
  end

  final begin
    $display("saw_sched_wait_sva: induction invariants checked in %0d cycles", nominal_cycles);
    $display("saw_sched_wait_sva: borrowing invariants checked with real-time work in %0d cycles",
             steady_rt_cycles);
  end

endmodule

bind saw_sched saw_sched_wait_sva u_wait_sva (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_global_enable  (i_global_enable),
    .i_weight         (i_weight),
    .i_site_rst       (i_site_rst),
    .i_ready          (i_ready),
    .i_rt             (i_rt),
    .i_job_end        (i_job_end),
    .i_abandon_valid  (i_abandon_valid),
    .i_abandon_ctx    (i_abandon_ctx),
    .i_abandon_final  (i_abandon_final),
    .o_pick_valid     (o_pick_valid),
    .o_pick_ctx       (o_pick_ctx),
    .o_offer_valid    (o_offer_valid),
    .o_offer_ctx      (o_offer_ctx),
    .o_demote_valid   (o_demote_valid),
    .o_demote_ctx     (o_demote_ctx),
    .o_rewind_valid   (o_rewind_valid),
    .o_rewind_ctx     (o_rewind_ctx),
    .o_withdraw_valid (o_withdraw_valid),
    .o_disp_valid     (o_disp_valid),
    .i_disp_ready     (i_disp_ready),
    .o_disp           (o_disp),
    .i_occ_valid      (i_occ_valid),
    .i_occ_ctx        (i_occ_ctx),
    .i_start_valid    (i_start_valid),
    .i_start_ctx      (i_start_ctx),
    .i_end_valid      (i_end_valid),
    .i_end_ctx        (i_end_ctx),
    .i_boundary       (i_boundary),
    .i_withdrawn_valid(i_withdrawn_valid),
    .i_withdrawn_ctx  (i_withdrawn_ctx),
    .deficit_r        (deficit_r),
    .pending_r        (pending_r),
    .rr_r             (rr_r),
    .turn_r           (turn_r),
    .settle_r         (settle_r),
    .cur_valid_r      (cur_valid_r),
    .flight_rt_r      (flight_rt_r),
    .flight_bg_r      (flight_bg_r),
    .occ_r            (occ_r),
    .wait_r           (wait_r)
);
