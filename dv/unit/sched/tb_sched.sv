// =============================================================================
// tb_sched.sv : scheduler unit testbench
// =============================================================================

module tb_sched;
  import saw_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int LOAD_CYCLES = 16;
  localparam int SLOW_LOAD = 56;
  localparam int PREEMPT_SWITCH = 8;
  localparam int HOLD = 32;
  localparam int SPARSE_BOUND = LOAD_CYCLES + HOLD + GROUP_CYCLES + PREEMPT_SWITCH + 16;
  localparam int DRAIN = 56;
  localparam int FLUSH = DRAIN_MAX + 8;
  localparam int SHARE_WINDOW = 1000000;
  localparam int WARMUP = 20000;
  localparam int SEQ_CHECK = 200;
  localparam int BIG = 1000000000;
  localparam int RT_PULSES_CF = (QUANTUM - 32) / PULSE_WORK_CF;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   global_enable;
  logic   [          7:0] weight          [NUM_SITES];
  logic   [NUM_SITES-1:0] site_rst;
  logic   [  NUM_CTX-1:0] ready = '0;
  logic   [  NUM_CTX-1:0] rt = '0;
  logic   [  NUM_CTX-1:0] last = '0;
  pulse_t                 pulse           [  NUM_CTX];
  logic   [  NUM_CTX-1:0] job_end;
  logic                   abandon_valid;
  logic   [    CTX_W-1:0] abandon_ctx;
  logic                   abandon_final;
  logic                   pick_valid;
  logic   [    CTX_W-1:0] pick_ctx;
  logic                   offer_valid;
  logic   [    CTX_W-1:0] offer_ctx;
  logic                   demote_valid;
  logic   [    CTX_W-1:0] demote_ctx;
  logic                   rewind_valid;
  logic   [    CTX_W-1:0] rewind_ctx;
  logic                   withdraw_valid;
  logic   [    CTX_W-1:0] withdraw_ctx;
  logic                   withdrawn_valid;
  logic   [    CTX_W-1:0] withdrawn_ctx;
  mode_e                  withdrawn_mode;
  logic                   disp_valid;
  logic                   disp_ready;
  pulse_t                 disp;
  logic                   occ_valid;
  logic   [    CTX_W-1:0] occ_ctx;
  logic                   start_valid;
  logic   [    CTX_W-1:0] start_ctx;
  logic                   end_valid;
  logic   [    CTX_W-1:0] end_ctx;
  logic                   boundary;

  always #CLK_HALF clk = ~clk;

  saw_sched dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_global_enable  (global_enable),
      .i_weight         (weight),
      .i_site_rst       (site_rst),
      .i_ready          (ready),
      .i_rt             (rt),
      .i_last           (last),
      .i_pulse          (pulse),
      .i_job_end        (job_end),
      .i_abandon_valid  (abandon_valid),
      .i_abandon_ctx    (abandon_ctx),
      .i_abandon_final  (abandon_final),
      .o_pick_valid     (pick_valid),
      .o_pick_ctx       (pick_ctx),
      .o_offer_valid    (offer_valid),
      .o_offer_ctx      (offer_ctx),
      .o_demote_valid   (demote_valid),
      .o_demote_ctx     (demote_ctx),
      .o_rewind_valid   (rewind_valid),
      .o_rewind_ctx     (rewind_ctx),
      .o_withdraw_valid (withdraw_valid),
      .o_withdraw_ctx   (withdraw_ctx),
      .o_disp_valid     (disp_valid),
      .i_disp_ready     (disp_ready),
      .o_disp           (disp),
      .i_occ_valid      (occ_valid),
      .i_occ_ctx        (occ_ctx),
      .i_start_valid    (start_valid),
      .i_start_ctx      (start_ctx),
      .i_end_valid      (end_valid),
      .i_end_ctx        (end_ctx),
      .i_boundary       (boundary),
      .i_withdrawn_valid(withdrawn_valid),
      .i_withdrawn_ctx  (withdrawn_ctx),
      .i_withdrawn_mode (withdrawn_mode)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int passed = 0;
  int cycle = 0;
  int watchdog_limit = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      $display("tb_sched: FAIL at cycle %0d: %s", cycle, what);
      $display("tb_sched: %0d passed, 1 failed", passed);
      $fatal(1, "tb_sched: check failed");
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (watchdog_limit != 0 && cycle > watchdog_limit) begin
      $display("tb_sched: watchdog expired at cycle %0d", cycle);
      $fatal(1, "tb_sched: watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Job table model
  // ---------------------------------------------------------------------------
  typedef struct {
    int pulses;
    bit rt;
    bit coarse_fine;
    int stall;
  } job_spec_t;

  job_spec_t jobs             [  NUM_CTX] [$];
  int        avail            [  NUM_CTX];
  bit        active           [  NUM_CTX];
  int        left             [  NUM_CTX];
  int        total            [  NUM_CTX];
  int        done_count       [  NUM_CTX];
  bit        rt_live          [  NUM_CTX];
  bit        mode_cf          [  NUM_CTX];
  int        stall            [  NUM_CTX];
  int        stall_shift      [  NUM_CTX];
  int        n_abandon        [  NUM_CTX];
  int        rt_in_flight     [  NUM_CTX];
  int        room_errors;
  int        drain            [  NUM_CTX];
  bit        abandon_pending  [  NUM_CTX];
  bit        aborting         [  NUM_CTX];
  int        n_final          [  NUM_CTX];
  int        pulse_occ        [  NUM_CTX];
  int        abort_charged    [  NUM_CTX];
  int        end_at           [  NUM_CTX];
  int        ticket           [  NUM_CTX];
  bit        site_hold        [NUM_SITES];
  bit        cold             [  NUM_CTX];
  bit        offer_ahead;
  bit        offer_cf         [  NUM_CTX];

  // Observations
  int        t_ready          [  NUM_CTX];
  int        t_first_mac      [  NUM_CTX];
  int        t_demote         [  NUM_CTX];
  int        t_last_end       [  NUM_CTX];
  int        n_rewind         [  NUM_CTX];
  int        n_withdraw       [  NUM_CTX];
  int        rt_occ           [  NUM_CTX];
  int        rt_occ_at_demote [  NUM_CTX];
  int        rt_disp_at_demote[  NUM_CTX];
  int        job_started      [  NUM_CTX];
  int        occ_site         [NUM_SITES];
  int        log_site         [        $];
  int        log_ctx          [        $];
  int        log_rt           [        $];
  int        log_cycle        [        $];
  bit        measuring;
  bit        ahead_on;
  int        ahead_site;
  int        ahead_cycles;
  int        rt_dispatch_count[  NUM_CTX];
  int        bg_dispatch_count[  NUM_CTX];
  int        arrival          [  NUM_CTX] [$];
  int        start_log        [  NUM_CTX] [$];

  function automatic void activate(input int c);
    job_spec_t j;
    if (jobs[c].size() == 0) begin
      active[c] = 1'b0;
      return;
    end
    j              = jobs[c].pop_front();
    active[c]      = 1'b1;
    left[c]        = j.pulses;
    total[c]       = j.pulses;
    done_count[c]  = 0;
    rt_live[c]     = j.rt;
    mode_cf[c]     = j.coarse_fine;
    stall[c]       = j.stall;
    t_ready[c]     = -1;
    t_first_mac[c] = -1;
    t_demote[c]    = -1;
    t_last_end[c]  = -1;
    rt_occ[c]      = 0;
    job_started[c] = 0;
    update_offer(c);
  endfunction

  // With offer_ahead set, the table offers the first pulse of a context's
  // next job as soon as every pulse of its active job has been dispatched,
  // which the interface allows, so the offered mode can change while the
  // last pulse of the active job is still in the correlator.
  function automatic void update_offer(input int c);
    if (offer_ahead && active[c] && left[c] == 0 && jobs[c].size() != 0) begin
      offer_cf[c] = jobs[c][0].coarse_fine;
    end else begin
      offer_cf[c] = mode_cf[c];
    end
  endfunction

  // Job table inputs
  logic    [NUM_CTX-1:0] table_ready;
  logic    [NUM_CTX-1:0] table_rt;
  logic    [NUM_CTX-1:0] table_last;
  ticket_t               pulse_ticket  [NUM_CTX] = '{default: '0};
  logic    [NUM_CTX-1:0] pulse_cf = '0;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      table_ready[c] = active[c] && avail[c] > 0 && left[c] > 0 && drain[c] == 0 &&
                       !abandon_pending[c] && !aborting[c] && !site_hold[c/CTX_PER_SITE] &&
                       !cold[c];
      table_rt[c] = active[c] && rt_live[c];
      table_last[c] = left[c] == 1;
    end
  end

  // The model changes its job table with blocking assignments at the rising
  // edge. The table reaches the scheduler one time unit later, so the
  // scheduler and the model's own checks see at each edge the table of the
  // cycle before. The copies start at the values of the empty table, because
  // random start values would reach the scheduler's logic in the first time
  // unit.
  always @(table_ready) ready <= #1 table_ready;
  always @(table_rt) rt <= #1 table_rt;
  always @(table_last) last <= #1 table_last;
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_pulse
    always @(ticket[c]) pulse_ticket[c] <= #1 ticket_t'(ticket[c]);
    always @(offer_cf[c]) pulse_cf[c] <= #1 offer_cf[c];
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      pulse[c] = '0;
      pulse[c].ticket = pulse_ticket[c];
      pulse[c].ctx = CTX_W'(c);
      pulse[c].site = SITE_W'(c / CTX_PER_SITE);
      pulse[c].seg = seg_id_t'(c);
      pulse[c].mode = pulse_cf[c] ? MODE_COARSE_FINE : MODE_EXHAUSTIVE;
    end
  end

  // ---------------------------------------------------------------------------
  // Correlator model
  // ---------------------------------------------------------------------------
  // One pulse runs, one waits in the next slot and one may be suspended. A
  // real-time pulse in the next slot preempts a background pulse at the next
  // lag-group boundary, and every cycle from selection to the last MAC is
  // charged to the running context.
  typedef struct {
    bit valid;
    int ctx;
    bit rt;
    int work;
    mode_e mode;
    int progress;
    int load;
    int switch_left;
    int stall_left;
    bit started;
    int lead;
  } slot_model_t;

  slot_model_t next_slot;
  slot_model_t run_slot;
  slot_model_t susp_slot;
  int          load_cycles;
  int          withdraw_req;
  int          withdraw_hold;
  int          release_hold;
  int          idle_switch;
  int          preempt_switch;
  bit          corr_busy;
  bit          occ_switch;

  // The registered pick loads in this cycle, from the ports and the settle
  // count, so the gate-level shell can rebuild it from the netlist's flops
  function automatic bit can_load();
    return !disp_valid && disp_ready && global_enable && (dut.settle_r == '0);
  endfunction

  function automatic int work_of(input mode_e mode);
    return (mode == MODE_COARSE_FINE) ? PULSE_WORK_CF : PULSE_WORK_EXH;
  endfunction

  function automatic int drop_ctx(input int c);
    int n;
    n = 0;
    if (next_slot.valid && next_slot.ctx == c) begin
      next_slot.valid = 0;
      n++;
    end
    if (run_slot.valid && run_slot.ctx == c) begin
      run_slot.valid = 0;
      n++;
    end
    if (susp_slot.valid && susp_slot.ctx == c) begin
      susp_slot.valid = 0;
      n++;
    end
    return n;
  endfunction

  task automatic corr_step();
    bit occ;
    bit sw;
    bit st;
    bit en;
    bit bd;
    int oc;
    int sc;
    int ec;
    bit wd;
    int wc;
    mode_e wm;
    occ = 0;
    st  = 0;
    en  = 0;
    bd  = 0;
    oc  = 0;
    sc  = 0;
    ec  = 0;

    // Withdraw of an unstarted background pulse in the next slot, taken one
    // cycle after the strobe and refused while the next slot may be switched in
    wd  = 0;
    wc  = 0;
    wm  = MODE_EXHAUSTIVE;
    if (withdraw_req >= 0 && next_slot.valid && next_slot.ctx == withdraw_req && !next_slot.rt &&
        !(susp_slot.valid == 0 && (!run_slot.valid || run_slot.progress + 1 >= run_slot.work))) begin
      next_slot.valid = 0;
      wd = 1;
      wc = withdraw_req;
      wm = next_slot.mode;
      release_hold = withdraw_hold;
    end
    withdraw_req = withdraw_valid ? int'(withdraw_ctx) : -1;

    // Dispatch taken
    if (disp_valid && disp_ready) begin
      check(!next_slot.valid, "dispatch into a full next slot");
      next_slot.valid       = 1;
      next_slot.ctx         = int'(disp.ctx);
      next_slot.rt          = disp.rt;
      next_slot.work        = work_of(disp.mode);
      next_slot.mode        = disp.mode;
      next_slot.progress    = 0;
      next_slot.load        = load_cycles;
      next_slot.switch_left = 0;
      next_slot.stall_left  = stall[int'(disp.ctx)];
      next_slot.started     = 0;
      next_slot.lead        = 0;
    end
    if (next_slot.valid && next_slot.load > 0) begin
      next_slot.load--;
    end

    // Preemption at a lag-group boundary
    if (run_slot.valid && !run_slot.rt && run_slot.switch_left == 0 && next_slot.valid &&
        next_slot.rt && next_slot.load == 0 && run_slot.progress % GROUP_CYCLES == 0) begin
      check(!susp_slot.valid, "preemption with the suspended slot taken");
      susp_slot = run_slot;
      susp_slot.progress = run_slot.progress - run_slot.progress % (LAG_GROUPS * GROUP_CYCLES);
      run_slot = next_slot;
      run_slot.switch_left = preempt_switch;
      next_slot.valid = 0;
    end

    // Selection at a pulse boundary
    // A pulse that starts on an idle correlator takes idle_switch cycles
    // before its first MAC cycle.
    if (!run_slot.valid) begin
      if (next_slot.valid && next_slot.rt && next_slot.load == 0) begin
        run_slot = next_slot;
        next_slot.valid = 0;
        if (!corr_busy) run_slot.switch_left = idle_switch;
      end else if (susp_slot.valid) begin
        run_slot = susp_slot;
        susp_slot.valid = 0;
      end else if (next_slot.valid && next_slot.load == 0) begin
        run_slot = next_slot;
        next_slot.valid = 0;
        if (!corr_busy) run_slot.switch_left = idle_switch;
      end
    end

    // One cycle of the running pulse
    // Up to SWITCH_MAX cycles of a pulse before its first MAC cycle are its
    // switch, which real-time occupancy leaves out.
    sw = 0;
    if (run_slot.valid) begin
      occ = 1;
      oc  = run_slot.ctx;
      if (!run_slot.started && run_slot.switch_left > 0) begin
        sw = run_slot.lead < SWITCH_MAX;
        run_slot.lead++;
      end
      if (run_slot.switch_left > 0) begin
        run_slot.switch_left--;
      end else if (run_slot.stall_left > 0 &&
                   run_slot.progress == run_slot.work / 2 + stall_shift[run_slot.ctx]) begin
        run_slot.stall_left--;
      end else begin
        if (!run_slot.started) begin
          st = 1;
          sc = run_slot.ctx;
          run_slot.started = 1;
        end
        run_slot.progress++;
        bd = run_slot.progress % GROUP_CYCLES == 0;
        if (run_slot.progress == run_slot.work) begin
          en = 1;
          ec = run_slot.ctx;
          run_slot.valid = 0;
        end
      end
    end

    occ_valid       <= occ;
    occ_switch      <= sw;
    corr_busy       = occ;
    occ_ctx         <= CTX_W'(oc);
    start_valid     <= st;
    start_ctx       <= CTX_W'(sc);
    end_valid       <= en;
    end_ctx         <= CTX_W'(ec);
    boundary        <= bd;
    // A released slot stays busy for a while, so the correlator may take no
    // dispatch for some cycles after a withdraw
    disp_ready      <= !next_slot.valid && release_hold == 0;
    withdrawn_valid <= wd;
    if (release_hold > 0) release_hold--;
    withdrawn_ctx <= CTX_W'(wc);
    withdrawn_mode <= wm;
  endtask

  // ---------------------------------------------------------------------------
  // Model clocking
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      next_slot.valid = 0;
      run_slot.valid = 0;
      susp_slot.valid = 0;
      corr_busy = 0;
      occ_switch <= 0;
      withdraw_req = -1;
      withdrawn_valid <= 0;
      withdrawn_mode  <= MODE_EXHAUSTIVE;
      occ_valid       <= 0;
      start_valid     <= 0;
      end_valid       <= 0;
      boundary        <= 0;
      disp_ready      <= 1;
      abandon_valid   <= 0;
      abandon_final   <= 0;
      job_end         <= '0;
    end else begin
      automatic logic [NUM_CTX-1:0] job_end_v = '0;
      automatic bit abandon_v = 0;
      automatic int abandon_c = 0;

      // Abandon reaches the correlator one cycle after the job table issues it
      if (abandon_valid) begin
        automatic int c = int'(abandon_ctx);
        automatic int n = drop_ctx(c);
        if (abandon_final) begin
          // An aborted job reruns nothing and ends once the datapath has drained
          n_final[c]++;
          left[c] = 0;
          aborting[c] = 0;
          end_at[c] = cycle + FLUSH;
        end else begin
          left[c] += n;
          avail[c] += n;
        end
        drain[c] = FLUSH;
      end

      // A withdrawn pulse is offered again, from the same window
      if (withdrawn_valid) begin
        automatic int c = int'(withdrawn_ctx);
        left[c]++;
        avail[c]++;
        ticket[c]--;
        n_withdraw[c]++;
        bg_dispatch_count[c]--;
      end

      // Events of the previous cycle
      if (occ_valid) begin
        if (measuring) occ_site[int'(occ_ctx)/CTX_PER_SITE]++;
        if (ahead_on && int'(occ_ctx) / CTX_PER_SITE != ahead_site) ahead_cycles++;
        if (rt_live[int'(occ_ctx)] && job_started[int'(occ_ctx)] != 0 && !occ_switch) begin
          rt_occ[int'(occ_ctx)]++;
        end
      end
      if (start_valid && rt_live[int'(start_ctx)] && t_first_mac[int'(start_ctx)] < 0) begin
        t_first_mac[int'(start_ctx)] = cycle;
      end
      if (start_valid) start_log[int'(start_ctx)].push_back(cycle);
      if (start_valid) pulse_occ[int'(start_ctx)] = 0;
      if (occ_valid) pulse_occ[int'(occ_ctx)]++;
      if (abandon_valid && abandon_final) begin
        abort_charged[int'(abandon_ctx)] = pulse_occ[int'(abandon_ctx)];
      end
      if (end_valid) begin
        automatic int c = int'(end_ctx);
        done_count[c]++;
        if (done_count[c] == total[c]) begin
          end_at[c] = cycle + DRAIN;
          t_last_end[c] = cycle;
        end
      end

      // Scheduler decisions of this cycle
      if (pick_valid) begin
        automatic int c = int'(pick_ctx);
        check(ready[c], "pick of a context that is not ready");
        check(!site_rst[c/CTX_PER_SITE], "pick of a site in reset");
        check(global_enable, "pick while disabled");
        left[c]--;
        avail[c]--;
        ticket[c]++;
        job_started[c] = 1;
        log_site.push_back(c / CTX_PER_SITE);
        log_ctx.push_back(c);
        log_cycle.push_back(cycle);
      end
      // Room of every real-time dispatch, at nominal work in flight
      if (disp_valid && disp_ready && disp.rt) begin
        automatic int c = int'(disp.ctx);
        if (rt_occ[c] + rt_in_flight[c] * work_of(disp.mode) >= QUANTUM + 4) room_errors++;
        rt_in_flight[c]++;
      end
      if (end_valid && rt_in_flight[int'(end_ctx)] > 0) rt_in_flight[int'(end_ctx)]--;
      if (abandon_valid) rt_in_flight[int'(abandon_ctx)] = 0;
      if (disp_valid && disp_ready) begin
        log_rt.push_back(int'(disp.rt));
        if (disp.rt) rt_dispatch_count[int'(disp.ctx)]++;
        else bg_dispatch_count[int'(disp.ctx)]++;
      end
      if (demote_valid) begin
        automatic int c = int'(demote_ctx);
        if (rt_live[c]) begin
          t_demote[c] = cycle;
          rt_occ_at_demote[c] = rt_occ[c];
          rt_disp_at_demote[c] = rt_dispatch_count[c];
        end
        rt_live[c] = 0;
      end
      if (rewind_valid && demote_valid && rewind_ctx == demote_ctx) n_abandon[int'(rewind_ctx)]++;
      if (rewind_valid) begin
        n_rewind[int'(rewind_ctx)]++;
        abandon_pending[int'(rewind_ctx)] = 1;
      end

      // Abandon issue, held while the offer or pick names the context
      for (int c = 0; c < NUM_CTX; c++) begin
        if (abandon_pending[c] && !abandon_v && !(offer_valid && int'(offer_ctx) == c) &&
            !(pick_valid && int'(pick_ctx) == c) && !(rewind_valid && int'(rewind_ctx) == c)) begin
          abandon_pending[c] = 0;
          abandon_v = 1;
          abandon_c = c;
        end
      end
      abandon_valid <= abandon_v;
      abandon_ctx   <= CTX_W'(abandon_c);
      abandon_final <= abandon_v && aborting[abandon_c];

      // Drain, window arrivals and job ends
      for (int c = 0; c < NUM_CTX; c++) begin
        if (drain[c] > 0) drain[c]--;
        if (arrival[c].size() != 0 && arrival[c][0] == cycle) begin
          void'(arrival[c].pop_front());
          avail[c]++;
        end
        if (end_at[c] == cycle) begin
          job_end_v[c] = 1;
          end_at[c] = -1;
          activate(c);
        end
        if (active[c] && rt_live[c] && ready[c] && t_ready[c] < 0) t_ready[c] = cycle;
      end
      job_end <= job_end_v;
      for (int c = 0; c < NUM_CTX; c++) update_offer(c);

      corr_step();
    end
  end

  // ---------------------------------------------------------------------------
  // Ledger of pending work, deficits and waits
  // ---------------------------------------------------------------------------
  // The ledger keeps each site's work dispatched and not yet charged and its
  // deficit by the rules of the specification, section 8.2, from the port
  // events of each cycle. A withdrawn pulse is refunded the nominal work of
  // its own mode, which the correlator model takes from its next slot. Visits
  // are taken from the turn and settle registers, so the turn order itself is
  // checked by the share cases. The events of a rising edge are applied at
  // the falling edge that follows, where the scheduler's registers are read.
  // A case that runs the ledger must keep every credit at or above W_EXH and
  // see no rewind, because an abandon decided inside the scheduler clears
  // flight counts that the ports show only later. After a final abandon,
  // which ends an aborted job that had pulses in flight, the site's pending
  // work is not cleared. It shrinks by one, and the deficit with it, in
  // every cycle in which the site has no pulse in flight, until it is zero.
  bit                 ledger_on;
  int                 ledger_cycles;
  int                 ledger_pending [NUM_SITES];
  int                 ledger_deficit [NUM_SITES];
  int                 ledger_flight  [  NUM_CTX];
  bit                 ledger_sampled;
  bit                 sample_charge  [NUM_SITES];
  int                 sample_add     [NUM_SITES];
  int                 sample_refund  [NUM_SITES];
  bit                 sample_busy    [NUM_SITES];
  bit                 sample_ready   [NUM_SITES];
  int                 sample_credit  [NUM_SITES];
  bit                 sample_owed_set[NUM_SITES];
  bit                 ledger_owed    [NUM_SITES];
  int                 ledger_owed_sets;
  int                 ledger_owed_cycles;
  int                 ledger_turn;
  int                 ledger_repaid;

  // Work dispatched to other sites since the last turn or load of a site
  // that is backlogged with background work alone, as the scheduler counts
  // it for its wait bound. A withdraw reported in a load cycle is refunded
  // in that cycle.
  logic [NUM_SITES-1:0] wait_check;
  int                   wait_work   [NUM_SITES];
  int                   sample_wait [NUM_SITES];
  bit                   sample_own  [NUM_SITES];
  int                   withdraw_loads;
  bit                   withdraw_offer_differs;

  always @(posedge clk) begin
    if (!rst_n) begin
      ledger_sampled = 0;
      for (int s = 0; s < NUM_SITES; s++) begin
        ledger_pending[s] = 0;
        ledger_deficit[s] = 0;
        wait_work[s] = 0;
      end
      for (int c = 0; c < NUM_CTX; c++) ledger_flight[c] = 0;
      for (int s = 0; s < NUM_SITES; s++) ledger_owed[s] = 0;
      ledger_turn = NUM_SITES - 1;
    end else begin
      automatic int pick_work = pick_valid ? work_of(pulse[int'(pick_ctx)].mode) : 0;
      automatic int back_work = withdrawn_valid ? work_of(withdrawn_mode) : 0;
      ledger_sampled = 1;
      if (withdrawn_valid && pick_valid) withdraw_loads++;
      if (withdrawn_valid && pulse[int'(withdrawn_ctx)].mode != withdrawn_mode) begin
        withdraw_offer_differs = 1;
      end
      for (int s = 0; s < NUM_SITES; s++) begin
        sample_charge[s] = occ_valid && int'(occ_ctx) / CTX_PER_SITE == s;
        sample_add[s]    = (pick_valid && int'(pick_ctx) / CTX_PER_SITE == s) ? pick_work : 0;
        sample_refund[s] = (withdrawn_valid && int'(withdrawn_ctx) / CTX_PER_SITE == s) ?
            back_work : 0;
        sample_busy[s]   = disp_valid && int'(disp.site) == s;
        sample_ready[s]  = 0;
        sample_credit[s] = CREDIT_UNIT * ((weight[s] == 0) ? 1 : int'(weight[s]));
        for (int k = 0; k < CTX_PER_SITE; k++) begin
          if (ledger_flight[s*CTX_PER_SITE+k] != 0) sample_busy[s] = 1;
          if (ready[s*CTX_PER_SITE+k] && !site_rst[s]) sample_ready[s] = 1;
        end
        sample_own[s]  = pick_valid && int'(pick_ctx) / CTX_PER_SITE == s;
        sample_wait[s] = wait_work[s] + pick_work;
        if (withdrawn_valid && int'(withdrawn_ctx) / CTX_PER_SITE != s) begin
          sample_wait[s] = (sample_wait[s] > back_work) ? sample_wait[s] - back_work : 0;
        end
      end
      // A final abandon of a context with pulses in flight leaves its site owing
      for (int s = 0; s < NUM_SITES; s++) begin
        sample_owed_set[s] = abandon_valid && abandon_final &&
                             int'(abandon_ctx) / CTX_PER_SITE == s &&
                             ledger_flight[int'(abandon_ctx)] != 0;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        automatic int n = ledger_flight[c];
        if (end_valid && int'(end_ctx) == c && n > 0) n--;
        if (pick_valid && int'(pick_ctx) == c) n++;
        if (withdrawn_valid && int'(withdrawn_ctx) == c && n > 0) n--;
        if (abandon_valid && int'(abandon_ctx) == c) n = 0;
        ledger_flight[c] = n;
      end
      if (ledger_on && rewind_valid) check(0, "rewind in a ledger case");
    end
  end

  always @(negedge clk) begin
    if (rst_n && ledger_sampled) begin
      automatic bit advanced = dut.settle_r == 2'd2;
      automatic int new_turn = int'(dut.turn_r);
      ledger_sampled = 0;
      for (int s = 0; s < NUM_SITES; s++) begin
        automatic bit visit = advanced && new_turn == s;
        // Sites that the turn stepped over on its way to the new turn
        automatic int step_to_new = (new_turn - ledger_turn + NUM_SITES - 1) % NUM_SITES + 1;
        automatic int step_to_s = (s - ledger_turn + NUM_SITES - 1) % NUM_SITES + 1;
        automatic bit passed = advanced && step_to_s < step_to_new;
        automatic int pending = ledger_pending[s] + sample_add[s];
        automatic int deficit = ledger_deficit[s];
        automatic bit owed_cycle = ledger_owed[s] && !sample_busy[s] && ledger_pending[s] != 0;
        automatic bit spend = sample_charge[s] || owed_cycle;
        if (spend && ledger_pending[s] != 0) pending--;
        pending = (pending > sample_refund[s]) ? pending - sample_refund[s] : 0;
        if (!sample_busy[s] && sample_add[s] == 0 && !ledger_owed[s]) pending = 0;
        if (visit) begin
          deficit = (ledger_deficit[s] > 0) ? sample_credit[s] : deficit + sample_credit[s];
        end
        if (passed && deficit < 0) begin
          deficit = (deficit + sample_credit[s] > 0) ? 0 : deficit + sample_credit[s];
          ledger_repaid++;
        end
        if (spend) deficit--;
        if (!sample_ready[s] && !sample_busy[s] && deficit > 0) deficit = 0;
        if (owed_cycle) ledger_owed_cycles++;
        if (sample_owed_set[s]) ledger_owed_sets++;
        ledger_owed[s] = sample_owed_set[s] || (ledger_owed[s] && pending != 0);
        if (ledger_on) begin
          if (sample_credit[s] < PULSE_WORK_EXH && sample_ready[s]) begin
            check(0, $sformatf("site %0d ready with a credit below W_EXH in a ledger case", s));
          end
          if (int'(dut.pending_r[s]) != pending) begin
            check(0, $sformatf("site %0d pending work %0d, ledger %0d", s,
                               int'(dut.pending_r[s]), pending));
          end
          if (int'($signed(dut.deficit_r[s])) != deficit) begin
            check(0, $sformatf("site %0d deficit %0d, ledger %0d", s,
                               int'($signed(dut.deficit_r[s])), deficit));
          end
        end
        ledger_pending[s] = pending;
        ledger_deficit[s] = deficit;
        wait_work[s] = (sample_own[s] || visit || !sample_ready[s]) ? 0 : sample_wait[s];
        // The wait count is assertion state, which a netlist does not keep
`ifndef SAW_GATE
        if (wait_check[s] && int'(dut.wait_work_r[s]) != wait_work[s]) begin
          check(0, $sformatf("site %0d work dispatched to others during its wait %0d, ledger %0d",
                             s, int'(dut.wait_work_r[s]), wait_work[s]));
        end
`endif
      end
      if (ledger_on) ledger_cycles++;
      ledger_turn = new_turn;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference deficit round robin, in whole pulses of exhaustive work
  // ---------------------------------------------------------------------------
  function automatic void drr_sequence(input int w[NUM_SITES], input int n, ref int seq[$]);
    int deficit[NUM_SITES];
    int turn;
    seq.delete();
    for (int s = 0; s < NUM_SITES; s++) deficit[s] = 0;
    turn = NUM_SITES - 1;
    while (seq.size() < n) begin
      if (deficit[turn] > 0) begin
        seq.push_back(turn);
        deficit[turn] -= PULSE_WORK_EXH;
      end else begin
        turn = (turn + 1) % NUM_SITES;
        deficit[turn] += CREDIT_UNIT * ((w[turn] == 0) ? 1 : w[turn]);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Wait bound of a backlogged site, any weights, no borrowing
  // ---------------------------------------------------------------------------
  function automatic int credit_of(input int site_weight);
    return CREDIT_UNIT * ((site_weight == 0) ? 1 : site_weight);
  endfunction

  function automatic int wait_bound(input int w[NUM_SITES], input int s);
    int visits;
    int bound;
    visits = 1;
    while (visits * credit_of(w[s]) < PULSE_WORK_EXH) visits++;
    bound = 0;
    for (int t = 0; t < NUM_SITES; t++) begin
      if (t != s) begin
        bit past_light;
        past_light = 0;
        for (int u = 0; u < NUM_SITES; u++) begin
          if (u != t && credit_of(w[u]) < PULSE_WORK_EXH) past_light = 1;
        end
        bound += visits * credit_of(w[t]) + (past_light ? 2 : 1) * PULSE_WORK_EXH;
      end
    end
    return bound;
  endfunction

  // Longest wait of every site while measuring, as the wait checker counts it
  int worst_wait[NUM_SITES];

  always @(posedge clk) begin
    if (measuring) begin
      for (int s = 0; s < NUM_SITES; s++) begin
        if (int'(dut.u_wait_sva.site_wait_r[s]) > worst_wait[s]) begin
          worst_wait[s] <= int'(dut.u_wait_sva.site_wait_r[s]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------
  task automatic reset_all();
    rst_n = 0;
    global_enable = 1;
    load_cycles = LOAD_CYCLES;
    idle_switch = 0;
    preempt_switch = PREEMPT_SWITCH;
    withdraw_hold = 0;
    release_hold = 0;
    site_rst = '0;
    measuring = 0;
    ahead_on = 0;
    offer_ahead = 0;
    ledger_on = 0;
    ledger_cycles = 0;
    wait_check = '0;
    withdraw_loads = 0;
    withdraw_offer_differs = 0;
    ledger_owed_sets = 0;
    ledger_owed_cycles = 0;
    ledger_repaid = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      jobs[c].delete();
      avail[c] = 0;
      active[c] = 0;
      left[c] = 0;
      total[c] = 0;
      done_count[c] = 0;
      rt_live[c] = 0;
      mode_cf[c] = 0;
      stall[c] = 0;
      stall_shift[c] = 0;
      n_abandon[c] = 0;
      drain[c] = 0;
      abandon_pending[c] = 0;
      aborting[c] = 0;
      n_final[c] = 0;
      pulse_occ[c] = 0;
      abort_charged[c] = 0;
      cold[c] = 0;
      offer_cf[c] = 0;
      end_at[c] = -1;
      ticket[c] = 0;
      t_ready[c] = -1;
      t_first_mac[c] = -1;
      t_demote[c] = -1;
      n_rewind[c] = 0;
      n_withdraw[c] = 0;
      rt_occ[c] = 0;
      job_started[c] = 0;
      rt_dispatch_count[c] = 0;
      bg_dispatch_count[c] = 0;
      arrival[c].delete();
      start_log[c].delete();
    end
    for (int s = 0; s < NUM_SITES; s++) begin
      occ_site[s] = 0;
      worst_wait[s] = 0;
      site_hold[s] = 0;
      weight[s] = 8'(256 / NUM_SITES);
    end
    log_site.delete();
    log_ctx.delete();
    log_rt.delete();
    log_cycle.delete();
    room_errors = 0;
    for (int c = 0; c < NUM_CTX; c++) rt_in_flight[c] = 0;
    // Released after the next rising edge, so the weights a test sets first
    // reach the scheduler while it is still in reset and count as unchanged
    // from the first cycle on.
    repeat (4) @(negedge clk);
    rst_n <= @(posedge clk) 1'b1;
  endtask

  task automatic add_job(input int c, input int pulses, input bit is_rt, input bit cf,
                         input int stall_cycles);
    job_spec_t j;
    j.pulses = pulses;
    j.rt = is_rt;
    j.coarse_fine = cf;
    j.stall = stall_cycles;
    jobs[c].push_back(j);
    if (!active[c]) activate(c);
  endtask

  task automatic backlog(input int c);
    add_job(c, 65535, 0, 0, 0);
    avail[c] = BIG;
  endtask

  // The sequence runs at the falling edge, where it cannot race the rising
  // edge at which the scheduler and the model sample. A wait for the model
  // ends at a rising edge, and the sequence goes on at the falling edge that
  // follows. An input that must change only after the next rising edge is
  // written with an intra-assignment event control. Verilator keeps one
  // pending update per such statement, so none of them may run twice before
  // that edge.
  task automatic to_falling_edge();
    if (clk) @(negedge clk);
  endtask

  task automatic run(input int n);
    repeat (n) @(negedge clk);
    to_falling_edge();
  endtask

  // ---------------------------------------------------------------------------
  // Shares of backlogged sites against their weights
  // ---------------------------------------------------------------------------
  task automatic test_shares(input int w[NUM_SITES], input string name);
    int seq[$];
    int sum;
    real ideal;
    real share;
    reset_all();
    sum = 0;
    for (int s = 0; s < NUM_SITES; s++) begin
      weight[s] = 8'(w[s]);
      sum += w[s];
      backlog(s * CTX_PER_SITE);
      if (CTX_PER_SITE > 1) backlog(s * CTX_PER_SITE + 1);
    end
    run(WARMUP);
    measuring = 1;
    run(SHARE_WINDOW);
    measuring = 0;
    for (int s = 0; s < NUM_SITES; s++) begin
      ideal = real'(SHARE_WINDOW) * real'(w[s]) / real'(sum);
      share = real'(occ_site[s]);
      $display("tb_sched: %s site %0d weight %0d: %0d cycles, ideal %0.0f, error %0.2f %%", name,
               s, w[s], occ_site[s], ideal, 100.0 * (share - ideal) / ideal);
      check(share >= 0.98 * ideal && share <= 1.02 * ideal, $sformatf(
            "%s share of site %0d", name, s));
    end

    // Longest wait against T_wait, light weights included
    for (int s = 0; s < NUM_SITES; s++) begin
      $display("tb_sched: %s site %0d longest wait %0d, T_wait %0d", name, s, worst_wait[s],
               wait_bound(w, s));
      check(worst_wait[s] <= wait_bound(w, s), $sformatf("%s wait of site %0d", name, s));
    end

    // Dispatch order equals the reference round robin
    drr_sequence(w, SEQ_CHECK, seq);
    for (int i = 0; i < SEQ_CHECK; i++) begin
      check(log_site[i] == seq[i], $sformatf(
            "%s dispatch %0d went to site %0d, expected %0d", name, i, log_site[i], seq[i]));
    end

    // Contexts of one site alternate, and no pulse is real-time
    if (CTX_PER_SITE > 1) begin
      for (int s = 0; s < NUM_SITES; s++) begin
        int prev;
        prev = -1;
        for (int i = 0; i < SEQ_CHECK; i++) begin
          if (log_site[i] == s) begin
            check(log_ctx[i] != prev, $sformatf(
                  "%s site %0d served context %0d twice", name, s, log_ctx[i]));
            prev = log_ctx[i];
          end
        end
      end
    end
    foreach (log_rt[i]) check(log_rt[i] == 0, "background pulse dispatched as real-time");
  endtask

  // ---------------------------------------------------------------------------
  // An idle site loses its positive deficit
  // ---------------------------------------------------------------------------
  task automatic test_idle_clamp();
    int w[NUM_SITES];
    int first;
    int run_len;
    int refill_index;
    reset_all();
    for (int s = 0; s < NUM_SITES; s++) w[s] = 64;
    w[0] = 160;
    for (int s = 0; s < NUM_SITES; s++) weight[s] = 8'(w[s]);
    for (int s = 1; s < NUM_SITES; s++) backlog(s * CTX_PER_SITE);
    add_job(0, 64, 0, 0, 0);
    avail[0] = 1;
    run(6000);
    check(bg_dispatch_count[0] == 1, "site 0 ran its single pulse");
    refill_index = log_site.size();
    avail[0] = 20;
    run(20000);

    // First run of site 0 after the refill
    first = -1;
    for (int i = refill_index; i < log_site.size(); i++) begin
      if (log_site[i] == 0) begin
        first = i;
        break;
      end
    end
    check(first >= 0, "site 0 served after the refill");
    run_len = 0;
    for (int i = first; i < log_site.size() && log_site[i] == 0; i++) run_len++;
    $display("tb_sched: idle clamp: first turn after refill served %0d pulses", run_len);
    check(run_len == (CREDIT_UNIT * w[0] + PULSE_WORK_EXH - 1) / PULSE_WORK_EXH,
          "a turn after idling serves one visit of credit");
  endtask

  // ---------------------------------------------------------------------------
  // A site that runs alone banks no credit
  // ---------------------------------------------------------------------------
  // Site 0, with a credit far below one pulse, runs alone for many turns,
  // then site 1 becomes backlogged. A visit leaves site 0 at most one credit,
  // dispatched work included, so the correlator runs at most one credit of
  // site 0 plus the overshoot of its last pulse before site 1 starts.
  task automatic test_alone_then_backlogged();
    int c;
    int limit;
    int worst;
    if (NUM_SITES < 2) return;
    limit = CREDIT_UNIT * 8 + PULSE_WORK_EXH - 1;
    worst = 0;
    for (int k = 0; k < 24; k++) begin
      reset_all();
      for (int s = 0; s < NUM_SITES; s++) weight[s] = 8'(64);
      weight[0] = 8'(8);
      backlog(0);
      run(3000 + 53 * k);
      c = CTX_PER_SITE;
      add_job(c, 1, 0, 0, 0);
      avail[c]     = 1;
      ahead_site   = 1;
      ahead_cycles = 0;
      ahead_on     = 1;
      wait (start_log[c].size() != 0);
      to_falling_edge();
      ahead_on = 0;
      if (ahead_cycles > worst) worst = ahead_cycles;
      check(ahead_cycles <= limit, $sformatf(
            "site that ran alone held more than one credit: %0d cycles ahead", ahead_cycles));
    end
    $display(
        "tb_sched: site alone: at most %0d cycles of other work before the new site, limit %0d",
        worst, limit);
  endtask

  // ---------------------------------------------------------------------------
  // Real-time preemption of background work
  // ---------------------------------------------------------------------------
  task automatic test_rt_preempt(input int heavy_weight, input int bound, input string name);
    int c;
    reset_all();
    for (int s = 0; s < NUM_SITES; s++) backlog(s * CTX_PER_SITE);
    // A heavy site 0 runs two pulses of one context per turn, so its next pulse
    // can share the context of the running one. Site 1 keeps enough weight to
    // stay above the borrowing limit between jobs.
    if (heavy_weight != 0) begin
      for (int s = 0; s < NUM_SITES; s++) weight[s] = 8'(32);
      weight[0] = 8'(heavy_weight);
      weight[1] = 8'(64);
    end
    for (int k = 0; k < 6; k++) begin
      run(6000 + 173 * k);
      c = 1 * CTX_PER_SITE + 2;
      add_job(c, 3, 1, 0, 0);
      avail[c] = 3;
      run(3000);
      check(t_ready[c] >= 0 && t_first_mac[c] >= 0, "real-time job ran");
      $display("tb_sched: preemption (%s): first MAC %0d cycles after ready", name,
               t_first_mac[c] - t_ready[c]);
      check(t_first_mac[c] - t_ready[c] <= bound, "real-time wait behind background work");
      check(t_demote[c] < 0 && n_rewind[c] == 0, "admitted job neither demoted nor abandoned");
      check(done_count[c] == 3, "real-time job completed");
      check(rt_dispatch_count[c] == 3 * (k + 1), "all pulses of the admitted job ran as real-time");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Real-time job behind a background pulse stalled inside a lag group
  // ---------------------------------------------------------------------------
  task automatic test_rt_behind_stall();
    int bg;
    int c;
    int wait_rt;
    reset_all();
    bg = ((NUM_SITES > 1) ? 1 : 0) * CTX_PER_SITE;
    c  = CTX_PER_SITE - 1;
    add_job(bg, 2, 0, 0, 600);
    avail[bg] = 2;
    stall_shift[bg] = 1;
    wait (run_slot.valid && run_slot.ctx == bg && run_slot.stall_left > 0 &&
          run_slot.stall_left < 590);
    to_falling_edge();
    add_job(c, 1, 1, 0, 0);
    avail[c] = 1;
    run(2000);
    wait_rt = t_first_mac[c] - t_ready[c];
    $display("tb_sched: real-time job behind a stalled pulse: first MAC %0d cycles after ready",
             wait_rt);
    check(t_first_mac[c] >= 0 && wait_rt <= 64, "real-time wait behind a stalled pulse");
    check(n_rewind[bg] == 1, "stalled background pulse abandoned once");
    check(t_demote[c] < 0 && n_rewind[c] == 0, "admitted job neither demoted nor abandoned");
    check(done_count[c] == 1 && rt_dispatch_count[c] == 1, "real-time job ran as real-time");
    for (int i = 0; i < 10 && done_count[bg] != 2; i++) run(1000);
    check(done_count[bg] == 2, "abandoned background job rerun to completion");
  endtask

  // ---------------------------------------------------------------------------
  // Real-time pulse loading for longer than the hold limit
  // ---------------------------------------------------------------------------
  // The running background pulse ends a lag group every GROUP_CYCLES, so it
  // is preempted once the real-time pulse is loaded and is never abandoned,
  // however long the load takes.
  task automatic test_rt_slow_load();
    int c;
    int running;
    int rewinds;
    int wait_rt;
    if (NUM_SITES < 2) return;
    reset_all();
    load_cycles = SLOW_LOAD;
    for (int s = 0; s < NUM_SITES; s++) backlog(s * CTX_PER_SITE);
    run(3000);
    wait (run_slot.valid && !run_slot.rt && run_slot.progress > 3 * GROUP_CYCLES &&
          run_slot.progress < run_slot.work / 2 && next_slot.valid &&
          next_slot.ctx != run_slot.ctx);
    to_falling_edge();
    running = run_slot.ctx;
    rewinds = n_rewind[running];
    c = ((running / CTX_PER_SITE + 1) % NUM_SITES) * CTX_PER_SITE + 3 % CTX_PER_SITE;
    add_job(c, 1, 1, 0, 0);
    avail[c] = 1;
    run(2000);
    wait_rt = t_first_mac[c] - t_ready[c];
    $display("tb_sched: real-time pulse loaded in %0d cycles: first MAC %0d cycles after ready",
             SLOW_LOAD, wait_rt);
    check(t_first_mac[c] >= 0 && wait_rt <= SLOW_LOAD + GROUP_CYCLES + PREEMPT_SWITCH + 16,
          "real-time pulse preempts at the first boundary after its load");
    check(n_rewind[running] == rewinds, "running background pulse preempted, not abandoned");
    check(t_demote[c] < 0 && n_rewind[c] == 0, "admitted job neither demoted nor abandoned");
    check(done_count[c] == 1 && rt_dispatch_count[c] == 1, "real-time job ran as real-time");
  endtask

  // ---------------------------------------------------------------------------
  // Later real-time pulse behind the running context's own next pulse
  // ---------------------------------------------------------------------------
  // Site 0 runs one backlogged context, so the next slot holds a pulse of the
  // running context. The second window of a real-time job of site 1 arrives
  // early in such a pulse. The next pulse is withdrawn alone, the running
  // pulse is preempted at a boundary, and both background pulses run later.
  // With a hold, the correlator takes no dispatch for that many cycles after
  // the withdraw, as when the released slot and the slot of a pulse that just
  // ended are both still held.
  task automatic test_rt_withdraw(input int offset, input int hold);
    int bg;
    int c;
    int rewinds;
    int withdraws;
    int t_window;
    int wait_rt;
    int ended;
    int pending_after;
    if (NUM_SITES < 2) return;
    reset_all();
    withdraw_hold = hold;
    bg = 0;
    c = 1 * CTX_PER_SITE + 2 % CTX_PER_SITE;
    backlog(bg);
    run(3000);
    add_job(c, 2, 1, 0, 0);
    avail[c] = 1;
    wait (done_count[c] == 1);
    to_falling_edge();
    wait (run_slot.valid && run_slot.ctx == bg && run_slot.progress >= offset &&
          run_slot.progress < offset + 48 && next_slot.valid && next_slot.ctx == bg);
    to_falling_edge();
    rewinds   = n_rewind[bg];
    withdraws = n_withdraw[bg];
    ended     = done_count[bg];
    t_window  = cycle;
    avail[c]  = 1;
    wait (withdrawn_valid);
    @(posedge clk);
    #2;
    pending_after = int'(dut.pending_r[0]);
    run(2000);
    check(start_log[c].size() == 2, "second real-time pulse started");
    wait_rt = start_log[c][1] - t_window;
    $display(
        "tb_sched: withdraw at progress %0d, hold %0d: first MAC %0d cycles after the window, %0d cycles of site 0 work pending after it",
        offset, hold, wait_rt, pending_after);
    check(wait_rt <= LOAD_CYCLES + GROUP_CYCLES + PREEMPT_SWITCH + 16,
          "later real-time pulse preempts at the first boundary after its load");
    check(n_withdraw[bg] == withdraws + 1, "next-slot pulse withdrawn once");
    check(n_rewind[bg] == rewinds && n_rewind[c] == 0, "no context abandoned");
    check(pending_after < PULSE_WORK_EXH, "withdrawn pulse left no work pending for its site");
    check(t_demote[c] < 0, "admitted job not demoted");
    check(done_count[c] == 2 && rt_dispatch_count[c] == 2, "real-time job ran as real-time");
    check(done_count[bg] >= ended + 2,
          "preempted and withdrawn pulses ran after the real-time pulse");
  endtask

  // ---------------------------------------------------------------------------
  // Refund of a withdrawn last pulse ahead of a job in the other mode
  // ---------------------------------------------------------------------------
  // Context 0 runs a job of two pulses, and its next job, in the other mode,
  // waits behind it. The table offers that job as soon as both pulses are
  // out. A real-time window of site 1 arrives while the second pulse waits
  // in the next slot behind the first, so the second pulse is withdrawn and
  // must be refunded its own work. The ledger checks the pending work and
  // the deficit of every site in every cycle until both jobs have ended.
  task automatic test_withdraw_refund(input bit first_cf);
    int bg;
    int c;
    if (NUM_SITES < 2) return;
    reset_all();
    offer_ahead = 1;
    ledger_on   = 1;
    bg          = 0;
    c           = 1 * CTX_PER_SITE;
    add_job(bg, 2, 0, first_cf, 0);
    add_job(bg, 3, 0, !first_cf, 0);
    avail[bg] = 5;
    add_job(c, 1, 1, 0, 0);
    avail[c] = 0;
    wait (run_slot.valid && run_slot.ctx == bg && next_slot.valid && next_slot.ctx == bg &&
          left[bg] == 0);
    to_falling_edge();
    avail[c] = 1;
    run(8000);
    $display("tb_sched: withdraw of the last pulse of a%s job ahead of a%s job: ledger checked in %0d cycles",
             first_cf ? " coarse-fine" : "n exhaustive", first_cf ? "n exhaustive" : " coarse-fine",
             ledger_cycles);
    check(n_withdraw[bg] == 1, "last pulse of the job withdrawn once");
    check(withdraw_offer_differs, "offer named the next job's mode when the withdraw was reported");
    check(done_count[c] == 1 && rt_dispatch_count[c] == 1, "real-time job ran as real-time");
    check(!active[bg] && bg_dispatch_count[bg] == 5, "both background jobs ran to their end");
    check(ledger_pending[0] == 0 && ledger_pending[1] == 0, "no work left pending after the runs");
  endtask

  // ---------------------------------------------------------------------------
  // Withdraw reported in the cycle of a load
  // ---------------------------------------------------------------------------
  // Sites 0 and 2 are backlogged, site 0 with twice the weight, so that two
  // of its pulses are in the correlator at once. A real-time window of site 1
  // arrives while the next slot holds a pulse of the running context of
  // site 0. That pulse is withdrawn, and the real-time pulse is loaded in
  // the cycle of the report. The work that site 2 counts while it waits must
  // be refunded in that cycle too.
  task automatic test_withdraw_load();
    int c;
    if (NUM_SITES < 3) return;
    reset_all();
    for (int s = 3; s < NUM_SITES; s++) weight[s] = 8'd0;
    weight[0] = 8'd128;
    ledger_on = 1;
    wait_check[2] = 1'b1;
    c = 1 * CTX_PER_SITE + 1 % CTX_PER_SITE;
    backlog(0);
    backlog(2 * CTX_PER_SITE);
    add_job(c, 1, 1, 0, 0);
    avail[c] = 0;
    run(3000);
    wait (run_slot.valid && run_slot.ctx == 0 && run_slot.progress < 64 && next_slot.valid &&
          next_slot.ctx == 0);
    to_falling_edge();
    avail[c] = 1;
    run(3000);
    $display("tb_sched: withdraw with a load: %0d in one cycle, ledger checked in %0d cycles",
             withdraw_loads, ledger_cycles);
    check(n_withdraw[0] == 1, "next-slot pulse withdrawn once");
    check(withdraw_loads == 1, "withdraw reported in the cycle of a load");
    check(done_count[c] == 1 && rt_dispatch_count[c] == 1, "real-time job ran as real-time");
    check(bg_dispatch_count[2*CTX_PER_SITE] > 0, "waiting site served");
  endtask

  // ---------------------------------------------------------------------------
  // Two real-time sites: the second waits at most Q
  // ---------------------------------------------------------------------------
  task automatic test_rt_two_sites(input int stall_a, input bit expect_abandon);
    int a;
    int b;
    int wait_b;
    reset_all();
    for (int s = 0; s < NUM_SITES; s++) backlog(s * CTX_PER_SITE);
    run(2000);
    a = 1 * CTX_PER_SITE + 1;
    b = (NUM_SITES > 2 ? 2 : 0) * CTX_PER_SITE + 1;
    add_job(a, 3, 1, 0, stall_a);
    avail[a] = 3;
    wait (t_first_mac[a] >= 0);
    run(200);
    add_job(b, 3, 1, 0, 0);
    avail[b] = 3;
    run(9000);
    wait_b = t_first_mac[b] - t_ready[b];
    $display("tb_sched: two real-time sites (stall %0d): second job waited %0d cycles", stall_a,
             wait_b);
    check(t_first_mac[b] >= 0, "second real-time job started");
    check(wait_b <= QUANTUM, "second real-time job's first MAC within Q of ready");
    check(t_demote[b] < 0 && n_rewind[b] == 0, "second job kept real-time");
    if (expect_abandon) begin
      check(n_rewind[a] == 1 && t_demote[a] >= 0, "blocking job abandoned and demoted");
      // The abandoned job repays its debt in its site's turns before it finishes
      for (int i = 0; i < 40 && done_count[a] != 3 && active[a]; i++) run(1000);
      check(done_count[a] == 3 || !active[a], "abandoned job finished as background work");
      check(bg_dispatch_count[a] >= 1, "abandoned job continued as background work");
    end else begin
      check(n_rewind[a] == 0 && t_demote[a] < 0, "admitted blocking job left alone");
      check(rt_dispatch_count[a] == 3, "first job ran all pulses as real-time");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Three real-time sites: waits restart when the job ahead finishes
  // ---------------------------------------------------------------------------
  task automatic test_rt_three_sites();
    int c[3];
    reset_all();
    for (int s = 0; s < NUM_SITES; s++) backlog(s * CTX_PER_SITE);
    run(2000);
    for (int k = 0; k < 3; k++) begin
      c[k] = (k + 1) * CTX_PER_SITE + 3;
      add_job(c[k], 3, 1, 0, 0);
      avail[c[k]] = 3;
    end
    run(12000);
    for (int k = 0; k < 3; k++) begin
      $display("tb_sched: three real-time sites: job %0d waited %0d cycles", k,
               t_first_mac[c[k]] - t_ready[c[k]]);
      check(t_first_mac[c[k]] >= 0, "real-time job started");
      check(t_first_mac[c[k]] - t_ready[c[k]] <= 2 * QUANTUM, "wait within k x Q");
      check(n_rewind[c[k]] == 0 && t_demote[c[k]] < 0, "admitted job never abandoned");
      check(rt_dispatch_count[c[k]] == 3, "all pulses real-time");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Two real-time sites whose windows come far apart
  // ---------------------------------------------------------------------------
  // Each job gives up the real-time turn while it waits for its next window,
  // so every pulse starts within one pulse after its window arrives, and
  // neither job is abandoned. Demotion counts correlator occupancy only,
  // never the time spent waiting for windows.
  task automatic test_rt_sparse(input int stall_b, input bit expect_demote);
    const int SPACING = 3000;
    const int OFFSET = 750;
    const int PULSES_A = 3;
    const int PULSES_B = 6;
    int a;
    int b;
    int t0;
    int wait_cycles;
    int window_a[$];
    int window_b[$];
    int worst;
    reset_all();
    for (int s = 0; s < NUM_SITES; s++) backlog(s * CTX_PER_SITE);
    run(2000);
    a  = 1 * CTX_PER_SITE + 2;
    b  = (NUM_SITES > 2 ? 2 : 0) * CTX_PER_SITE + 2;
    t0 = cycle + 100;
    add_job(a, PULSES_A, 1, 0, 0);
    add_job(b, PULSES_B, 1, 1, stall_b);
    for (int i = 0; i < PULSES_A; i++) window_a.push_back(t0 + SPACING * i);
    for (int i = 0; i < PULSES_B; i++) window_b.push_back(t0 + OFFSET + SPACING * i);
    arrival[a] = window_a;
    arrival[b] = window_b;
    run(OFFSET + SPACING * PULSES_B + 2000);

    $display("tb_sched: sparse windows (stall %0d): waits A %0d, B %0d, B occupancy %0d", stall_b,
             t_first_mac[a] - t_ready[a], t_first_mac[b] - t_ready[b], rt_occ[b]);
    check(done_count[a] == PULSES_A && done_count[b] == PULSES_B, "both sparse jobs completed");
    check(n_rewind[a] == 0 && t_demote[a] < 0, "first sparse job neither abandoned nor demoted");
    check(rt_dispatch_count[a] == PULSES_A, "first sparse job ran every pulse as real-time");
    check(n_rewind[b] == 0, "second sparse job never abandoned");
    check(start_log[a].size() == PULSES_A && start_log[b].size() == PULSES_B,
          "every sparse pulse started once");

    // A pulse preempts background work at the first boundary after its load,
    // or after the hold when that work stalls, and never waits for the rest of
    // a background pulse. The two jobs never overlap.
    worst = 0;
    for (int i = 0; i < PULSES_A; i++) begin
      wait_cycles = start_log[a][i] - window_a[i];
      worst = (wait_cycles > worst) ? wait_cycles : worst;
      check(wait_cycles <= SPARSE_BOUND, $sformatf(
            "first sparse job pulse %0d waited %0d cycles", i, wait_cycles));
    end
    if (!expect_demote) begin
      check(t_demote[b] < 0, "second sparse job kept real-time");
      check(rt_dispatch_count[b] == PULSES_B, "second sparse job ran every pulse as real-time");
      for (int i = 0; i < PULSES_B; i++) begin
        wait_cycles = start_log[b][i] - window_b[i];
        worst = (wait_cycles > worst) ? wait_cycles : worst;
        check(wait_cycles <= SPARSE_BOUND, $sformatf(
              "second sparse job pulse %0d waited %0d cycles", i, wait_cycles));
      end
      $display(
          "tb_sched: sparse windows (stall %0d): worst pulse start %0d cycles after its window",
          stall_b, worst);
    end else begin
      // By then the job has existed for far longer than Q
      check(t_demote[b] >= 0, "stalled sparse job demoted");
      check(rt_occ_at_demote[b] >= QUANTUM - 2 && rt_occ_at_demote[b] <= QUANTUM + 2,
            "sparse job demoted after Q cycles of occupancy");
      check(t_demote[b] - window_b[0] > 2 * QUANTUM,
            "demotion came from occupancy, not elapsed time");
      check(bg_dispatch_count[b] >= 1, "demoted sparse job finished as background work");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Demotion after Q cycles of occupancy with nothing waiting
  // ---------------------------------------------------------------------------
  task automatic test_demotion();
    int c;
    reset_all();
    for (int s = 0; s < NUM_SITES; s++) backlog(s * CTX_PER_SITE);
    run(1500);
    c = 1 * CTX_PER_SITE + 1;
    add_job(c, 3, 1, 0, 400);
    avail[c] = 3;
    run(8000);
    $display("tb_sched: demotion at %0d cycles of real-time occupancy", rt_occ_at_demote[c]);
    check(t_demote[c] >= 0, "overrunning real-time job demoted");
    check(rt_occ_at_demote[c] >= QUANTUM - 2 && rt_occ_at_demote[c] <= QUANTUM + 2,
          "demotion after Q cycles of occupancy");
    check(n_rewind[c] == 0, "demotion without a waiter does not abandon");
    check(done_count[c] == 3 || !active[c], "demoted job completed");
  endtask

  // ---------------------------------------------------------------------------
  // Enable, site reset and global reset in mid-traffic
  // ---------------------------------------------------------------------------
  task automatic test_enable_and_reset();
    int n;
    reset_all();
    for (int s = 0; s < NUM_SITES; s++) backlog(s * CTX_PER_SITE);
    run(3000);
    global_enable = 0;
    run(2);
    n = log_site.size();
    run(3000);
    check(log_site.size() == n, "no dispatch while disabled");
    global_enable = 1;
    run(3000);
    check(log_site.size() > n, "dispatch resumes when enabled");

    site_rst[NUM_SITES-1] = 1;
    n = log_site.size();
    run(6000);
    for (int i = n; i < log_site.size(); i++) begin
      check(log_site[i] != NUM_SITES - 1 || NUM_SITES == 1, "no dispatch of a site in reset");
    end
    site_rst = '0;

    // Global reset with pulses in flight, then work in the first cycle
    run(777);
    rst_n <= @(posedge clk) 1'b0;
    run(1);
    rst_n <= @(posedge clk) 1'b1;
    next_slot.valid = 0;
    run_slot.valid = 0;
    susp_slot.valid = 0;
    n = log_site.size();
    run(1);
    run(40);
    check(log_site.size() > n, "dispatch in the first cycles after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Eviction in the cycle a real-time job becomes ready
  // ---------------------------------------------------------------------------
  // The probe makes a real-time job ready in the cycle after a background
  // pulse of another context than the running one enters the next slot. That
  // pulse is the only one of its context in the correlator, so the scheduler
  // must decide its eviction in that very cycle. The rewind strobe is
  // registered and names it one cycle later.
  bit probe_armed;
  int probe_rt_ctx;
  int probe_victim;
  int probe_cycle;
  bit probe_seen;
  bit probe_rewound;

  always @(posedge clk) begin
    if (rst_n && probe_armed && !probe_seen && disp_valid && disp_ready && !disp.rt) begin
      probe_seen <= 1'b1;
      probe_victim <= int'(disp.ctx);
      probe_cycle <= cycle;
      avail[probe_rt_ctx] <= 1;
    end
    if (rst_n && probe_seen && cycle == probe_cycle + 2) begin
      probe_rewound <= rewind_valid && int'(rewind_ctx) == probe_victim;
    end
  end

  task automatic test_evict_at_once();
    int c;
    reset_all();
    probe_armed   = 0;
    probe_seen    = 0;
    probe_rewound = 0;
    backlog(0);
    if (CTX_PER_SITE > 1) backlog(1);
    run(3000);
    c = ((NUM_SITES > 1) ? 1 : 0) * CTX_PER_SITE + 3 % CTX_PER_SITE;
    add_job(c, 1, 1, 0, 0);
    avail[c]     = 0;
    probe_rt_ctx = c;
    probe_armed  = 1;
    run(2000);
    probe_armed = 0;
    check(probe_seen, "no background dispatch seen by the eviction probe");
    $display("tb_sched: eviction probe: background pulse of context %0d at cycle %0d, rewound %0d",
             probe_victim, probe_cycle, probe_rewound);
    if (CTX_PER_SITE > 1) begin
      check(probe_rewound,
            "next-slot pulse not evicted in the cycle the real-time job became ready");
    end
    check(done_count[c] == 1 && t_first_mac[c] >= 0, "real-time job after the eviction completed");
    check(rt_dispatch_count[c] == 1, "real-time job ran as real-time");
  endtask

  // ---------------------------------------------------------------------------
  // Abandon of the real-time turn holder at every phase of its pulses
  // ---------------------------------------------------------------------------
  // Job A runs more coarse-then-fine pulses than fit in Q once its stalls are
  // counted, so it still holds the real-time turn with pulses left when job B
  // of another site reaches its limit. B becomes ready a little later on each
  // pass, which moves the abandon across the end of A's running pulse. The
  // correlator can then report the end of a pulse that the scheduler has
  // already given up.
  task automatic test_rt_abandon_phase(input int stall_a, input int first, input int passes);
    const int PULSES_A = 11;
    const int PULSES_B = 3;
    int a;
    int b;
    int wait_b;
    int worst;
    if (NUM_SITES < 2) return;
    a = 1 * CTX_PER_SITE + 1 % CTX_PER_SITE;
    b = (NUM_SITES > 2 ? 2 : 0) * CTX_PER_SITE + 1 % CTX_PER_SITE;
    worst = 0;
    for (int k = 0; k < passes; k++) begin
      reset_all();
      for (int s = 0; s < NUM_SITES; s++) backlog(s * CTX_PER_SITE);
      run(2000);
      add_job(a, PULSES_A, 1, 1, stall_a);
      avail[a] = PULSES_A;
      run(first + k);
      add_job(b, PULSES_B, 1, 0, 0);
      avail[b] = PULSES_B;
      run(6000);
      wait_b = t_first_mac[b] - t_ready[b];
      if (wait_b > worst) worst = wait_b;
      check(t_first_mac[b] >= 0, "waiting real-time job started");
      check(wait_b <= QUANTUM, $sformatf("phase %0d: waited %0d", first + k, wait_b));
      check(t_demote[b] < 0 && n_rewind[b] == 0, "waiting job kept real-time");
      check(t_demote[a] >= 0, "job over Q of occupancy demoted or abandoned");
      check(n_rewind[a] <= 1, "turn holder abandoned at most once");
      for (int i = 0; i < 60 && (done_count[a] != PULSES_A || done_count[b] != PULSES_B); i++) begin
        run(1000);
      end
      check(done_count[b] == PULSES_B && rt_dispatch_count[b] == PULSES_B,
            "waiting job ran every pulse as real-time");
      check(done_count[a] == PULSES_A, $sformatf("phase %0d: demoted job unfinished", first + k));
    end
    $display("tb_sched: abandon phases %0d to %0d (stall %0d): worst wait %0d cycles", first,
             first + passes - 1, stall_a, worst);
  endtask

  // ---------------------------------------------------------------------------
  // Wait limit across an interval with dispatch disabled
  // ---------------------------------------------------------------------------
  // Job A, which stalls on every pulse, holds the real-time turn when dispatch
  // is disabled after its tenth pulse. Its pulses drain and the background
  // pulse they suspended resumes, while job B of another site waits for over
  // Q. The disabled cycles do not count towards B's limit, so A is not
  // abandoned while dispatch is off, and B starts within Q of becoming ready
  // once they are left out. B becomes ready a little later on each pass.
  task automatic test_rt_limit_disabled(input int first, input int passes);
    const int PULSES_A = 11;
    const int PULSES_B = 3;
    int a;
    int b;
    int n;
    int t_disable;
    int t_enable;
    int waited;
    int worst;
    if (NUM_SITES < 2) return;
    worst = 0;
    a = 1 * CTX_PER_SITE + 1 % CTX_PER_SITE;
    b = (NUM_SITES > 2 ? 2 : 0) * CTX_PER_SITE + 1 % CTX_PER_SITE;
    for (int k = 0; k < passes; k++) begin
      reset_all();
      for (int s = 0; s < NUM_SITES; s++) backlog(s * CTX_PER_SITE);
      run(2000);
      add_job(a, PULSES_A, 1, 1, 20);
      avail[a] = PULSES_A;
      wait (t_ready[a] >= 0);
      run(first + k);
      add_job(b, PULSES_B, 1, 0, 0);
      avail[b] = PULSES_B;
      wait (rt_dispatch_count[a] == 10);
      to_falling_edge();
      global_enable = 0;
      t_disable = cycle;
      run(2);
      n = log_site.size();
      check(t_first_mac[b] < 0, "waiting job had not started when dispatch was disabled");
      wait (cycle > t_ready[b] + QUANTUM + 200);
      to_falling_edge();
      check(log_site.size() == n, "no dispatch while disabled");
      check(n_abandon[a] == 0, "turn holder abandoned for cycles with dispatch disabled");
      check(t_demote[b] < 0 && n_rewind[b] == 0, "waiting job kept real-time");
      t_enable = cycle;
      global_enable = 1;
      run(2000);
      waited = t_first_mac[b] - t_ready[b] - (t_enable - t_disable);
      if (waited > worst) worst = waited;
      check(t_first_mac[b] >= 0 && waited <= QUANTUM, $sformatf(
            "offset %0d: first MAC %0d enabled cycles after ready", first + k, waited));
      for (int i = 0; i < 60 && (done_count[a] != PULSES_A || done_count[b] != PULSES_B); i++) begin
        run(1000);
      end
      check(done_count[b] == PULSES_B && rt_dispatch_count[b] == PULSES_B,
            "waiting job ran every pulse as real-time");
      check(done_count[a] == PULSES_A, "job over Q finished as background work");
    end
    $display(
        "tb_sched: wait limit across disabled dispatch: offsets %0d to %0d, worst %0d enabled cycles",
        first, first + passes - 1, worst);
  endtask

  // ---------------------------------------------------------------------------
  // Real-time job left without room and without a pulse in flight
  // ---------------------------------------------------------------------------
  // The first pulse of job A stalls and the rest run at nominal speed, so its
  // occupancy ends close to Q with one pulse left. The stall grows by a cycle
  // on each pass, so on one of them the room rule forbids that pulse as
  // real-time work while no pulse of A is in the correlator to take its
  // occupancy to Q. A must be demoted and finish as background work, and every
  // backlogged site must keep its wait bound, counted here in the nominal work
  // dispatched to other sites between two pulses of the site.
  task automatic test_rt_no_room(input int first, input int passes);
    const int PULSES = 11;
    int a;
    int t0;
    int bound;
    int waited[NUM_SITES];
    int worst[NUM_SITES];
    if (NUM_SITES < 2) return;
    a = 1 * CTX_PER_SITE + 1 % CTX_PER_SITE;
    for (int k = 0; k < passes; k++) begin
      reset_all();
      for (int s = 0; s < NUM_SITES; s++) backlog(s * CTX_PER_SITE);
      run(2000);
      t0 = log_site.size();
      add_job(a, PULSES, 1, 1, first + k);
      avail[a] = PULSES;
      wait (rt_dispatch_count[a] == 1);
      to_falling_edge();
      stall[a] = 0;
      for (int i = 0; i < 30 && done_count[a] != PULSES; i++) run(1000);

      $display("tb_sched: no room (first stall %0d): %0d of %0d pulses, occupancy %0d", first + k,
               done_count[a], PULSES, rt_occ[a]);
      check(t_demote[a] >= 0, $sformatf(
            "first stall %0d: real-time job at occupancy %0d not demoted", first + k, rt_occ[a]));
      check(rt_occ_at_demote[a] <= QUANTUM + 2, "demoted by Q cycles of occupancy");
      check(n_rewind[a] == 0, "demotion without a waiter does not abandon");
      check(done_count[a] == PULSES, $sformatf(
            "first stall %0d: %0d of %0d pulses finished", first + k, done_count[a], PULSES));
      check(rt_dispatch_count[a] + bg_dispatch_count[a] == PULSES, "every pulse dispatched once");
      check(rt_dispatch_count[a] == rt_disp_at_demote[a], "no real-time pulse after demotion");

      for (int s = 0; s < NUM_SITES; s++) begin
        waited[s] = 0;
        worst[s]  = 0;
      end
      for (int i = t0; i < log_site.size(); i++) begin
        for (int s = 0; s < NUM_SITES; s++) begin
          if (s != log_site[i]) begin
            waited[s] += (log_ctx[i] == a) ? PULSE_WORK_CF : PULSE_WORK_EXH;
            if (waited[s] > worst[s]) worst[s] = waited[s];
          end else begin
            waited[s] = 0;
          end
        end
      end
      for (int s = 0; s < NUM_SITES; s++) begin
        bound = (NUM_SITES - 1) * (2 * QUANTUM + PULSE_WORK_EXH);
        for (int t = 0; t < NUM_SITES; t++) begin
          if (t != s) bound += CREDIT_UNIT * int'(weight[t]) + PULSE_WORK_EXH;
        end
        check(worst[s] <= bound, $sformatf(
              "site %0d waited %0d cycles of work, bound %0d", s, worst[s], bound));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Real-time job ready while dispatch is disabled for longer than Q
  // ---------------------------------------------------------------------------
  // The job becomes ready once the correlator has drained. Nothing stands in
  // front of it, so the long wait abandons and demotes nothing, and the job
  // runs as real-time once dispatch is enabled.
  task automatic test_rt_wait_disabled();
    const int PULSES = 3;
    int c;
    int n;
    int strobes;
    int t_enable;
    reset_all();
    for (int s = 0; s < NUM_SITES; s++) backlog(s * CTX_PER_SITE);
    run(3000);
    global_enable = 0;
    run(2);
    n = log_site.size();
    wait (!disp_valid && !next_slot.valid && !run_slot.valid && !susp_slot.valid);
    run(2);
    c = ((NUM_SITES > 1) ? 1 : 0) * CTX_PER_SITE + 2 % CTX_PER_SITE;
    add_job(c, PULSES, 1, 0, 0);
    avail[c] = PULSES;
    strobes  = 0;
    for (int i = 0; i < QUANTUM + 600; i++) begin
      run(1);
      if (rewind_valid || demote_valid) strobes++;
    end
    check(log_site.size() == n, "no dispatch while disabled");
    check(t_ready[c] >= 0 && cycle - t_ready[c] > QUANTUM, "real-time job ready for over Q");
    check(t_first_mac[c] < 0, "no MAC of the real-time job while disabled");
    check(strobes == 0, "no abandon or demotion while disabled");
    t_enable = cycle;
    global_enable = 1;
    run(4000);
    $display("tb_sched: real-time job ready while disabled: first MAC %0d cycles after enable",
             t_first_mac[c] - t_enable);
    check(t_first_mac[c] >= 0 && t_first_mac[c] - t_enable <= 64,
          "real-time job starts at once after enable");
    check(t_demote[c] < 0 && n_rewind[c] == 0, "job ready while disabled kept real-time");
    check(done_count[c] == PULSES && rt_dispatch_count[c] == PULSES,
          "job ready while disabled ran every pulse as real-time");
  endtask

  // ---------------------------------------------------------------------------
  // Two real-time jobs ready while dispatch is disabled for longer than Q
  // ---------------------------------------------------------------------------
  // The wait limit counts only cycles with dispatch enabled, so neither job
  // is abandoned when dispatch comes back, and the second one starts within Q
  // of the enable.
  task automatic test_rt_disabled_pair();
    const int PULSES = 3;
    int a;
    int b;
    int n;
    int strobes;
    int t_enable;
    int first;
    int second;
    if (NUM_SITES < 3) return;
    reset_all();
    for (int s = 0; s < NUM_SITES; s++) backlog(s * CTX_PER_SITE);
    run(3000);
    global_enable = 0;
    run(2);
    n = log_site.size();
    wait (!disp_valid && !next_slot.valid && !run_slot.valid && !susp_slot.valid);
    run(2);
    a = 1 * CTX_PER_SITE + 2 % CTX_PER_SITE;
    b = 2 * CTX_PER_SITE + 2 % CTX_PER_SITE;
    add_job(a, PULSES, 1, 0, 0);
    add_job(b, PULSES, 1, 0, 0);
    avail[a] = PULSES;
    avail[b] = PULSES;
    strobes  = 0;
    for (int i = 0; i < QUANTUM + 600; i++) begin
      run(1);
      if (rewind_valid || demote_valid) strobes++;
    end
    check(log_site.size() == n, "no dispatch while disabled");
    check(strobes == 0, "no abandon or demotion while disabled");
    t_enable = cycle;
    global_enable = 1;
    run(6000);
    first  = (t_first_mac[a] <= t_first_mac[b]) ? a : b;
    second = (first == a) ? b : a;
    $display(
        "tb_sched: two real-time jobs ready while disabled: first MACs %0d and %0d cycles after enable",
        t_first_mac[first] - t_enable, t_first_mac[second] - t_enable);
    check(t_first_mac[a] >= 0 && t_first_mac[b] >= 0, "both real-time jobs started");
    check(t_first_mac[first] - t_enable <= 64, "first job starts at once after enable");
    check(t_first_mac[second] - t_enable <= QUANTUM, "second job's first MAC within Q of enable");
    check(n_rewind[a] == 0 && n_rewind[b] == 0 && t_demote[a] < 0 && t_demote[b] < 0,
          "admitted jobs neither abandoned nor demoted");
    check(rt_dispatch_count[a] == PULSES && rt_dispatch_count[b] == PULSES,
          "both jobs ran every pulse as real-time");
  endtask

  // ---------------------------------------------------------------------------
  // Real-time job ready behind background work while dispatch is disabled
  // ---------------------------------------------------------------------------
  // The job cannot be dispatched, so the pulse in the next slot is not evicted
  // and the running pulse, which reaches its boundaries, is not abandoned.
  // Once dispatch is enabled the job preempts at a boundary.
  task automatic test_rt_disabled_bg();
    int c;
    int rewinds;
    int running;
    int t_enable;
    if (NUM_SITES < 2) return;
    reset_all();
    for (int s = 0; s < NUM_SITES; s++) backlog(s * CTX_PER_SITE);
    run(3000);
    global_enable = 0;
    wait (run_slot.valid && !run_slot.rt && run_slot.progress > 16 && next_slot.valid &&
          next_slot.ctx != run_slot.ctx);
    to_falling_edge();
    c = 1 * CTX_PER_SITE + 3 % CTX_PER_SITE;
    add_job(c, 1, 1, 0, 0);
    avail[c] = 1;
    rewinds  = 0;
    for (int k = 0; k < NUM_CTX; k++) rewinds += n_rewind[k];
    run(300);
    for (int k = 0; k < NUM_CTX; k++) rewinds -= n_rewind[k];
    check(rewinds == 0, "background pulse evicted or abandoned while dispatch was disabled");
    running = run_slot.ctx;
    rewinds = n_rewind[running];
    t_enable = cycle;
    global_enable = 1;
    run(2000);
    $display(
        "tb_sched: real-time job ready while disabled behind background work: first MAC %0d cycles after enable",
        t_first_mac[c] - t_enable);
    check(t_first_mac[c] >= 0 && t_first_mac[c] - t_enable <= 64,
          "real-time job preempts at once after enable");
    check(n_rewind[running] == rewinds, "running background pulse preempted, not abandoned");
    check(done_count[c] == 1 && rt_dispatch_count[c] == 1, "real-time job ran as real-time");
  endtask

  // ---------------------------------------------------------------------------
  // Real-time job that wins the turn back after waiting for a window
  // ---------------------------------------------------------------------------
  // Windows come a little less than one stalled pulse apart, so the job gives
  // up the turn after each dispatch and wins it back while its pulse still
  // runs. Its stalls take its occupancy towards Q, and no pulse may be
  // dispatched as real-time once the occupancy and the nominal work in flight
  // reach Q. Site 1 runs background work alone at the largest weight, so it
  // stays within its borrowing limit throughout.
  task automatic test_rt_room_return(input int spacing);
    const int PULSES = 3;
    const int STALL = 500;
    int a;
    int t0;
    if (NUM_SITES < 2) return;
    reset_all();
    weight[1] = 8'(255);
    backlog(1 * CTX_PER_SITE);
    run(2000);
    a  = 1 * CTX_PER_SITE + 1 % CTX_PER_SITE;
    t0 = cycle + 10;
    add_job(a, PULSES, 1, 0, STALL);
    for (int i = 0; i < PULSES; i++) arrival[a].push_back(t0 + spacing * i);
    for (int i = 0; i < 20 && done_count[a] != PULSES; i++) run(1000);
    $display(
        "tb_sched: turn won back (spacing %0d): %0d real-time pulses, occupancy %0d at demotion, %0d dispatches without room",
        spacing, rt_dispatch_count[a], rt_occ_at_demote[a], room_errors);
    check(room_errors == 0, "real-time pulse dispatched without room");
    check(rt_dispatch_count[a] >= 2, "the job won the turn back");
    check(done_count[a] == PULSES, "job finished");
    check(rt_dispatch_count[a] + bg_dispatch_count[a] == PULSES, "every pulse dispatched once");
    check(n_rewind[a] == 0, "no abandon without a waiter");
    check(t_demote[a] < 0 || rt_occ_at_demote[a] <= QUANTUM + 2,
          "demoted by Q cycles of occupancy");
  endtask

  // ---------------------------------------------------------------------------
  // Real-time jobs of a cold context
  // ---------------------------------------------------------------------------
  // Job A has its windows while its context stays cold for longer than Q, and
  // background pulses of another site stall in the correlator. A cold context
  // is not ready, so A is never picked, holds no turn and counts no wait, and
  // no stalled pulse is abandoned for it. Once warm, A starts within the
  // stall bound. Then job A goes cold once its first pulse runs, while job B
  // of a third site becomes ready. B runs within Q, and A, which holds nothing
  // while cold, is neither abandoned nor demoted and finishes as real-time.
  // No other context of A's site is ready here. The case with one is
  // test_drop_alone_rt.
  task automatic test_rt_cold();
    const int PULSES = 3;
    int sent;
    int a;
    int b;
    int bg;
    int strobes;
    int held;
    int wait_a;
    int wait_b;
    if (NUM_SITES < 3) return;
    reset_all();
    a  = 1 * CTX_PER_SITE + 1 % CTX_PER_SITE;
    b  = 2 * CTX_PER_SITE + 1 % CTX_PER_SITE;
    bg = 2 * CTX_PER_SITE;
    backlog(0);
    add_job(bg, 65535, 0, 0, 600);
    avail[bg] = BIG;
    stall_shift[bg] = 1;
    run(2000);
    cold[a] = 1;
    add_job(a, PULSES, 1, 0, 0);
    avail[a] = PULSES;
    strobes  = 0;
    held     = 0;
    for (int i = 0; i < QUANTUM + 600; i++) begin
      run(1);
      if (rewind_valid || demote_valid) strobes++;
      if ((dut.cur_valid_r && int'(dut.cur_ctx_r) == a) || dut.wait_r[a] != '0 ||
          dut.hold_r != '0) begin
        held++;
      end
    end
    check(rt_dispatch_count[a] == 0 && t_ready[a] < 0, "cold real-time job not dispatched");
    check(held == 0, "cold real-time job held a turn, a wait or a hold count");
    check(strobes == 0, "abandon or demotion while the only real-time job was cold");
    cold[a] = 0;
    run(3000);
    wait_a = t_first_mac[a] - t_ready[a];
    $display("tb_sched: real-time job of a cold context: first MAC %0d cycles after warm", wait_a);
    check(t_first_mac[a] >= 0 && wait_a <= 64, "real-time job starts once warm");
    check(t_demote[a] < 0 && n_rewind[a] == 0, "job of a cold context kept real-time");
    check(done_count[a] == PULSES && rt_dispatch_count[a] == PULSES,
          "job of a cold context ran every pulse as real-time");

    reset_all();
    a = 1 * CTX_PER_SITE + 1 % CTX_PER_SITE;
    b = 3 * CTX_PER_SITE + 1 % CTX_PER_SITE;
    for (int s = 0; s < NUM_SITES; s++) begin
      if (s != 1) backlog(s * CTX_PER_SITE);
    end
    run(2000);
    add_job(a, PULSES, 1, 0, 0);
    avail[a] = PULSES;
    wait (t_first_mac[a] >= 0);
    to_falling_edge();
    cold[a] = 1;
    add_job(b, PULSES, 1, 0, 0);
    avail[b] = PULSES;
    run(4);
    sent = rt_dispatch_count[a];
    held = 0;
    for (int i = 0; i < QUANTUM + 600; i++) begin
      run(1);
      if ((rewind_valid && int'(rewind_ctx) == a) || (demote_valid && int'(demote_ctx) == a) ||
          (dut.cur_valid_r && int'(dut.cur_ctx_r) == a) || dut.wait_r[a] != '0) begin
        held++;
      end
    end
    check(held == 0, "cold real-time job held a turn or a wait, or was abandoned");
    check(rt_dispatch_count[a] == sent, "no pulse of the cold context dispatched");
    cold[a] = 0;
    for (int i = 0; i < 10 && done_count[a] != PULSES; i++) run(1000);
    wait_b = t_first_mac[b] - t_ready[b];
    $display("tb_sched: real-time job beside a cold one: first MAC %0d cycles after ready", wait_b);
    check(t_first_mac[b] >= 0 && wait_b <= QUANTUM, "real-time job beside a cold one waited");
    check(t_demote[b] < 0 && n_rewind[b] == 0 && rt_dispatch_count[b] == PULSES,
          "real-time job beside a cold one kept real-time");
    check(t_demote[a] < 0 && n_rewind[a] == 0, "job that went cold kept real-time");
    check(done_count[a] == PULSES && rt_dispatch_count[a] == PULSES,
          "job that went cold ran every pulse as real-time");
  endtask

  // ---------------------------------------------------------------------------
  // Ready flag dropped alone within a backlogged site
  // ---------------------------------------------------------------------------
  // A template swap or a poisoned fill makes one context cold while the
  // other contexts of its site stay ready. Every site is backlogged on all
  // its contexts, and in half of the load cycles the probe makes the
  // registered pick cold, so that the pick goes stale, for 2 to 301 cycles.
  // One context of the site always stays warm, so the site stays backlogged
  // and its shares and the order of the sites follow the reference round
  // robin. The wait checker bound to the scheduler checks T_wait throughout.
  int drop_until[NUM_CTX];

  task automatic cold_expire();
    for (int c = 0; c < NUM_CTX; c++) begin
      if (cold[c] && cycle >= drop_until[c]) cold[c] = 0;
    end
  endtask

  function automatic int warm_beside(input int c);
    int first;
    int n;
    first = (c / CTX_PER_SITE) * CTX_PER_SITE;
    n = 0;
    for (int k = first; k < first + CTX_PER_SITE; k++) begin
      if (k != c && ready[k] && !cold[k]) n++;
    end
    return n;
  endfunction

  task automatic test_drop_alone_shares();
    const int WINDOW = 250000;
    int w[NUM_SITES];
    int seq[$];
    int bound;
    int drops;
    int drops_in_seq;
    int worst[NUM_SITES];
    int c;
    real ideal;
    real share;
    if (CTX_PER_SITE < 2) return;
    reset_all();
    void'($urandom(7));
    for (int s = 0; s < NUM_SITES; s++) begin
      w[s] = 64;
      weight[s] = 8'(w[s]);
      worst[s] = 0;
      for (int k = 0; k < CTX_PER_SITE; k++) backlog(s * CTX_PER_SITE + k);
    end
    for (int k = 0; k < NUM_CTX; k++) drop_until[k] = 0;
    drops = 0;
    drops_in_seq = 0;
    for (int i = 0; i < WARMUP + WINDOW; i++) begin
      if (i == WARMUP) measuring = 1;
      cold_expire();

      // The registered background pick goes cold in its load cycle
      if (dut.pick_valid_r && can_load() && !dut.pick_cur_r && !dut.pick_rt_r) begin
        c = int'(dut.pick_ctx_r);
        if (ready[c] && !cold[c] && warm_beside(c) > 0 && $urandom_range(1, 0) == 1) begin
          cold[c] = 1;
          drop_until[c] = cycle + 2 + $urandom_range(299, 0);
          drops++;
          if (log_site.size() < SEQ_CHECK) drops_in_seq++;
        end
      end
      run(1);
      for (int s = 0; s < NUM_SITES; s++) begin
        if (int'(dut.u_wait_sva.site_wait_r[s]) > worst[s]) begin
          worst[s] = int'(dut.u_wait_sva.site_wait_r[s]);
        end
      end
    end
    measuring = 0;
    for (int k = 0; k < NUM_CTX; k++) cold[k] = 0;

    $display(
        "tb_sched: dropped alone: %0d picks made cold, %0d of them in the first %0d dispatches",
        drops, drops_in_seq, SEQ_CHECK);
    check(drops_in_seq >= SEQ_CHECK / 4, "picks made cold in the checked dispatch order");
    for (int s = 0; s < NUM_SITES; s++) begin
      bound = 0;
      for (int t = 0; t < NUM_SITES; t++) begin
        if (t != s) bound += CREDIT_UNIT * w[t] + PULSE_WORK_EXH;
      end
      ideal = real'(WINDOW) * real'(w[s]) / real'(NUM_SITES * 64);
      share = real'(occ_site[s]);
      $display(
          "tb_sched: dropped alone: site %0d: %0d cycles, ideal %0.0f, error %0.2f %%, longest wait %0d of %0d",
          s, occ_site[s], ideal, 100.0 * (share - ideal) / ideal, worst[s], bound);
      check(share >= 0.98 * ideal && share <= 1.02 * ideal, $sformatf(
            "share of site %0d with picks made cold", s));
      check(worst[s] <= bound, $sformatf("wait of site %0d with picks made cold", s));
    end
    drr_sequence(w, SEQ_CHECK, seq);
    for (int i = 0; i < SEQ_CHECK; i++) begin
      check(log_site[i] == seq[i], $sformatf(
            "dropped alone: dispatch %0d went to site %0d, expected %0d", i, log_site[i], seq[i]));
    end
    foreach (log_rt[i]) check(log_rt[i] == 0, "background pulse dispatched as real-time");
  endtask

  // ---------------------------------------------------------------------------
  // Real-time job that goes cold while it holds the real-time turn
  // ---------------------------------------------------------------------------
  // Job A of site 1 holds the real-time turn with its first pulse in flight
  // when its template is swapped, while context B of the same site stays
  // backlogged with background work. With at_load set, A goes cold in the
  // load cycle of its second pulse, so the registered pick of the turn goes
  // stale. A cold job holds no turn and dispatches nothing, its pulse in
  // flight runs to its end, and B goes on in the turns of site 1. Once warm,
  // A takes the turn back, starts its next pulse within one lag-group
  // boundary and a switch, and ends as real-time, because nothing waits
  // behind it and its occupancy stays under Q.
  task automatic test_drop_alone_rt(input bit at_load);
    const int PULSES = 3;
    const int COLD = 6000;
    int a;
    int b;
    int sent;
    int b_before;
    int held;
    int strobes;
    int t_warm;
    int wait_next;
    if (NUM_SITES < 2 || CTX_PER_SITE < 2) return;
    reset_all();
    a = 1 * CTX_PER_SITE + 1;
    b = 1 * CTX_PER_SITE;
    for (int s = 0; s < NUM_SITES; s++) backlog(s * CTX_PER_SITE);
    run(2000);
    add_job(a, PULSES, 1, 0, 0);
    avail[a] = PULSES;
    if (at_load) begin
      for (int i = 0; i < 5000; i++) begin
        if (dut.pick_valid_r && dut.pick_cur_r && int'(dut.pick_ctx_r) == a && can_load()) break;
        run(1);
      end
      check(dut.pick_valid_r && dut.pick_cur_r && int'(dut.pick_ctx_r) == a && can_load(),
            "second pulse of the turn about to load");
    end else begin
      wait (rt_dispatch_count[a] == 1);
      to_falling_edge();
    end
    check(rt_dispatch_count[a] == 1 && dut.cur_valid_r && int'(dut.cur_ctx_r) == a,
          "real-time turn held with one pulse dispatched");
    check(ready[b], "background context of the same site ready");
    cold[a] = 1;
    sent = rt_dispatch_count[a] + bg_dispatch_count[a];
    b_before = bg_dispatch_count[b];
    held = 0;
    strobes = 0;
    for (int i = 0; i < COLD; i++) begin
      run(1);
      if (i >= 2 && dut.cur_valid_r && int'(dut.cur_ctx_r) == a) held++;
      if ((rewind_valid && int'(rewind_ctx) == a) || (demote_valid && int'(demote_ctx) == a)) begin
        strobes++;
      end
    end
    check(held == 0, "cold job kept the real-time turn");
    check(strobes == 0, "cold job abandoned or demoted with nothing waiting");
    check(rt_dispatch_count[a] + bg_dispatch_count[a] == sent,
          "pulse of a cold context dispatched");
    check(done_count[a] == 1, "pulse in flight when the job went cold finished");
    check(bg_dispatch_count[b] > b_before, "other context of the site served while one was cold");
    cold[a] = 0;
    t_warm  = cycle;
    for (int i = 0; i < 10 && done_count[a] != PULSES; i++) run(1000);
    wait_next = start_log[a][1] - t_warm;
    if (at_load) begin
      $display(
          "tb_sched: real-time turn dropped alone in the load cycle: next pulse %0d cycles after warm",
          wait_next);
    end else begin
      $display(
          "tb_sched: real-time turn dropped alone with a pulse in flight: next pulse %0d cycles after warm",
          wait_next);
    end
    check(start_log[a].size() == PULSES && wait_next <= 64, "next pulse started once warm");
    check(t_demote[a] < 0 && n_rewind[a] == 0, "job that went cold kept real-time");
    check(done_count[a] == PULSES && rt_dispatch_count[a] == PULSES,
          "job that went cold ran every pulse as real-time");
  endtask

  // ---------------------------------------------------------------------------
  // Work of an aborted job charged to its site
  // ---------------------------------------------------------------------------
  // Context 0 of site 1 runs a job of three pulses, and site 0 is backlogged.
  // The job is aborted while one of its pulses runs. In the first case the
  // site has no other work, so the pulse's unrun work is charged alone, one
  // cycle at a time, once the abandon has dropped it. In the second the
  // site has twice the weight and a backlogged sibling, whose pulse waits in
  // the next slot at the abort, so the unrun work is charged with the
  // sibling's work. The ledger checks the pending work and the deficit of
  // every site in every cycle.
  task automatic test_abort_charge(input bit shared);
    int a;
    int b;
    int limit;
    int done_before;
    bit found;
    if (NUM_SITES < 2 || CTX_PER_SITE < 2) return;
    reset_all();
    for (int s = 2; s < NUM_SITES; s++) weight[s] = 8'd0;
    weight[1] = shared ? 8'd128 : 8'd64;
    ledger_on = 1;
    a = CTX_PER_SITE;
    b = a + 1;
    backlog(0);
    if (shared) backlog(b);
    add_job(a, 3, 0, 0, 0);
    avail[a] = 3;

    // A pulse of the job in mid-run
    limit = cycle + 20000;
    found = 0;
    while (!found && cycle < limit) begin
      @(negedge clk);
      found = run_slot.valid && run_slot.ctx == a && run_slot.progress >= 96 &&
              run_slot.progress < PULSE_WORK_EXH - 96 && !susp_slot.valid;
      if (shared) found = found && next_slot.valid && next_slot.ctx == b;
    end
    check(found, "pulse of the aborted job in mid-run");
    done_before = done_count[a];
    aborting[a] = 1;
    abandon_pending[a] = 1;
    run(6000);

    if (shared) begin
      $display("tb_sched: abort beside a sibling pulse: %0d cycles of the pulse charged, %0d owed cycles, ledger checked in %0d cycles",
               abort_charged[a], ledger_owed_cycles, ledger_cycles);
    end else begin
      $display("tb_sched: abort of the site's only pulse: %0d cycles of the pulse charged, %0d owed cycles, ledger checked in %0d cycles",
               abort_charged[a], ledger_owed_cycles, ledger_cycles);
    end
    check(n_final[a] == 1, "one final abandon for the aborted job");
    check(!active[a] && done_count[a] == done_before, "aborted job ended without further pulses");
    check(ledger_owed_sets == 1, "site left owing by the abort");
    if (shared) begin
      check(bg_dispatch_count[b] > 4, "sibling served");
    end else begin
      check(ledger_owed_cycles == PULSE_WORK_EXH - abort_charged[a],
            "unrun work of the dropped pulse charged one cycle at a time");
    end
    check(bg_dispatch_count[0] > 4, "backlogged site served");
  endtask


  // ---------------------------------------------------------------------------
  // A site whose only work is real-time
  // ---------------------------------------------------------------------------
  // Sites 0 to 2 are backlogged and site 3 runs real-time jobs alone, far
  // apart, with nothing in the background. Site 3 is charged for every cycle
  // of its pulses and never holds the turn, so only the credit it gets when
  // the turn passes over it brings it back above the borrowing limit. Every
  // job must stay real-time and meet L_RT with k of 0, and the debt must stay
  // within 2Q plus one pulse.
  task automatic test_rt_only_site();
    const int JOBS = 6;
    const int PULSES = 3;
    const int SPACING = 20000;
    const int WINDOW_GAP = 20;
    int c;
    int t0;
    int latency;
    int worst;
    int debt;
    int deepest;
    reset_all();
    for (int s = 0; s < NUM_SITES - 1; s++) backlog(s * CTX_PER_SITE);
    run(8000);
    c = (NUM_SITES - 1) * CTX_PER_SITE;
    worst = 0;
    deepest = 0;
    for (int k = 0; k < JOBS; k++) begin
      t0 = cycle + 10;
      add_job(c, PULSES, 1, 0, 0);
      for (int i = 0; i < PULSES; i++) arrival[c].push_back(t0 + WINDOW_GAP * i);
      for (int i = 0; i < SPACING; i++) begin
        run(1);
        debt = -int'($signed(dut.deficit_r[NUM_SITES-1]));
        deepest = (debt > deepest) ? debt : deepest;
      end
      check(done_count[c] == PULSES && t_last_end[c] >= 0, "real-time-only job completed");
      latency = t_last_end[c] - t_ready[c];
      worst = (latency > worst) ? latency : worst;
      $display("tb_sched: real-time-only site, job %0d: last MAC %0d cycles after ready", k,
               latency);
      check(t_demote[c] < 0 && n_rewind[c] == 0, "real-time-only job neither demoted nor abandoned");
      check(rt_dispatch_count[c] == PULSES * (k + 1),
            $sformatf("job %0d of the real-time-only site ran every pulse as real-time", k));
      check(latency <= QUANTUM + PULSES * PULSE_WORK_EXH, "real-time-only job within L_RT");
    end
    $display("tb_sched: real-time-only site: worst %0d cycles, deepest debt %0d", worst, deepest);
    check(deepest <= 2 * QUANTUM + PULSE_WORK_EXH, "debt of the real-time-only site");
    check(bg_dispatch_count[c] == 0, "no pulse of the real-time-only site ran as background work");
  endtask

  // ---------------------------------------------------------------------------
  // Switch of every pulse of an admitted real-time job
  // ---------------------------------------------------------------------------
  // Each window comes after the pulse before it has ended, so every pulse
  // starts on an idle correlator, or preempts background work, and spends
  // SWITCH_MAX cycles before its first MAC cycle. The job is admitted by
  // 32 + N x W_pulse <= Q, and its switches take it past Q cycles in the
  // correlator, yet it must finish as real-time.
  task automatic test_rt_switch_each(input int pulses, input bit cf, input bit loaded);
    int c;
    int t0;
    int work;
    int spacing;
    reset_all();
    idle_switch = SWITCH_MAX;
    preempt_switch = SWITCH_MAX;
    work = cf ? PULSE_WORK_CF : PULSE_WORK_EXH;
    spacing = work + LOAD_CYCLES + SWITCH_MAX + 60;
    check(32 + pulses * work <= QUANTUM, "switch case is admitted");
    check(pulses * (work + SWITCH_MAX) > QUANTUM, "switch case exceeds Q with its switches");
    if (loaded) begin
      for (int s = 0; s < NUM_SITES; s++) if (s != 1) backlog(s * CTX_PER_SITE);
    end
    run(3000);
    c  = 1 * CTX_PER_SITE + 1 % CTX_PER_SITE;
    t0 = cycle + 10;
    add_job(c, pulses, 1, cf, 0);
    for (int i = 0; i < pulses; i++) arrival[c].push_back(t0 + spacing * i);
    run(spacing * pulses + 3000);
    $display(
        "tb_sched: switch per pulse (N %0d, %s, %s): occupancy %0d without switches, demoted %0d",
        pulses, cf ? "coarse-fine" : "exhaustive", loaded ? "loaded" : "idle", rt_occ[c],
        t_demote[c] >= 0);
    check(done_count[c] == pulses, "switch case completed");
    check(start_log[c].size() == pulses, "every pulse started once");
    check(rt_occ[c] <= pulses * work, "occupancy without switches within the nominal work");
    check(t_demote[c] < 0 && n_rewind[c] == 0, "admitted job with a switch per pulse kept real-time");
    check(rt_dispatch_count[c] == pulses, "every pulse of the switch case ran as real-time");
    check(room_errors == 0, "real-time pulse dispatched without room");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int equal  [NUM_SITES];
    int skewed [NUM_SITES];
    int skipped[NUM_SITES];
    watchdog_limit = 6000000;
    for (int s = 0; s < NUM_SITES; s++) equal[s] = 64;
    skewed[0] = 8;
    skewed[1] = 40;
    skewed[2] = 80;
    skewed[3] = 128;

    // Sites 1 to 3 need eight visits for a pulse, so the turn passes over all
    // three and comes back to site 0 while its last pulse is still uncharged
    for (int s = 0; s < NUM_SITES; s++) skipped[s] = 8;
    skipped[0] = 232;

    test_shares(equal, "equal");
    test_shares(skewed, "skewed");
    test_shares(skipped, "skipped");
    test_idle_clamp();
    test_alone_then_backlogged();
    test_rt_preempt(0, 64, "next slot evicted");
    test_rt_preempt(128, 64, "same context in next slot");
    test_evict_at_once();
    test_rt_behind_stall();
    test_rt_slow_load();
    test_rt_withdraw(16, 0);
    test_rt_withdraw(200, 6);
    test_withdraw_refund(0);
    test_withdraw_refund(1);
    test_withdraw_load();
    test_abort_charge(0);
    test_abort_charge(1);
    test_rt_two_sites(0, 0);
    test_rt_two_sites(400, 1);
    test_rt_three_sites();
    test_rt_sparse(0, 0);
    test_rt_sparse(100, 0);
    test_rt_sparse(250, 1);
    test_demotion();
    test_rt_abandon_phase(108, 16, 24);
    test_rt_limit_disabled(0, 44);
    test_rt_no_room(276, 20);
    test_rt_wait_disabled();
    test_rt_disabled_pair();
    test_rt_disabled_bg();
    test_rt_room_return(880);
    test_rt_room_return(960);
    test_rt_cold();
    test_rt_only_site();
    test_rt_switch_each(RT_PULSES_CF, 1, 0);
    test_rt_switch_each(RT_PULSES_CF, 1, 1);
    test_drop_alone_shares();
    test_drop_alone_rt(0);
    test_drop_alone_rt(1);
    test_enable_and_reset();

    $display("tb_sched: %0d passed, 0 failed", passed);
    $finish;
  end

endmodule
