// =============================================================================
// tb_fault.sv : site containment sequencer testbench
// =============================================================================

module tb_fault;
  import saw_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int NS = NUM_SITES;
  localparam int OP_SETTLE = 4;
  localparam int END_LIMIT = 600;
  localparam int HIST = 4;

  typedef enum int {
    PH_RUN,
    PH_ABORT,
    PH_HALTED
  } phase_e;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic [        NS-1:0] reset_req = '0;
  logic [        NS-1:0] restart_req = '0;
  logic [        NS-1:0] err_timeout = '0;
  logic [        NS-1:0] err_poison = '0;
  logic [        NS-1:0] err_bad_desc = '0;
  logic                  ring_valid = 1'b0;
  logic [    SITE_W-1:0] ring_site = '0;
  logic [RING_ERR_W-1:0] ring_code = '0;
  logic [        NS-1:0] seg_refused = '0;
  logic [        NS-1:0] claim_overrun = '0;
  logic [        NS-1:0] ctx_quiet = '0;
  logic [        NS-1:0] seg_flushed = '0;
  logic [        NS-1:0] tc_clean = '0;
  logic [        NS-1:0] q_quiet = '0;
  logic [        NS-1:0] inval_grant = '0;
  logic [        NS-1:0] inval_done = '0;
  logic [        NS-1:0] site_abort;
  logic [        NS-1:0] site_down;
  logic [        NS-1:0] site_keep;
  logic [        NS-1:0] seg_flush;
  logic [        NS-1:0] inval_req;
  logic [        NS-1:0] stat_clear;
  logic [        NS-1:0] halted;
  logic [        NS-1:0] halt;
  logic [        NS-1:0] restore;
  logic [   CAUSE_W-1:0] err_set            [NS];

  always #CLK_HALF clk = ~clk;

  saw_fault dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_reset_req     (reset_req),
      .i_restart_req   (restart_req),
      .i_err_timeout   (err_timeout),
      .i_err_poison    (err_poison),
      .i_err_bad_desc  (err_bad_desc),
      .i_ring_err_valid(ring_valid),
      .i_ring_err_site (ring_site),
      .i_ring_err_code (ring_code),
      .i_seg_refused   (seg_refused),
      .i_claim_overrun (claim_overrun),
      .i_ctx_quiet     (ctx_quiet),
      .i_seg_flushed   (seg_flushed),
      .i_tc_clean      (tc_clean),
      .i_q_quiet       (q_quiet),
      .o_site_abort    (site_abort),
      .o_site_down     (site_down),
      .o_site_keep     (site_keep),
      .o_seg_flush     (seg_flush),
      .o_tc_inval_req  (inval_req),
      .i_tc_inval_grant(inval_grant),
      .i_tc_inval_done (inval_done),
      .o_stat_clear    (stat_clear),
      .o_halted        (halted),
      .o_halt          (halt),
      .o_restore       (restore),
      .o_err_set       (err_set)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;
  int cycle = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("tb_fault: FAIL at cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // Fixed-seed generator, so every run draws the same traffic
  int unsigned rng_state = 32'h1;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int range(input int lo, input int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Unit stand-ins
  // ---------------------------------------------------------------------------
  // Each abort draws how long the job table takes to drain, how long the
  // window buffer, the cache and the rings take to go quiet, and whether the
  // site held any segment or line when it began.
  int ctx_delay      [NS];
  int seg_delay      [NS];
  int tc_delay       [NS];
  int q_delay        [NS];
  int grant_delay    [NS];
  int done_delay     [NS];
  bit held_seg       [NS];
  bit held_line      [NS];
  int down_count     [NS];
  int up_lag         [NS];
  int flush_count    [NS];
  int abort_count    [NS];
  int req_count      [NS];
  int wait_count     [NS];
  int since_done     [NS];
  bit op_pending     [NS];
  bit op_taken       [NS];

  // Knobs for the directed cases. A glitch drops one quiet report for a
  // cycle, which the sequencer must see again before it ends the abort.
  int max_delay = 40;
  int glitch_pct = 0;

  function automatic void draw_delays(input int s);
    ctx_delay[s]   = range(0, max_delay);
    seg_delay[s]   = range(0, max_delay);
    tc_delay[s]    = range(1, 6);
    q_delay[s]     = range(0, max_delay);
    grant_delay[s] = range(0, 5);
    done_delay[s]  = range(1, 6);
    held_seg[s]    = range(0, 1) == 1;
    held_line[s]   = range(0, 1) == 1;
  endfunction

  // Drive the quiet reports for the next rising edge from the outputs just
  // seen. The job table answers only after it has seen the site go down,
  // and keeps reporting quiet for a cycle after the site comes back.
  function automatic void drive_standins(input int s);
    if (site_down[s]) begin
      down_count[s]++;
      up_lag[s] = (down_count[s] > ctx_delay[s]) ? 2 : 0;
    end else begin
      down_count[s] = 0;
      if (up_lag[s] > 0) up_lag[s]--;
    end
    ctx_quiet[s] = (site_down[s] && (down_count[s] > ctx_delay[s])) || (up_lag[s] > 0);

    if (seg_flush[s]) flush_count[s]++;
    else flush_count[s] = 0;
    seg_flushed[s] = seg_flush[s] ?
        (!held_seg[s] || (flush_count[s] > seg_delay[s])) : (range(0, 3) == 0);

    if (site_abort[s]) abort_count[s]++;
    else abort_count[s] = 0;
    q_quiet[s] = site_abort[s] ? (abort_count[s] > q_delay[s]) : (range(0, 1) == 1);
    if (site_abort[s] && range(0, 99) < glitch_pct) begin
      q_quiet[s] = 1'b0;
    end

    // Invalidate handshake: grant after a delay, the op is taken later
    inval_grant[s] = 1'b0;
    inval_done[s]  = 1'b0;
    if (inval_req[s] && !op_pending[s]) begin
      if (req_count[s] >= grant_delay[s]) begin
        inval_grant[s] = 1'b1;
        op_pending[s]  = 1'b1;
        wait_count[s]  = 0;
        req_count[s]   = 0;
      end else begin
        req_count[s]++;
      end
    end else if (op_pending[s]) begin
      wait_count[s]++;
      if (wait_count[s] > done_delay[s]) begin
        inval_done[s] = 1'b1;
        op_pending[s] = 1'b0;
        op_taken[s]   = 1'b1;
        since_done[s] = 0;
      end
    end
    if (!op_pending[s] && op_taken[s]) since_done[s]++;

    // Lines go only when the invalidate has been taken and has had time
    if (site_abort[s] || halted[s]) begin
      tc_clean[s] = !held_line[s] || (op_taken[s] && since_done[s] > tc_delay[s]);
    end else begin
      tc_clean[s] = range(0, 1) == 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expectation
  // ---------------------------------------------------------------------------
  phase_e               phase             [     NS];
  bit                   keep_exp          [     NS];
  bit                   site_err_exp      [     NS];
  bit                   err_pipe          [     NS];
  logic   [CAUSE_W-1:0] cause_exp         [     NS];
  int                   abort_age         [     NS];
  bit                   drained_seen      [     NS];
  int                   drained_at        [     NS];
  bit                   flush_prev        [     NS];
  bit                   prev_halt         [     NS];
  bit                   prev_restore      [     NS];
  bit                   prev_reset        [     NS];
  bit                   prev_restart      [     NS];
  bit                   quiet_hist        [     NS] [HIST];
  bit                   ctx_hist          [     NS] [HIST];
  bit                   done_seen         [     NS];
  int                   done_age          [     NS];
  int                   ends_restore      [     NS];
  int                   ends_halt         [     NS];
  int                   abort_cycle       [     NS];
  bit                   flush_entered     [     NS];
  bit                   from_halted       [     NS];
  int                   abort_floor       [      2];

  // Coverage of the directed requirements
  int                   reset_in_state    [      5];
  int                   cause_seen        [CAUSE_W];
  int                   both_sites = 0;
  int                   clean_retreat = 0;
  int                   state_seen        [     NS];

  function automatic void model_reset();
    for (int s = 0; s < NS; s++) begin
      phase[s]         = PH_RUN;
      keep_exp[s]      = 0;
      site_err_exp[s]  = 0;
      err_pipe[s]      = 0;
      cause_exp[s]     = '0;
      abort_age[s]     = 0;
      abort_cycle[s]   = 0;
      flush_entered[s] = 1;
      drained_seen[s]  = 0;
      flush_prev[s]    = 0;
      prev_halt[s]     = 0;
      prev_restore[s]  = 0;
      prev_reset[s]    = 0;
      prev_restart[s]  = 0;
      done_seen[s]     = 0;
      done_age[s]      = 0;
      op_pending[s]    = 0;
      op_taken[s]      = 0;
      req_count[s]     = 0;
      wait_count[s]    = 0;
      since_done[s]    = 0;
      down_count[s]    = 0;
      up_lag[s]        = 0;
      flush_count[s]   = 0;
      abort_count[s]   = 0;
      for (int h = 0; h < HIST; h++) begin
        quiet_hist[s][h] = 0;
        ctx_hist[s][h]   = 0;
      end
      draw_delays(s);
    end
  endfunction

  // Outputs after a rising edge against the inputs of the edge before. The
  // registered error causes show one edge after their strobes, and a ring
  // error aborts the site one edge after that.
  function automatic void check_site(input int s);
    phase_e prior_phase;
    prior_phase = phase[s];

    check(err_set[s] == cause_exp[s], $sformatf(
          "site %0d ERR_CAUSE set %05b expected %05b", s, err_set[s], cause_exp[s]));

    case (phase[s])
      PH_RUN: begin
        if (prev_reset[s] || err_pipe[s]) begin
          phase[s]         = PH_ABORT;
          keep_exp[s]      = !prev_reset[s];
          abort_age[s]     = 0;
          abort_cycle[s]   = 0;
          flush_entered[s] = 0;
          from_halted[s]   = 0;
          drained_seen[s]  = 0;
          done_seen[s]     = 0;
          op_taken[s]      = 0;
          draw_delays(s);
        end
      end
      PH_ABORT: begin
        if (prev_halt[s]) begin
          phase[s] = PH_HALTED;
          ends_halt[s]++;
        end else if (prev_restore[s]) begin
          phase[s] = PH_RUN;
          ends_restore[s]++;
        end else if (prev_reset[s]) begin
          keep_exp[s] = 0;
        end
      end
      PH_HALTED: begin
        if (prev_reset[s]) begin
          phase[s]         = PH_ABORT;
          keep_exp[s]      = 0;
          abort_age[s]     = 0;
          abort_cycle[s]   = 0;
          flush_entered[s] = 0;
          from_halted[s]   = 1;
          drained_seen[s]  = 0;
          done_seen[s]     = 0;
          op_taken[s]      = 0;
          draw_delays(s);
        end else if (prev_restart[s]) begin
          phase[s] = PH_RUN;
        end
      end
      default: ;
    endcase

    check(site_abort[s] == (phase[s] == PH_ABORT), $sformatf(
          "site %0d IN_RESET %0d in phase %s", s, site_abort[s], phase[s].name()));
    check(site_down[s] == (phase[s] != PH_RUN), $sformatf(
          "site %0d down %0d in phase %s", s, site_down[s], phase[s].name()));
    check(halted[s] == (phase[s] == PH_HALTED), $sformatf(
          "site %0d HALTED %0d in phase %s", s, halted[s], phase[s].name()));
    if (phase[s] == PH_ABORT) begin
      check(site_keep[s] == keep_exp[s], $sformatf(
            "site %0d keep %0d expected %0d", s, site_keep[s], keep_exp[s]));
    end
    check(stat_clear[s] == (site_abort[s] && !site_keep[s]), $sformatf(
          "site %0d statistics clear", s));
    if (phase[s] == PH_HALTED) begin
      check(seg_flush[s], $sformatf("site %0d keeps its flush while halted", s));
    end
    if (phase[s] == PH_RUN) begin
      check(!seg_flush[s] && !inval_req[s], $sformatf("site %0d flush or invalidate in RUN", s));
    end

    // The segment flush starts only after the job table has drained, and
    // the cache invalidate is asked for only during the flush.
    if (seg_flush[s] && !flush_prev[s]) begin
      check(phase[s] == PH_ABORT && drained_seen[s] && ctx_hist[s][1], $sformatf(
            "site %0d flush before the job table drained (%s %0d %0d%0d%0d)",
            s,
            phase[s].name(),
            drained_seen[s],
            ctx_hist[s][0],
            ctx_hist[s][1],
            ctx_hist[s][2]
            ));
    end
    if (inval_req[s]) begin
      check(phase[s] == PH_ABORT && seg_flush[s], $sformatf(
            "site %0d invalidate outside the flush", s));
    end

    // ABORT ends after its first cycle, counted from 0, that is at least 4
    // and follows a cycle with the job table drained. The first FLUSH cycle
    // is the one that asks for the cache invalidate.
    if (phase[s] == PH_ABORT && !flush_entered[s]) begin
      bit flush_due;
      if (prior_phase == PH_ABORT) abort_cycle[s]++;
      flush_due = (abort_cycle[s] >= 5) && ctx_hist[s][1];
      check(inval_req[s] == flush_due, $sformatf(
            "site %0d invalidate %0d in abort cycle %0d, expected %0d",
            s,
            inval_req[s],
            abort_cycle[s],
            flush_due
            ));
      if (flush_due && abort_cycle[s] == 5) begin
        abort_floor[from_halted[s]]++;
      end
      flush_entered[s] = inval_req[s] || flush_due;
    end
    if (phase[s] == PH_ABORT && prior_phase == PH_ABORT) begin
      abort_age[s]++;
      check(abort_age[s] < END_LIMIT, $sformatf("site %0d abort does not end", s));
    end
    flush_prev[s] = seg_flush[s];
  endfunction

  // Halt and restore are decided in the cycle before the edge that ends the
  // abort, from the current reset request.
  function automatic void check_end(input int s);
    bit finishing;
    finishing = halt[s] || restore[s];
    check(!(halt[s] && restore[s]), $sformatf("site %0d halt and restore together", s));
    if (finishing) begin
      check(phase[s] == PH_ABORT, $sformatf("site %0d ends an abort it is not in", s));
      check(!reset_req[s], $sformatf("site %0d ends in the cycle of a reset request", s));
      check(halt[s] == keep_exp[s], $sformatf(
            "site %0d ends with %s, expected %s",
            s,
            halt[s] ? "halt" : "restore",
            keep_exp[s] ? "halt" : "restore"
            ));
      check(quiet_hist[s][1] && quiet_hist[s][2], $sformatf(
            "site %0d ends before every unit reported quiet", s));
      check(done_seen[s] && !op_pending[s] && done_age[s] >= OP_SETTLE, $sformatf(
            "site %0d ends prior_phase the cache invalidate settled (%0d cycles)", s, done_age[s]));
      check(seg_flush[s], $sformatf("site %0d ends without its flush", s));
    end
    prev_halt[s]    = halt[s];
    prev_restore[s] = restore[s];
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  bit                    pend_reset          [NS];
  bit                    pend_restart        [NS];
  bit                    pend_timeout        [NS];
  bit                    pend_poison         [NS];
  bit                    pend_bad            [NS];
  bit                    pend_device         [NS];
  int                    arm_state           [NS];
  int                    pend_ring_site = -1;
  logic [RING_ERR_W-1:0] pend_ring_code = '0;

  // One cycle: check what the last edge produced, drive the next inputs,
  // then judge the strobes that the next edge will take.
  task automatic step();
    @(negedge clk);
    cycle++;
    if (rst_n) begin
      for (int s = 0; s < NS; s++) begin
        check_site(s);
      end
    end

    // Expected causes of the next edge
    for (int s = 0; s < NS; s++) begin
      cause_exp[s] = '0;
      cause_exp[s][CAUSE_TIMEOUT] = pend_timeout[s];
      cause_exp[s][CAUSE_POISON] = pend_poison[s];
      cause_exp[s][CAUSE_BAD_DESC] = pend_bad[s];
      if (pend_ring_site == s) begin
        cause_exp[s][CAUSE_DESC_FETCH] = pend_ring_code[0];
        cause_exp[s][CAUSE_CPL_WRITE]  = pend_ring_code[1];
      end
      for (int b = 0; b < CAUSE_W; b++) begin
        if (cause_exp[s][b]) cause_seen[b]++;
      end
      // Ring errors reach the sequencer one edge after their strobe
      err_pipe[s]     = site_err_exp[s];
      site_err_exp[s] = (pend_ring_site == s) && (pend_ring_code != '0);
    end

    // Inputs for the next edge
    ring_valid = pend_ring_site >= 0;
    ring_site  = SITE_W'((pend_ring_site >= 0) ? pend_ring_site : 0);
    ring_code  = pend_ring_code;
    for (int s = 0; s < NS; s++) begin
      if (state_seen[s] == int'(FAULT_CLEAN) && dut.state_r[s] == FAULT_FLUSH) clean_retreat++;
      state_seen[s] = int'(dut.state_r[s]);
      // A request armed for a state goes out in the cycle the state is held,
      // so the rising edge that takes it still sees that state.
      if (arm_state[s] >= 0 && int'(dut.state_r[s]) == arm_state[s]) begin
        pend_reset[s] = 1;
        arm_state[s]  = -1;
      end
      reset_req[s]     = pend_reset[s];
      restart_req[s]   = pend_restart[s];
      err_timeout[s]   = pend_timeout[s];
      err_poison[s]    = pend_poison[s];
      err_bad_desc[s]  = pend_bad[s];
      seg_refused[s]   = pend_device[s];
      claim_overrun[s] = pend_device[s] && range(0, 1) == 1;
      prev_reset[s]    = pend_reset[s];
      prev_restart[s]  = pend_restart[s];
      if (pend_reset[s]) begin
        reset_in_state[int'(dut.state_r[s])]++;
      end
      pend_reset[s]   = 0;
      pend_restart[s] = 0;
      pend_timeout[s] = 0;
      pend_poison[s]  = 0;
      pend_bad[s]     = 0;
      pend_device[s]  = 0;
      drive_standins(s);
      for (int h = HIST - 1; h > 0; h--) begin
        quiet_hist[s][h] = quiet_hist[s][h-1];
        ctx_hist[s][h]   = ctx_hist[s][h-1];
      end
      quiet_hist[s][0] = ctx_quiet[s] && seg_flushed[s] && tc_clean[s] && q_quiet[s];
      ctx_hist[s][0]   = ctx_quiet[s];
      if (ctx_quiet[s] && site_down[s] && down_count[s] > ctx_delay[s]) drained_seen[s] = 1;
      if (inval_done[s]) begin
        done_seen[s] = 1;
        done_age[s]  = 0;
      end else begin
        done_age[s]++;
      end
      if (inval_grant[s]) done_seen[s] = 0;
    end
    pend_ring_site = -1;
    pend_ring_code = '0;

    #1;
    if (rst_n) begin
      for (int s = 0; s < NS; s++) begin
        check_end(s);
      end
    end
  endtask

  task automatic run(input int n);
    repeat (n) step();
  endtask

  task automatic apply_reset();
    rst_n         = 1'b0;
    reset_req     = '0;
    restart_req   = '0;
    err_timeout   = '0;
    err_poison    = '0;
    err_bad_desc  = '0;
    ring_valid    = 1'b0;
    seg_refused   = '0;
    claim_overrun = '0;
    inval_grant   = '0;
    inval_done    = '0;
    repeat (3) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
  endtask

  task automatic wait_phase(input int s, input phase_e p, input int limit);
    int n;
    n = 0;
    while (phase[s] != p && n < limit) begin
      step();
      n++;
    end
    check(phase[s] == p, $sformatf("site %0d reaches %s", s, p.name()));
  endtask

  task automatic reset_in(input int s, input fault_state_e st, input int limit);
    int n;
    n = 0;
    arm_state[s] = int'(st);
    while (arm_state[s] >= 0 && n < limit) begin
      step();
      n++;
    end
    check(arm_state[s] < 0, $sformatf("site %0d reset in state %s", s, st.name()));
    arm_state[s] = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  // Every cause alone, on every site. Job-level causes and device faults only
  // set their bit (device faults none), and site-level causes halt the site.
  task automatic case_each_cause();
    $display("tb_fault: case each cause from cycle %0d", cycle);
    for (int s = 0; s < NS; s++) begin
      for (int c = 0; c < 6; c++) begin
        case (c)
          0: pend_timeout[s] = 1;
          1: pend_poison[s] = 1;
          2: pend_bad[s] = 1;
          3: pend_device[s] = 1;
          4: begin
            pend_ring_site = s;
            pend_ring_code = 2'b01;
          end
          default: begin
            pend_ring_site = s;
            pend_ring_code = 2'b10;
          end
        endcase
        run(4);
        if (c < 4) begin
          check(phase[s] == PH_RUN, $sformatf("site %0d keeps running after cause %0d", s, c));
        end else begin
          wait_phase(s, PH_HALTED, END_LIMIT);
          run(range(1, 20));
          pend_restart[s] = 1;
          run(2);
          check(phase[s] == PH_RUN, $sformatf("site %0d restarts", s));
        end
        for (int t = 0; t < NS; t++) begin
          if (t != s) begin
            check(phase[t] == PH_RUN, $sformatf("site %0d untouched by site %0d", t, s));
          end
        end
      end
    end
  endtask

  // A reset request in each sequencer state
  task automatic case_reset_in_every_state();
    fault_state_e targets[5];
    $display("tb_fault: case reset in every state from cycle %0d", cycle);
    targets = '{FAULT_RUN, FAULT_ABORT, FAULT_FLUSH, FAULT_CLEAN, FAULT_HALTED};
    for (int s = 0; s < NS; s++) begin
      foreach (targets[i]) begin
        for (int by_error = 0; by_error < 2; by_error++) begin
          if (targets[i] != FAULT_RUN) begin
            if (by_error == 1 || targets[i] == FAULT_HALTED) begin
              pend_ring_site = s;
              pend_ring_code = 2'b01;
            end else begin
              pend_reset[s] = 1;
            end
          end
          reset_in(s, targets[i], END_LIMIT);
          step();
          wait_phase(s, PH_RUN, END_LIMIT);
          check(phase[s] == PH_RUN && !site_down[s], $sformatf(
                "site %0d back from a reset in %s", s, targets[i].name()));
          run(range(1, 10));
        end
      end
    end
  endtask

  // Two sites at once, one reset and one error, started together and apart
  task automatic case_two_sites();
    $display("tb_fault: case two sites from cycle %0d", cycle);
    for (int k = 0; k < 8; k++) begin
      int a;
      int b;
      a = range(0, NS - 1);
      b = (a + range(1, NS - 1)) % NS;
      pend_reset[a] = 1;
      if (k % 2 == 1) run(range(1, 30));
      pend_ring_site = b;
      pend_ring_code = 2'(range(1, 3));
      run(3);
      if (phase[a] == PH_ABORT && phase[b] == PH_ABORT) both_sites++;
      wait_phase(a, PH_RUN, END_LIMIT);
      wait_phase(b, PH_HALTED, END_LIMIT);
      check(ends_restore[a] > 0 && ends_halt[b] > 0, "both sequences finishing");
      pend_restart[b] = 1;
      run(3);
    end
  endtask

  // Errors while a reset runs, and a reset while an error abort runs
  task automatic case_error_during_reset();
    $display("tb_fault: case error during a reset from cycle %0d", cycle);
    for (int s = 0; s < NS; s++) begin
      pend_reset[s] = 1;
      run(range(2, 10));
      pend_ring_site  = s;
      pend_ring_code  = 2'b11;
      pend_timeout[s] = 1;
      run(1);
      pend_poison[s] = 1;
      run(1);
      wait_phase(s, PH_RUN, END_LIMIT);
      check(ends_restore[s] > 0, $sformatf("site %0d reset ends with a restore", s));
      pend_ring_site = s;
      pend_ring_code = 2'b10;
      run(range(3, 12));
      pend_reset[s] = 1;
      run(2);
      wait_phase(s, PH_RUN, END_LIMIT);
    end
  endtask

  // Random traffic on one seed
  task automatic case_random(input int unsigned seed, input int cycles);
    $display("tb_fault: case random seed %0d from cycle %0d", seed, cycle);
    rng_state  = seed;
    max_delay  = 60;
    glitch_pct = 5;
    for (int n = 0; n < cycles; n++) begin
      for (int s = 0; s < NS; s++) begin
        int pick;
        pick = range(0, 999);
        if (pick < 4) pend_reset[s] = 1;
        else if (pick < 30) pend_timeout[s] = 1;
        else if (pick < 50) pend_poison[s] = 1;
        else if (pick < 60) pend_bad[s] = 1;
        else if (pick < 100) pend_device[s] = 1;
        else if (pick < 140 && phase[s] == PH_HALTED) pend_restart[s] = 1;
        else if (pick < 150) pend_restart[s] = 1;
      end
      if (range(0, 199) == 0) begin
        pend_ring_site = range(0, NS - 1);
        pend_ring_code = 2'(range(1, 3));
      end
      step();
    end
    max_delay  = 40;
    glitch_pct = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    for (int s = 0; s < NS; s++) begin
      ends_restore[s] = 0;
      ends_halt[s]    = 0;
      pend_reset[s]   = 0;
      pend_restart[s] = 0;
      pend_timeout[s] = 0;
      pend_poison[s]  = 0;
      pend_bad[s]     = 0;
      pend_device[s]  = 0;
      arm_state[s]    = -1;
      state_seen[s]   = 0;
    end
    foreach (reset_in_state[i]) reset_in_state[i] = 0;
    foreach (cause_seen[i]) cause_seen[i] = 0;
    foreach (abort_floor[i]) abort_floor[i] = 0;
    model_reset();
    apply_reset();
    run(5);

    case_each_cause();
    case_reset_in_every_state();
    case_two_sites();
    case_error_during_reset();
    case_random(32'h0000_1234, 20000);
    case_random(32'h00C0_FFEE, 20000);
    apply_reset();
    run(3);
    case_random(32'h5A5A_0001, 20000);

    // The cases above must have reached what they were written for
    foreach (reset_in_state[i]) begin
      fault_state_e st;
      st = fault_state_e'(i);
      check(reset_in_state[i] > 0, $sformatf("a reset request met state %s", st.name()));
    end
    foreach (cause_seen[i]) begin
      check(cause_seen[i] > 0, $sformatf("cause bit %0d was raised", i));
    end
    check(both_sites > 0, "two sites aborted at once");
    check(clean_retreat > 0, "a quiet report dropped in CLEAN");
    check(abort_floor[0] > 0, "an abort from RUN ended at its shortest");
    check(abort_floor[1] > 0, "an abort from HALTED ended at its shortest");

    $display("tb_fault: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_fault: failures");
    end
    $finish;
  end

  initial begin
    #(CLK_HALF * 2 * 2_000_000);
    $display("tb_fault: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_fault: time-out");
  end

endmodule
