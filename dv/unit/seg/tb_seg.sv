// =============================================================================
// tb_seg.sv : window buffer unit testbench
// =============================================================================

module tb_seg;
  import saw_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int WATCHDOG = 400000;
  localparam int MAX_COUNT = CTX_PER_SITE;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                    clk = 1'b0;
  logic                    rst_n;

  logic    [NUM_PORTS-1:0] alloc_req;
  logic    [NUM_PORTS-1:0] alloc_ack;
  logic    [NUM_PORTS-1:0] alloc_ok;
  seg_id_t                 alloc_seg     [NUM_PORTS];
  logic    [NUM_PORTS-1:0] wr_valid;
  logic    [NUM_PORTS-1:0] wr_ready;
  seg_wr_t                 wr            [NUM_PORTS];
  logic                    commit_valid;
  commit_t                 commit;
  logic                    claim_valid;
  claim_t                  claim;
  logic                    release_valid;
  seg_id_t                 release_seg;
  logic                    ld_valid;
  seg_rd_t                 ld;
  logic                    ld_data_valid;
  row_t                    ld_data;
  logic    [SEG_CNT_W-1:0] reserve       [NUM_SITES];
  logic    [SEG_CNT_W-1:0] quota         [NUM_SITES];
  logic    [NUM_SITES-1:0] site_flush;
  logic    [NUM_SITES-1:0] site_flushed;
  logic    [SEG_CNT_W-1:0] free_count;
  logic    [SEG_CNT_W-1:0] site_used     [NUM_SITES];

  always #CLK_HALF clk = ~clk;

  saw_seg dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_alloc_req    (alloc_req),
      .o_alloc_ack    (alloc_ack),
      .o_alloc_ok     (alloc_ok),
      .o_alloc_seg    (alloc_seg),
      .i_wr_valid     (wr_valid),
      .o_wr_ready     (wr_ready),
      .i_wr           (wr),
      .o_commit_valid (commit_valid),
      .o_commit       (commit),
      .i_claim_valid  (claim_valid),
      .i_claim        (claim),
      .i_release_valid(release_valid),
      .i_release_seg  (release_seg),
      .i_ld_valid     (ld_valid),
      .i_ld           (ld),
      .o_ld_data_valid(ld_data_valid),
      .o_ld_data      (ld_data),
      .i_reserve      (reserve),
      .i_quota        (quota),
      .i_site_flush   (site_flush),
      .o_site_flushed (site_flushed),
      .o_free_count   (free_count),
      .o_site_used    (site_used)
  );

  // ---------------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------------
  int passed = 0;
  int cycle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      $display("tb_seg: FAIL at cycle %0d: %s", cycle, what);
      $fatal(1, "tb_seg: %0d passed, 1 failed", passed);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_seg: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef enum int {
    M_FREE,
    M_WRITING,
    M_CLAIMING,
    M_COMMITTED
  } mstate_e;

  mstate_e m_state           [  NUM_SEG];
  int      m_owner           [  NUM_SEG];
  int      m_ref             [  NUM_SEG];
  bit      m_pend            [  NUM_SEG];
  row_t    m_mem             [  NUM_SEG] [SEG_ROWS];
  int      m_held            [NUM_SITES];
  int      m_pend_site       [NUM_SITES];
  int      m_unpushed;
  int      m_events_old;
  int      m_pushed;
  int      m_event_stamp     [        $];
  int      last_resync_cycle;

  // Snapshot of the cycle in which an allocation was decided
  int      prev_free;
  int      prev_used         [NUM_SITES];
  int      prev_reserve      [NUM_SITES];
  int      prev_quota        [NUM_SITES];
  bit      prev_flush        [NUM_SITES];
  bit      prev_eligible     [NUM_PORTS];

  bit      commit_expected;
  commit_t commit_next;
  int      ld_expect_cycle   [        $];
  row_t    ld_expect_data    [        $];
  int      commits_seen;
  int      allocs_ok;
  int      allocs_refused;
  int      frees_seen;
  int      frees_this_cycle;
  int      most_frees;
  int      most_unpushed;
  int      soak_flushes;

  // Writer results seen by the observer
  bit      obs_ack           [NUM_PORTS];
  bit      obs_ok            [NUM_PORTS];
  int      obs_seg           [NUM_PORTS];
  bit      obs_wr_done       [NUM_PORTS];
  int      grants            [NUM_PORTS];
  int      commit_queue      [        $];
  int      m_wq;

  function automatic void model_reset();
    for (int i = 0; i < NUM_SEG; i++) begin
      m_state[i] = M_FREE;
      m_owner[i] = 0;
      m_ref[i]   = 0;
      m_pend[i]  = 1'b0;
    end
    for (int s = 0; s < NUM_SITES; s++) begin
      m_held[s]      = 0;
      m_pend_site[s] = 0;
      prev_used[s]   = 0;
    end
    m_unpushed = 0;
    m_pushed = 0;
    m_wq = 0;
    m_events_old = 0;
    m_event_stamp.delete();
    prev_free = NUM_SEG;
    for (int p = 0; p < NUM_PORTS; p++) begin
      prev_eligible[p] = 1'b0;
    end
    commit_expected = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      obs_ack[p]     = 1'b0;
      obs_wr_done[p] = 1'b0;
    end
    ld_expect_cycle.delete();
    ld_expect_data.delete();
    commit_queue.delete();
  endfunction

  function automatic void free_event(int seg);
    int s = m_owner[seg];
    m_state[seg] = M_FREE;
    m_ref[seg]   = 0;
    m_held[s]--;
    m_pend[seg] = 1'b1;
    m_pend_site[s]++;
    m_unpushed++;
    m_event_stamp.push_back(cycle);
    frees_seen++;
    frees_this_cycle++;
  endfunction

  function automatic int unused_reserve(int s, int used, int res);
    return (res > used) ? res - used : 0;
  endfunction

  // The allocation rule of the specification, on the counts of one cycle
  function automatic bit rule_ok(int s, int free_now, int used[NUM_SITES], int res[NUM_SITES],
                                 int quo[NUM_SITES], bit flush[NUM_SITES]);
    int others = 0;
    if (flush[s] || (free_now == 0) || (used[s] >= quo[s])) begin
      return 1'b0;
    end
    if (used[s] < res[s]) begin
      return 1'b1;
    end
    for (int t = 0; t < NUM_SITES; t++) begin
      if (t != s) begin
        others += unused_reserve(t, used[t], res[t]);
      end
    end
    return free_now > others;
  endfunction

  // ---------------------------------------------------------------------------
  // Observer
  // ---------------------------------------------------------------------------
  // Runs on every rising edge, free_start the DUT registers update, so it sees
  // the inputs and outputs of the cycle that is ending.
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      observe();
    end
  end

  task automatic observe();
    int pops = 0;
    int pushes;
    int acks = 0;
    int used_sum = 0;
    int held_sum = 0;
    int wr_grants = 0;
    frees_this_cycle = 0;

    // Allocation answers, decided in the previous cycle
    for (int p = 0; p < NUM_PORTS; p++) begin
      obs_ack[p] = 1'b0;
      if (alloc_ack[p]) begin
        bit expect_ok;
        acks++;
        obs_ack[p] = 1'b1;
        obs_ok[p]  = alloc_ok[p];
        obs_seg[p] = int'(alloc_seg[p]);
        check(prev_eligible[p], $sformatf("answer without a request on port %0d", p));
        expect_ok = rule_ok(p, prev_free, prev_used, prev_reserve, prev_quota, prev_flush);
        check(alloc_ok[p] == expect_ok, $sformatf(
              "port %0d allocation %0d, rule says %0d (free %0d used %0d)",
              p,
              alloc_ok[p],
              expect_ok,
              prev_free,
              prev_used[p]
              ));
        if (alloc_ok[p]) begin
          int seg = int'(alloc_seg[p]);
          check(m_state[seg] == M_FREE, $sformatf("segment %0d handed out while held", seg));
          if (m_pend[seg]) begin
            m_pend[seg] = 1'b0;
            m_pend_site[m_owner[seg]]--;
          end
          m_state[seg] = M_WRITING;
          m_owner[seg] = p;
          m_held[p]++;
          pops++;
          allocs_ok++;
        end else begin
          allocs_refused++;
        end
      end else begin
        check(!alloc_ok[p], "ok without answer");
      end
    end
    check(acks <= 1, "more than one allocation answer in a cycle");

    // Loader data, two cycles after the read
    if ((ld_expect_cycle.size() > 0) && (ld_expect_cycle[0] == cycle)) begin
      check(ld_data_valid, "loader data missing");
      check(ld_data == ld_expect_data[0], "loader data wrong");
      void'(ld_expect_cycle.pop_front());
      void'(ld_expect_data.pop_front());
    end else begin
      check(!ld_data_valid, "unexpected loader data");
    end
    if (ld_valid) begin
      check(m_state[ld.seg] == M_COMMITTED, "testbench read a segment that is not committed");
      ld_expect_cycle.push_back(cycle + 2);
      ld_expect_data.push_back(m_mem[ld.seg][ld.row]);
    end

    // Free-list pushes of the previous cycle, from the count change
    pushes = int'(free_count) - prev_free + pops;
    check((pushes == 0) || (pushes == 1), $sformatf("%0d pushes in one cycle", pushes));
    if ((cycle - last_resync_cycle > 2 * NUM_SITES + 3) && (m_events_old > m_pushed)) begin
      check(pushes == 1, "a pending free was not taken");
    end
    m_unpushed -= pushes;
    m_pushed += pushes;
    check(m_unpushed >= 0, "more segments returned than were freed");
    if (m_unpushed == 0) begin
      for (int i = 0; i < NUM_SEG; i++) begin
        m_pend[i] = 1'b0;
      end
      for (int s = 0; s < NUM_SITES; s++) begin
        m_pend_site[s] = 0;
      end
    end

    // Row writes
    // Two write registers stand between the grant and the macros. A write
    // leaves them in a cycle without a load, and a port is granted whenever
    // one of them will be free.
    check($onehot0(wr_ready), "more than one write granted");
    check(!((m_wq == 2) && (wr_ready != '0)), "write granted with both write registers full");
    check((wr_ready & ~wr_valid) == '0, "ready without valid");
    for (int p = 0; p < NUM_PORTS; p++) begin
      obs_wr_done[p] = 1'b0;
      if (wr_valid[p] && wr_ready[p]) begin
        int seg = int'(wr[p].seg);
        wr_grants++;
        grants[p]++;
        obs_wr_done[p] = 1'b1;
        check((m_state[seg] == M_WRITING) && (m_owner[seg] == p), "write to a segment not held");
        case (wr[p].kind)
          WR_DATA: begin
            m_mem[seg][wr[p].row] = wr[p].data;
          end
          WR_HEADER: begin
            m_mem[seg][0] = wr[p].data;
            if (site_flush[p]) begin
              free_event(seg);
            end else begin
              m_state[seg] = M_CLAIMING;
            end
          end
          default: begin
            free_event(seg);
          end
        endcase
      end
    end
    if ((m_wq < 2) && (wr_valid != '0)) begin
      check(wr_grants == 1, "a waiting write was not granted");
    end
    if ((m_wq > 0) && !ld_valid) begin
      m_wq--;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (wr_valid[p] && wr_ready[p] && (wr[p].kind != WR_CANCEL)) begin
        m_wq++;
      end
    end

    // Commit notice, one cycle after the header
    if (commit_expected) begin
      check(commit_valid && (commit == commit_next), "commit notice missing or wrong");
      commit_queue.push_back(int'(commit.seg));
      commits_seen++;
    end else begin
      check(!commit_valid, "unexpected commit notice");
    end
    commit_expected = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (wr_valid[p] && wr_ready[p] && (wr[p].kind == WR_HEADER) && !site_flush[p]) begin
        commit_expected  = 1'b1;
        commit_next.site = SITE_W'(p);
        commit_next.seg  = wr[p].seg;
      end
    end

    // Claim answer, then release
    if (claim_valid) begin
      int seg = int'(claim.seg);
      check(m_state[seg] == M_CLAIMING, "claim of a segment not waiting for one");
      if (claim.count == 0) begin
        free_event(seg);
      end else begin
        m_state[seg] = M_COMMITTED;
        m_ref[seg]   = int'(claim.count);
      end
    end
    if (release_valid) begin
      int seg = int'(release_seg);
      if (!(site_flush[m_owner[seg]] && (m_state[seg] == M_COMMITTED))) begin
        check((m_state[seg] == M_COMMITTED) && (m_ref[seg] > 0),
              "release of an unreferenced segment");
        m_ref[seg]--;
        if (m_ref[seg] == 0) begin
          free_event(seg);
        end
      end
    end

    // Flushed sites lose every committed segment
    for (int s = 0; s < NUM_SITES; s++) begin
      if (site_flush[s]) begin
        for (int i = 0; i < NUM_SEG; i++) begin
          if ((m_state[i] == M_COMMITTED) && (m_owner[i] == s)) begin
            free_event(i);
          end
        end
      end
    end

    // Counts
    most_frees    = (frees_this_cycle > most_frees) ? frees_this_cycle : most_frees;
    most_unpushed = (m_unpushed > most_unpushed) ? m_unpushed : most_unpushed;
    for (int s = 0; s < NUM_SITES; s++) begin
      used_sum += int'(site_used[s]);
      held_sum += m_held[s];
      check(int'(site_used[s]) >= m_held[s], $sformatf("site %0d used below held", s));
      check(int'(site_used[s]) <= m_held[s] + m_pend_site[s], $sformatf("site %0d used too high", s
            ));
      check(site_flushed[s] == (site_used[s] == 0), "flushed flag wrong");
    end
    check(used_sum + int'(free_count) == NUM_SEG, "segments leaked");
    check(used_sum == held_sum + m_unpushed, "used count does not match the model");

    // Frees older than two cycles must be taken at one per cycle
    while ((m_event_stamp.size() > 0) && (m_event_stamp[0] <= cycle - 2)) begin
      void'(m_event_stamp.pop_front());
      m_events_old++;
    end

    // Snapshot for the next answer
    prev_free = int'(free_count);
    for (int s = 0; s < NUM_SITES; s++) begin
      prev_used[s]    = int'(site_used[s]);
      prev_reserve[s] = int'(reserve[s]);
      prev_quota[s]   = int'(quota[s]);
      prev_flush[s]   = site_flush[s];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      prev_eligible[p] = alloc_req[p] && !alloc_ack[p];
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  // Inputs change one time unit after the rising edge.
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  function automatic row_t random_row();
    row_t r;
    for (int w = 0; w < ROW_BITS / 32; w++) begin
      r[32*w+:32] = $urandom;
    end
    return r;
  endfunction

  function automatic bit pct(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  task automatic clear_inputs();
    alloc_req     = '0;
    wr_valid      = '0;
    claim_valid   = 1'b0;
    claim         = '0;
    release_valid = 1'b0;
    release_seg   = '0;
    ld_valid      = 1'b0;
    ld            = '0;
    site_flush    = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      wr[p] = '0;
    end
  endtask

  task automatic set_limits(input int res[NUM_SITES], input int quo[NUM_SITES]);
    for (int s = 0; s < NUM_SITES; s++) begin
      if (reserve[s] != SEG_CNT_W'(res[s])) begin
        last_resync_cycle = cycle;
      end
      reserve[s] = SEG_CNT_W'(res[s]);
      quota[s]   = SEG_CNT_W'(quo[s]);
    end
  endtask

  task automatic wait_quiet();
    int guard = 0;
    while (m_unpushed != 0) begin
      step();
      guard++;
      check(guard < 1000, "frees never drained");
    end
    step();
  endtask

  // Allocation for one port, with the expected answer computed from the
  // model counts while no free is pending
  task automatic alloc_one(input int p, output int seg, output bit ok);
    int used_now[NUM_SITES];
    int res_now[NUM_SITES];
    int quo_now[NUM_SITES];
    bit fl_now[NUM_SITES];
    int free_now = NUM_SEG;
    bit expect_ok;
    wait_quiet();
    for (int s = 0; s < NUM_SITES; s++) begin
      used_now[s] = m_held[s];
      free_now -= m_held[s];
      res_now[s] = int'(reserve[s]);
      quo_now[s] = int'(quota[s]);
      fl_now[s]  = site_flush[s];
    end
    expect_ok = rule_ok(p, free_now, used_now, res_now, quo_now, fl_now);
    alloc_req[p] = 1'b1;
    do begin
      step();
    end while (!obs_ack[p]);
    alloc_req[p] = 1'b0;
    ok = obs_ok[p];
    seg = obs_seg[p];
    check(ok == expect_ok, $sformatf("directed allocation on port %0d", p));
  endtask

  task automatic write_row(input int p, input int seg, input wr_kind_e kind, input int row);
    wr_valid[p] = 1'b1;
    wr[p].kind  = kind;
    wr[p].seg   = SEG_W'(seg);
    wr[p].row   = SEG_ROW_W'(row);
    wr[p].data  = (kind == WR_CANCEL) ? '0 : random_row();
    do begin
      step();
    end while (!obs_wr_done[p]);
    wr_valid[p] = 1'b0;
  endtask

  // Write a whole window and commit it
  task automatic fill_window(input int p, input int seg);
    for (int r = 1; r <= WIN_ROWS; r++) begin
      write_row(p, seg, WR_DATA, r);
    end
    write_row(p, seg, WR_HEADER, 0);
  endtask

  task automatic send_claim(input int seg, input int count);
    claim_valid = 1'b1;
    claim.seg   = SEG_W'(seg);
    claim.count = REFCNT_W'(count);
    step();
    claim_valid = 1'b0;
  endtask

  task automatic send_release(input int seg);
    release_valid = 1'b1;
    release_seg   = SEG_W'(seg);
    step();
    release_valid = 1'b0;
  endtask

  task automatic read_row(input int seg, input int row);
    ld_valid = 1'b1;
    ld.seg   = SEG_W'(seg);
    ld.row   = SEG_ROW_W'(row);
    step();
    ld_valid = 1'b0;
  endtask

  // Committed segment on port p with the given claim count
  task automatic make_committed(input int p, input int count, output int seg);
    bit ok;
    alloc_one(p, seg, ok);
    check(ok, "setup allocation refused");
    fill_window(p, seg);
    step();
    void'(commit_queue.pop_back());
    send_claim(seg, count);
  endtask

  task automatic expect_free_change(input int free_start, input int delta, input string what);
    repeat (4) step();
    check(int'(free_count) == free_start + delta, what);
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    clear_inputs();
    repeat (cycles) step();
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Directed: allocation limits
  // ---------------------------------------------------------------------------
  task automatic test_alloc_limits();
    int res[NUM_SITES];
    int quo[NUM_SITES];
    int seg;
    bit ok;
    int got[NUM_SITES];
    int held_segs[$];
    $display("tb_seg: allocation limits");
    for (int s = 0; s < NUM_SITES; s++) begin
      res[s] = 6 + 4 * s;
      quo[s] = (s == NUM_SITES - 1) ? NUM_SEG : 20 + 10 * s;
      got[s] = 0;
    end
    set_limits(res, quo);
    repeat (2 * NUM_SITES + 2) step();

    // Quota stops site 0 at exactly its quota
    for (int k = 0; k < quo[0] + 2; k++) begin
      alloc_one(0, seg, ok);
      if (ok) begin
        got[0]++;
        held_segs.push_back(seg);
      end
    end
    check(got[0] == quo[0], "site 0 did not stop at its quota");

    // The last site takes segments until only the other reserves remain
    for (int k = 0; k < NUM_SEG; k++) begin
      alloc_one(NUM_SITES - 1, seg, ok);
      if (!ok) begin
        break;
      end
      got[NUM_SITES-1]++;
      held_segs.push_back(seg);
    end
    if (NUM_SITES > 2) begin
      int reserved_left = 0;
      int extra = 0;
      for (int s = 1; s < NUM_SITES - 1; s++) begin
        reserved_left += res[s];
      end
      check(int'(free_count) == reserved_left, "free count at the reserve limit");

      // Lowering a reserve gives exactly that room to the others
      res[1] = 0;
      set_limits(res, quo);
      repeat (2 * NUM_SITES + 2) step();
      for (int k = 0; k < 6 + 4 + 2; k++) begin
        alloc_one(NUM_SITES - 1, seg, ok);
        if (!ok) begin
          break;
        end
        extra++;
        held_segs.push_back(seg);
      end
      check(extra == 6 + 4, "lowered reserve not handed to another site");

      // Sites with reserve left get exactly their reserve, site 1 none
      alloc_one(1, seg, ok);
      check(!ok, "site with no reserve allocated at the limit");
      for (int s = 2; s < NUM_SITES - 1; s++) begin
        for (int k = 0; k < res[s] + 1; k++) begin
          alloc_one(s, seg, ok);
          if (ok) begin
            got[s]++;
            held_segs.push_back(seg);
          end
        end
        check(got[s] == res[s], $sformatf("site %0d did not get exactly its reserve", s));
      end
      check(free_count == 0, "segments left after every reserve was taken");
    end

    // Return everything
    foreach (held_segs[i]) begin
      write_row(m_owner[held_segs[i]], held_segs[i], WR_CANCEL, 0);
    end
    wait_quiet();
    check(int'(free_count) == NUM_SEG, "allocation test leaked");
  endtask

  // ---------------------------------------------------------------------------
  // Directed: reference counts, claim of zero and cancel
  // ---------------------------------------------------------------------------
  task automatic test_refcounts();
    int segs[$];
    int order[$];
    int seg;
    int free_start;
    bit ok;
    $display("tb_seg: reference counts");
    for (int k = 0; k < 6; k++) begin
      make_committed(k % NUM_PORTS, 1 + (k % MAX_COUNT), seg);
      segs.push_back(seg);
      for (int c = 0; c < 1 + (k % MAX_COUNT); c++) begin
        order.push_back(seg);
      end
    end
    wait_quiet();
    order.shuffle();
    foreach (order[i]) begin
      int remaining = 0;
      free_start = int'(free_count);
      seg    = order[i];
      for (int j = i + 1; j < order.size(); j++) begin
        remaining += int'(order[j] == seg);
      end
      read_row(seg, 1 + (i % WIN_ROWS));
      send_release(seg);
      expect_free_change(free_start, (remaining == 0) ? 1 : 0, "free after the last release only");
    end

    $display("tb_seg: claim of zero and cancel");
    alloc_one(0, seg, ok);
    fill_window(0, seg);
    step();
    void'(commit_queue.pop_back());
    wait_quiet();
    free_start = int'(free_count);
    send_claim(seg, 0);
    expect_free_change(free_start, 1, "claim of zero did not free");

    alloc_one(NUM_PORTS - 1, seg, ok);
    write_row(NUM_PORTS - 1, seg, WR_DATA, 1);
    wait_quiet();
    free_start = int'(free_count);
    write_row(NUM_PORTS - 1, seg, WR_CANCEL, 0);
    expect_free_change(free_start, 1, "cancel did not free");

    // Claim and release of one segment in the same cycle
    alloc_one(0, seg, ok);
    fill_window(0, seg);
    step();
    void'(commit_queue.pop_back());
    wait_quiet();
    free_start    = int'(free_count);
    claim_valid   = 1'b1;
    claim.seg     = SEG_W'(seg);
    claim.count   = REFCNT_W'(1);
    release_valid = 1'b1;
    release_seg   = SEG_W'(seg);
    step();
    claim_valid   = 1'b0;
    release_valid = 1'b0;
    expect_free_change(free_start, 1, "claim then release in one cycle did not free");
  endtask

  // ---------------------------------------------------------------------------
  // Directed: site flush with segments in every state
  // ---------------------------------------------------------------------------
  task automatic test_flush();
    int fs = (NUM_SITES > 1) ? 1 : 0;
    int committed_segs[$];
    int other_seg;
    int claiming_seg;
    int writing_a;
    int writing_b;
    int seg;
    bit ok;
    int guard;
    $display("tb_seg: site flush");

    // Another site's window that must survive
    if (NUM_SITES > 1) begin
      make_committed(0, 2, other_seg);
    end

    for (int k = 0; k < 3; k++) begin
      make_committed(fs, 1 + k, seg);
      committed_segs.push_back(seg);
    end
    alloc_one(fs, claiming_seg, ok);
    fill_window(fs, claiming_seg);
    step();
    void'(commit_queue.pop_back());
    alloc_one(fs, writing_a, ok);
    write_row(fs, writing_a, WR_DATA, 1);
    alloc_one(fs, writing_b, ok);
    write_row(fs, writing_b, WR_DATA, 1);
    wait_quiet();
    check(int'(site_used[fs]) == 6, "flush setup count");

    // Flush with a release of one committed segment in the first cycle
    site_flush[fs] = 1'b1;
    release_valid  = 1'b1;
    release_seg    = SEG_W'(committed_segs[0]);
    step();
    release_valid = 1'b0;
    repeat (3) step();

    // Allocation refused for the flushing site, granted elsewhere
    alloc_one(fs, seg, ok);
    check(!ok, "allocation granted to a flushing site");
    if (NUM_SITES > 1) begin
      alloc_one(0, seg, ok);
      check(ok, "allocation refused to another site during a flush");
      write_row(0, seg, WR_CANCEL, 0);
    end

    // The claim answer, a header and a cancel free the rest
    send_claim(claiming_seg, 3);
    write_row(fs, writing_a, WR_HEADER, 0);
    write_row(fs, writing_b, WR_CANCEL, 0);
    guard = 0;
    while (!site_flushed[fs]) begin
      step();
      guard++;
      check(guard < 100, "site never flushed");
    end
    site_flush[fs] = 1'b0;
    wait_quiet();
    check(site_used[fs] == 0, "flushed site still holds segments");
    if (NUM_SITES > 1) begin
      check(site_used[0] == 1, "flush touched another site");
      read_row(other_seg, 0);
      read_row(other_seg, WIN_ROWS);
      send_release(other_seg);
      send_release(other_seg);
    end
    wait_quiet();
    check(int'(free_count) == NUM_SEG, "flush test leaked");
  endtask

  // ---------------------------------------------------------------------------
  // Directed: loader priority with every port writing
  // ---------------------------------------------------------------------------
  task automatic test_loader_priority();
    int segs[NUM_PORTS];
    int rows[NUM_PORTS];
    int target;
    int start_grants[NUM_PORTS];
    int free_slots = 0;
    bit ok;
    $display("tb_seg: loader priority");
    make_committed(0, 1, target);
    for (int p = 0; p < NUM_PORTS; p++) begin
      alloc_one(p, segs[p], ok);
      rows[p] = 1;
      start_grants[p] = grants[p];
    end

    // Every port keeps a write pending while the loader reads in bursts
    for (int k = 0; k < 40 * NUM_PORTS; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (obs_wr_done[p] || !wr_valid[p]) begin
          rows[p]     = (rows[p] % WIN_ROWS) + 1;
          wr_valid[p] = 1'b1;
          wr[p].kind  = WR_DATA;
          wr[p].seg   = SEG_W'(segs[p]);
          wr[p].row   = SEG_ROW_W'(rows[p]);
          wr[p].data  = random_row();
        end
      end
      ld_valid = ((k % 16) < 5);
      free_slots += int'(!ld_valid);
      ld.seg = SEG_W'(target);
      ld.row = SEG_ROW_W'(k % (WIN_ROWS + 1));
      step();
    end
    ld_valid = 1'b0;
    while (wr_valid != '0) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (obs_wr_done[p]) begin
          wr_valid[p] = 1'b0;
        end
      end
      if (wr_valid != '0) begin
        step();
      end
    end

    // Round robin: the free cycles were shared evenly
    for (int p = 0; p < NUM_PORTS; p++) begin
      int n = grants[p] - start_grants[p];
      check((n >= free_slots / NUM_PORTS - 1) && (n <= free_slots / NUM_PORTS + 2), $sformatf(
            "port %0d got %0d of %0d free slots", p, n, free_slots));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      write_row(p, segs[p], WR_CANCEL, 0);
    end
    send_release(target);
    wait_quiet();
  endtask

  // ---------------------------------------------------------------------------
  // Random soak
  // ---------------------------------------------------------------------------
  typedef enum int {
    W_IDLE,
    W_REQ,
    W_ROWS
  } writer_e;

  writer_e w_state     [NUM_PORTS];
  int      w_seg       [NUM_PORTS];
  int      w_row       [NUM_PORTS];
  int      w_wait      [NUM_PORTS];
  int      flush_site;
  int      flush_hold;
  bit      w_stop;
  int      release_pct;

  function automatic int busiest_site();
    int count[NUM_SITES];
    int best = 0;
    for (int t = 0; t < NUM_SITES; t++) begin
      count[t] = 0;
    end
    for (int i = 0; i < NUM_SEG; i++) begin
      if (m_state[i] == M_COMMITTED) begin
        count[m_owner[i]]++;
      end
    end
    for (int t = 1; t < NUM_SITES; t++) begin
      if (count[t] > count[best]) begin
        best = t;
      end
    end
    return best;
  endfunction

  // ---------------------------------------------------------------------------
  // Loader read of a header still in the write registers
  // ---------------------------------------------------------------------------
  // The loader reads another window in every cycle, so the header of the new
  // window cannot leave the write registers. The window is claimed and its
  // header read at once, which must return the header from the register.
  task automatic test_load_forward();
    int port;
    int target;
    int seg;
    bit ok;
    $display("tb_seg: loader read of a header in the write registers");
    port = (NUM_PORTS > 1) ? 1 : 0;
    make_committed(0, 1, target);
    alloc_one(port, seg, ok);
    check(ok, "setup allocation refused");
    for (int r = 1; r <= WIN_ROWS; r++) begin
      write_row(port, seg, WR_DATA, r);
    end
    wait_quiet();

    ld_valid = 1'b1;
    ld.seg   = SEG_W'(target);
    ld.row   = SEG_ROW_W'(1);
    write_row(port, seg, WR_HEADER, 0);
    step();
    void'(commit_queue.pop_back());
    send_claim(seg, 1);
    check(m_wq > 0, "header left the write registers under a busy loader");
    ld.seg = SEG_W'(seg);
    ld.row = '0;
    step();
    ld.row = SEG_ROW_W'(WIN_ROWS);
    step();
    ld_valid = 1'b0;
    repeat (4) step();
    send_release(seg);
    send_release(target);
    wait_quiet();
  endtask

  task automatic soak_writers();
    for (int p = 0; p < NUM_PORTS; p++) begin
      case (w_state[p])
        W_IDLE: begin
          if (w_wait[p] > 0) begin
            w_wait[p]--;
          end else if (!w_stop) begin
            w_state[p]   = W_REQ;
            alloc_req[p] = 1'b1;
          end
        end
        W_REQ: begin
          if (obs_ack[p]) begin
            alloc_req[p] = 1'b0;
            if (obs_ok[p]) begin
              w_state[p] = W_ROWS;
              w_seg[p]   = obs_seg[p];
              w_row[p]   = 1;
            end else begin
              w_state[p] = W_IDLE;
              w_wait[p]  = $urandom_range(20, 1);
            end
          end
        end
        default: begin
          if (obs_wr_done[p]) begin
            wr_valid[p] = 1'b0;
            if (wr[p].kind != WR_DATA) begin
              w_state[p] = W_IDLE;
              w_wait[p]  = $urandom_range(30, 0);
            end else begin
              w_row[p]++;
            end
          end
          if ((w_state[p] == W_ROWS) && !wr_valid[p] && pct(70)) begin
            wr_valid[p] = 1'b1;
            wr[p].seg   = SEG_W'(w_seg[p]);
            if (pct(4) || ((flush_hold > 0) && (flush_site == p) && pct(30))) begin
              wr[p].kind = WR_CANCEL;
              wr[p].row  = '0;
              wr[p].data = '0;
            end else if (w_row[p] > WIN_ROWS) begin
              wr[p].kind = WR_HEADER;
              wr[p].row  = '0;
              wr[p].data = random_row();
            end else begin
              wr[p].kind = WR_DATA;
              wr[p].row  = SEG_ROW_W'(w_row[p]);
              wr[p].data = random_row();
            end
          end
        end
      endcase
    end
  endtask

  task automatic soak_consumers();
    int committed[$];
    int pick;

    // Claim answers in random order
    claim_valid = 1'b0;
    if ((commit_queue.size() > 0) && pct(40)) begin
      pick = $urandom_range(commit_queue.size() - 1, 0);
      claim_valid = 1'b1;
      claim.seg = SEG_W'(commit_queue[pick]);
      claim.count = pct(25) ? '0 : REFCNT_W'($urandom_range(MAX_COUNT, 1));
      commit_queue.delete(pick);
    end

    committed.delete();
    for (int i = 0; i < NUM_SEG; i++) begin
      if ((m_state[i] == M_COMMITTED) && (m_ref[i] > 0) && !site_flush[m_owner[i]]
          && !(claim_valid && (claim.seg == SEG_W'(i)))) begin
        committed.push_back(i);
      end
    end

    // Releases and loader reads
    release_valid = 1'b0;
    if ((committed.size() > 0) && pct(release_pct)) begin
      release_valid = 1'b1;
      release_seg   = SEG_W'(committed[$urandom_range(committed.size()-1, 0)]);
    end
    ld_valid = 1'b0;
    if ((committed.size() > 0) && pct(25)) begin
      ld_valid = 1'b1;
      ld.seg   = SEG_W'(committed[$urandom_range(committed.size()-1, 0)]);
      ld.row   = SEG_ROW_W'($urandom_range(WIN_ROWS, 0));
    end
  endtask

  task automatic soak(input int cycles, input int reset_at);
    int res[NUM_SITES];
    int quo[NUM_SITES];
    $display("tb_seg: random soak of %0d cycles", cycles);
    for (int p = 0; p < NUM_PORTS; p++) begin
      w_state[p] = W_IDLE;
      w_wait[p]  = $urandom_range(5, 0);
    end
    flush_hold = 0;
    w_stop = 1'b0;
    for (int k = 0; k < cycles; k++) begin
      // Phases of slow and fast release, so segments pile up and then drain
      release_pct = ((k / 2500) % 2 == 0) ? 1 : 60;

      // Occasional limit changes
      if (pct(1) && pct(20)) begin
        for (int s = 0; s < NUM_SITES; s++) begin
          res[s] = $urandom_range(40, 0);
          quo[s] = $urandom_range(NUM_SEG, 10);
        end
        set_limits(res, quo);
      end

      // Occasional site flush, held until the site is empty. Half of them hit
      // the site with the most committed windows, so many frees queue at once.
      if ((flush_hold == 0) && pct(1) && pct(10)) begin
        flush_site = $urandom_range(NUM_SITES - 1, 0);
        if (pct(50)) begin
          flush_site = busiest_site();
        end
        flush_hold = 1;
        site_flush[flush_site] = 1'b1;
        soak_flushes++;
      end else if (flush_hold > 0) begin
        flush_hold++;
        if (site_flushed[flush_site] && (flush_hold > 20)) begin
          site_flush[flush_site] = 1'b0;
          flush_hold = 0;
        end
      end

      soak_writers();
      soak_consumers();

      // Reset in mid-traffic, with requests waiting in the first cycle after
      if (k == reset_at) begin
        $display("tb_seg: reset in mid-traffic");
        do_reset(3);
        alloc_req = '1;
        for (int p = 0; p < NUM_PORTS; p++) begin
          w_state[p] = W_REQ;
        end
        flush_hold = 0;
      end
      step();
    end

    // Drain: stop new work, finish writers, answer and release everything
    w_stop = 1'b1;
    release_pct = 30;
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (w_state[p] != W_IDLE) begin
        soak_writers();
        soak_consumers();
        step();
      end
    end
    w_stop = 1'b0;
    alloc_req = '0;
    while (commit_queue.size() > 0) begin
      soak_consumers();
      step();
    end
    claim_valid   = 1'b0;
    release_valid = 1'b0;
    ld_valid      = 1'b0;
    for (int i = 0; i < NUM_SEG; i++) begin
      while ((m_state[i] == M_COMMITTED) && (m_ref[i] > 0)) begin
        send_release(i);
      end
    end
    repeat (4) step();
    wait_quiet();
    check(int'(free_count) == NUM_SEG, "soak leaked segments");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int res[NUM_SITES];
    int quo[NUM_SITES];
    int seg;
    bit ok;
    int seed = 32'h5E6_0001;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    last_resync_cycle = 0;
    allocs_ok = 0;
    allocs_refused = 0;
    commits_seen = 0;
    frees_seen = 0;
    most_frees = 0;
    most_unpushed = 0;
    soak_flushes = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      grants[p] = 0;
      obs_ack[p] = 1'b0;
      obs_wr_done[p] = 1'b0;
    end
    for (int s = 0; s < NUM_SITES; s++) begin
      res[s] = 256 / (4 * NUM_SITES);
      quo[s] = 256 / NUM_SITES;
    end
    clear_inputs();
    set_limits(res, quo);
    do_reset(5);

    // Requests from every port in the first cycle after reset
    alloc_req = '1;
    for (int k = 0; k < NUM_PORTS + 2; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (obs_ack[p]) begin
          check(obs_ok[p], "first allocation after reset refused");
          alloc_req[p] = 1'b0;
        end
      end
      step();
    end
    check(allocs_ok == NUM_PORTS, "first allocations after reset not all answered");
    for (int p = 0; p < NUM_PORTS; p++) begin
      write_row(p, find_held(p), WR_CANCEL, 0);
    end
    wait_quiet();

    test_alloc_limits();
    set_limits(res, quo);
    repeat (2 * NUM_SITES + 2) step();
    test_refcounts();
    test_flush();
    test_loader_priority();
    test_load_forward();
    soak(30000, 12000);

    check(commits_seen > 100, "soak made too few commits");
    check(allocs_refused > 0, "soak never hit a limit");
    $display("tb_seg: %0d soak flushes, up to %0d frees in a cycle, up to %0d waiting",
             soak_flushes, most_frees, most_unpushed);
    check(soak_flushes > 0, "soak made no flush");
    check(most_frees >= 3, "soak never freed three segments in one cycle");
    check(most_unpushed >= 5, "soak never queued many frees");
    $display("tb_seg: %0d allocations, %0d refusals, %0d commits, %0d frees", allocs_ok,
             allocs_refused, commits_seen, frees_seen);
    $display("tb_seg: %0d passed, 0 failed", passed);
    $finish;
  end

  function automatic int find_held(int p);
    for (int i = 0; i < NUM_SEG; i++) begin
      if ((m_state[i] == M_WRITING) && (m_owner[i] == p)) begin
        return i;
      end
    end
    return 0;
  endfunction

endmodule
