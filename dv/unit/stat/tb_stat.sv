// =============================================================================
// tb_stat.sv : statistics unit testbench
// =============================================================================

module tb_stat #(
    parameter string NAME = "tb_stat"
);
  import saw_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int WATCHDOG = 600000;
  localparam int LATENCY = 2;
  localparam int TAKE_PCT = 75;
  localparam int WORDS = 16;
  localparam int SEED = 32'h5a17_0001;
  localparam int RANDOM_CYCLES = 60000;
  localparam int RHO_ONE = 32'h8000;
  localparam longint SUM_WRAP = 64'h1_0000_0000;

  // Register words
  localparam int W_PULSES = 0;
  localparam int W_PASSED = 1;
  localparam int W_FAILED = 2;
  localparam int W_INVALID = 3;
  localparam int W_EDGE = 4;
  localparam int W_RHO_SUM = 5;
  localparam int W_RHO_MIN = 6;
  localparam int W_RHO_MAX = 7;
  localparam int W_HIST = 8;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                      clk;
  logic                      rst_n;
  logic                      res_valid;
  result_t                   res;
  logic                      out_valid;
  result_t                   out_res;
  logic                      res_count;
  bit                        res_take;
  logic                      rd_valid;
  logic    [      CTX_W-1:0] rd_ctx;
  logic    [            3:0] rd_word;
  logic    [AXIL_DATA_W-1:0] rd_data;
  logic    [  NUM_SITES-1:0] site_clear;

  always #CLK_HALF clk = ~clk;

  saw_stat dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_res_valid (res_valid),
      .i_res       (res),
      .o_res_valid (out_valid),
      .o_res       (out_res),
      .i_res_count (res_count),
      .i_rd_valid  (rd_valid),
      .i_rd_ctx    (rd_ctx),
      .i_rd_word   (rd_word),
      .o_rd_data   (rd_data),
      .i_site_clear(site_clear)
  );

  // ---------------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------------
  int passed;
  int cycle;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      $display("%s: FAIL at cycle %0d: %s", NAME, cycle, what);
      $fatal(1, "%s: %0d passed, 1 failed", NAME, passed);
    end
  endfunction

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $fatal(1, "%s: watchdog expired", NAME);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // The model holds what a read issued in the current cycle must return. A
  // result arriving in cycle T leaves in cycle T + LATENCY, where the job
  // table judges it, and the job table reports a take in cycle T + LATENCY +
  // 1. A taken result is applied at the end of that cycle, unless a clear of
  // its site is high in either of the last two cycles, and a clear is applied
  // at the end of its own cycle. A result that is not taken is never applied.
  typedef struct {
    int      arrival;
    result_t res;
    bit      take;
    bit      clear_free;
  } expect_t;

  bit      [31:0] m_stat              [NUM_CTX] [WORDS];
  expect_t        m_out               [      $];
  expect_t        m_judge             [      $];
  bit             m_rd_pending;
  bit      [31:0] m_rd_expect;
  bit             m_applied;
  int             m_applied_ctx;
  int             m_rd_ctx;
  int             m_rd_word;

  // Coverage tallies
  int             n_counted;
  int             n_uncounted;
  int             n_dropped;
  int             n_forward;
  int             n_forward_dropped;
  int             n_read_same;
  int             n_read_after;
  int             n_clears;
  int             n_resets;
  int             n_first_after_reset;
  int             n_outputs;
  int             n_reads;
  int             prev_ctx;
  bit             prev_valid;
  bit             prev_take;
  bit             prev_rst_n;

  function automatic void model_reset_ctx(int c);
    for (int w = 0; w < WORDS; w++) begin
      m_stat[c][w] = '0;
    end
    m_stat[c][W_RHO_MIN] = 32'h0000_ffff;
  endfunction

  function automatic void model_apply(result_t r);
    int c;
    int bin;
    c = int'(r.ctx);
    m_stat[c][W_PULSES]++;
    if (r.pass) begin
      m_stat[c][W_PASSED]++;
    end
    if (r.valid && !r.pass) begin
      m_stat[c][W_FAILED]++;
    end
    if (!r.valid) begin
      m_stat[c][W_INVALID]++;
    end
    if (r.edge_hit) begin
      m_stat[c][W_EDGE]++;
    end
    if (r.valid) begin
      m_stat[c][W_RHO_SUM] += 32'(r.rho);
      if (32'(r.rho) < m_stat[c][W_RHO_MIN]) begin
        m_stat[c][W_RHO_MIN] = 32'(r.rho);
      end
      if (32'(r.rho) > m_stat[c][W_RHO_MAX]) begin
        m_stat[c][W_RHO_MAX] = 32'(r.rho);
      end
      bin = (int'(r.lag) + 32) / 8;
      m_stat[c][W_HIST+bin]++;
    end
  endfunction

  function automatic int site_of(int c);
    return c / CTX_PER_SITE;
  endfunction

  function automatic void scoreboard();
    // Read issued in the previous cycle
    if (m_rd_pending) begin
      check(rd_data == m_rd_expect, $sformatf(
            "context %0d word %0d read 0x%08x, expected 0x%08x",
            m_rd_ctx,
            m_rd_word,
            rd_data,
            m_rd_expect
            ));
      n_reads++;
    end
    m_rd_pending = 1'b0;

    // Pass-through
    if (rst_n) begin
      if ((m_out.size() > 0) && (m_out[0].arrival + LATENCY == cycle)) begin
        check(out_valid, $sformatf("result of cycle %0d not passed on", m_out[0].arrival));
        check(out_res == m_out[0].res, $sformatf("result of cycle %0d changed", m_out[0].arrival));
        n_outputs++;
      end else begin
        check(!out_valid, "unexpected result output");
      end
    end

    // Read issued in this cycle returns the value before this cycle's updates
    if (rst_n && rd_valid) begin
      m_rd_pending = 1'b1;
      m_rd_ctx     = int'(rd_ctx);
      m_rd_word    = int'(rd_word);
      m_rd_expect  = m_stat[m_rd_ctx][m_rd_word];
      if ((m_judge.size() > 0) && (m_judge[0].arrival + LATENCY + 1 == cycle) &&
          m_judge[0].take && m_judge[0].clear_free && (int'(m_judge[0].res.ctx) == m_rd_ctx)) begin
        n_read_same++;
      end
      if (m_applied && (m_applied_ctx == m_rd_ctx)) begin
        n_read_after++;
      end
    end

    // State changes at the end of this cycle
    if (!rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        model_reset_ctx(c);
      end
      m_applied = 1'b0;
      m_out.delete();
      m_judge.delete();
      prev_valid = 1'b0;
    end else begin
      // Take reported in this cycle
      m_applied = 1'b0;
      if ((m_judge.size() > 0) && (m_judge[0].arrival + LATENCY + 1 == cycle)) begin
        expect_t e;
        e = m_judge.pop_front();
        e.clear_free = e.clear_free && !site_clear[site_of(int'(e.res.ctx))];
        m_applied = e.take && e.clear_free;
        m_applied_ctx = int'(e.res.ctx);
        if (m_applied) begin
          model_apply(e.res);
          n_counted++;
        end else if (e.take) begin
          n_uncounted++;
        end else begin
          n_dropped++;
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (site_clear[site_of(c)]) begin
          model_reset_ctx(c);
        end
      end

      // Result judged in this cycle
      if ((m_out.size() > 0) && (m_out[0].arrival + LATENCY == cycle)) begin
        expect_t e;
        e = m_out.pop_front();
        e.clear_free = !site_clear[site_of(int'(e.res.ctx))];
        if (prev_valid && (prev_ctx == int'(e.res.ctx))) begin
          if (prev_take) begin
            n_forward++;
          end else begin
            n_forward_dropped++;
          end
        end
        prev_valid = e.clear_free;
        prev_take  = e.take;
        prev_ctx   = int'(e.res.ctx);
        m_judge.push_back(e);
      end else begin
        prev_valid = 1'b0;
      end

      // Result arriving in this cycle
      if (res_valid) begin
        m_out.push_back('{arrival: cycle, res: res, take: res_take, clear_free: 1'b1});
        if (!prev_rst_n) begin
          n_first_after_reset++;
        end
      end
    end
    prev_rst_n = rst_n;
    cycle++;
  endfunction

  always @(posedge clk) scoreboard();

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic result_t random_result(int c);
    result_t r;
    int      pick;
    r           = '0;
    r.ticket    = ticket_t'($urandom);
    r.ctx       = CTX_W'(c);
    r.seg       = seg_id_t'($urandom);
    r.timestamp = {$urandom, $urandom};
    r.seq       = $urandom;
    r.gen       = gen_t'($urandom);
    r.mode      = mode_e'($urandom_range(0, 1));
    r.valid     = ($urandom_range(0, 99) < 85);
    if (r.valid) begin
      pick = $urandom_range(0, 9);
      if (pick == 0) begin
        r.lag = lag_t'(LAG_MIN);
      end else if (pick == 1) begin
        r.lag = lag_t'(LAG_MAX);
      end else begin
        r.lag = lag_t'($urandom_range(0, 63) - 32);
      end
      r.phase = PHASE_W'($urandom);
      pick    = $urandom_range(0, 19);
      if (pick == 0) begin
        r.rho = '0;
      end else if (pick == 1) begin
        r.rho = rho_t'(RHO_ONE);
      end else begin
        r.rho = rho_t'($urandom_range(0, RHO_ONE));
      end
      r.rho_side = rho_t'($urandom_range(0, RHO_ONE));
      r.rho2     = rho2_t'($urandom);
      r.edge_hit = (r.lag == lag_t'(LAG_MIN)) || (r.lag == lag_t'(LAG_MAX));
      r.pass     = !r.edge_hit && ($urandom_range(0, 99) < 60);
    end
    return r;
  endfunction

  function automatic int random_ctx();
    return $urandom_range(0, NUM_CTX - 1);
  endfunction

  // The job table reports a take in the cycle after it judged the result
  function automatic bit take_due();
    return rst_n && (m_judge.size() > 0) && (m_judge[0].arrival + LATENCY + 1 == cycle) &&
        m_judge[0].take;
  endfunction

  task automatic idle();
    res_valid  = 1'b0;
    rd_valid   = 1'b0;
    site_clear = '0;
    res        = random_result(random_ctx());
    res_take   = ($urandom_range(0, 99) < TAKE_PCT);
    res_count  = take_due();
    rd_ctx     = CTX_W'(random_ctx());
    rd_word    = 4'($urandom);
  endtask

  task automatic step();
    @(negedge clk);
    idle();
  endtask

  task automatic send(int c);
    res_valid = 1'b1;
    res       = random_result(c);
  endtask

  task automatic read(int c, int w);
    rd_valid = 1'b1;
    rd_ctx   = CTX_W'(c);
    rd_word  = 4'(w);
  endtask

  // Every word of every context, one read per cycle
  task automatic sweep();
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int w = 0; w < WORDS; w++) begin
        read(c, w);
        step();
      end
    end
  endtask

  task automatic drain();
    repeat (LATENCY + 3) step();
  endtask

  // Reset with random traffic on the inputs, then a result and a read in
  // the first cycle after it
  task automatic reset_pulse(int cycles);
    n_resets++;
    rst_n = 1'b0;
    repeat (cycles) begin
      res_valid  = 1'($urandom_range(0, 1));
      rd_valid   = 1'($urandom_range(0, 1));
      site_clear = NUM_SITES'($urandom);
      res_count  = 1'($urandom_range(0, 1));
      step();
    end
    rst_n = 1'b1;
    send(random_ctx());
    read(int'(res.ctx), W_PULSES);
    step();
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  // Reads of one context around a single result, with fixed expected values
  // besides the model, so the read-before-update rule is checked on its own.
  // The update is written at the end of the take cycle, LATENCY + 1 cycles
  // after the arrival.
  task automatic test_read_timing();
    int c;
    c = NUM_CTX - 1;
    site_clear[site_of(c)] = 1'b1;
    step();
    send(c);
    res_take     = 1'b1;
    res.valid    = 1'b1;
    res.pass     = 1'b1;
    res.edge_hit = 1'b0;
    res.lag      = '0;
    res.rho      = 16'h1234;
    for (int k = 0; k <= LATENCY + 1; k++) begin
      read(c, W_PULSES);
      step();
      check(rd_data == 32'd0, $sformatf("read %0d cycles after the arrival saw the update", k));
    end
    read(c, W_PULSES);
    step();
    check(rd_data == 32'd1, "read after the update missed it");
    read(c, W_RHO_MIN);
    step();
    check(rd_data == 32'h1234, "minimum not taken from the first result");
  endtask

  // Results to one context on every cycle, taken and dropped in turn, so
  // the update of a taken result meets the read of a dropped one and the
  // other way round. Only the taken results may reach the counters.
  task automatic test_dropped();
    int        c;
    int        taken;
    bit [31:0] start [WORDS];
    bit [31:0] after;
    c     = 2 % NUM_CTX;
    taken = 0;
    for (int w = 0; w < WORDS; w++) begin
      read(c, w);
      step();
      start[w] = rd_data;
    end
    for (int i = 0; i < 12; i++) begin
      send(c);
      res_take     = (i % 3) != 1;
      res.valid    = 1'b1;
      res.pass     = 1'b1;
      res.edge_hit = 1'b0;
      res.lag      = '0;
      res.rho      = rho_t'(16'h0100 * (i + 1));
      if (res_take) begin
        taken++;
      end
      step();
    end
    drain();
    read(c, W_PULSES);
    step();
    after = rd_data;
    check(after - start[W_PULSES] == 32'(taken), $sformatf(
          "context %0d counted %0d results, %0d were taken by their jobs",
          c,
          after - start[W_PULSES],
          taken
          ));
    read(c, W_PASSED);
    step();
    check(rd_data - start[W_PASSED] == 32'(taken), "passed results dropped by their jobs counted");
  endtask

  // Peak lags at both ends of every histogram bin
  task automatic test_histogram();
    int c;
    c = 1 % NUM_CTX;
    for (int b = 0; b < 8; b++) begin
      for (int side = 0; side < 2; side++) begin
        send(c);
        res.valid    = 1'b1;
        res.lag      = lag_t'(LAG_MIN + 8 * b + 7 * side);
        res.edge_hit = (res.lag == lag_t'(LAG_MIN)) || (res.lag == lag_t'(LAG_MAX));
        res.pass     = !res.edge_hit;
        step();
      end
    end
    drain();
    for (int w = 0; w < WORDS; w++) begin
      read(c, w);
      step();
    end
    step();
  endtask

  // Results to one context on every cycle
  task automatic test_back_to_back();
    for (int i = 0; i < 64; i++) begin
      send(i < 32 ? 0 : 2 % NUM_CTX);
      read(0, $urandom_range(0, WORDS - 1));
      step();
    end
    drain();
  endtask

  // Clear one site for a few cycles while every site receives results
  task automatic test_site_clear();
    int s;
    s = 1 % NUM_SITES;
    for (int i = 0; i < 4 * NUM_CTX; i++) begin
      send(i % NUM_CTX);
      step();
    end
    drain();
    for (int i = 0; i < 3; i++) begin
      site_clear[s] = 1'b1;
      send((s * CTX_PER_SITE + i) % NUM_CTX);
      read(s * CTX_PER_SITE, W_PULSES);
      step();
      if (NUM_SITES > 1) begin
        site_clear[s] = 1'b1;
        send(((s + 1) % NUM_SITES) * CTX_PER_SITE);
        step();
      end
    end
    send(s * CTX_PER_SITE);
    step();
    drain();
    sweep();
    step();
  endtask

  // RHO_SUM past 2^32 on one context
  task automatic test_sum_wrap();
    int c;
    int results;
    bit [31:0] expected;
    c       = 0;
    results = int'(SUM_WRAP / longint'(RHO_ONE)) + 100;
    drain();
    read(c, W_RHO_SUM);
    step();
    step();
    expected = rd_data + 32'(longint'(results) * RHO_ONE);
    for (int i = 0; i < results; i++) begin
      send(c);
      res.valid    = 1'b1;
      res_take     = 1'b1;
      res.rho      = rho_t'(RHO_ONE);
      res.lag      = '0;
      res.edge_hit = 1'b0;
      if ((i % 4096) == 0) begin
        read(c, W_RHO_SUM);
      end
      step();
    end
    drain();
    for (int w = 0; w < WORDS; w++) begin
      read(c, w);
      step();
    end
    read(c, W_RHO_SUM);
    step();
    check(rd_data == expected, "RHO_SUM did not wrap at 2^32");
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  task automatic test_random(int cycles);
    int clear_left[NUM_SITES];
    int hot;
    for (int s = 0; s < NUM_SITES; s++) begin
      clear_left[s] = 0;
    end
    hot = random_ctx();
    for (int i = 0; i < cycles; i++) begin
      if ($urandom_range(0, 99) < 70) begin
        send(($urandom_range(0, 1) == 1) ? hot : random_ctx());
      end
      if ($urandom_range(0, 99) < 60) begin
        read(random_ctx(), $urandom_range(0, WORDS - 1));
      end
      if ($urandom_range(0, 999) == 0) begin
        hot = random_ctx();
      end
      for (int s = 0; s < NUM_SITES; s++) begin
        if ((clear_left[s] == 0) && ($urandom_range(0, 599) == 0)) begin
          clear_left[s] = $urandom_range(1, 4);
          n_clears++;
        end
        if (clear_left[s] > 0) begin
          site_clear[s] = 1'b1;
          clear_left[s]--;
        end
      end
      if ($urandom_range(0, 14999) == 0) begin
        reset_pulse($urandom_range(1, 5));
      end else begin
        step();
      end
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    clk    = 1'b0;
    rst_n  = 1'b0;
    passed = 0;
    cycle  = 0;
    void'($urandom(SEED));
    for (int c = 0; c < NUM_CTX; c++) begin
      model_reset_ctx(c);
    end
    m_rd_pending        = 1'b0;
    m_applied           = 1'b0;
    prev_valid          = 1'b0;
    prev_take           = 1'b0;
    prev_rst_n          = 1'b0;
    n_counted           = 0;
    n_uncounted         = 0;
    n_dropped           = 0;
    n_forward           = 0;
    n_forward_dropped   = 0;
    n_read_same         = 0;
    n_read_after        = 0;
    n_clears            = 0;
    n_resets            = 0;
    n_first_after_reset = 0;
    n_outputs           = 0;
    n_reads             = 0;
    idle();
    repeat (4) @(negedge clk);

    reset_pulse(4);
    drain();
    test_dropped();
    sweep();
    test_read_timing();
    test_histogram();
    test_back_to_back();
    test_site_clear();
    reset_pulse(2);
    drain();
    sweep();
    test_random(RANDOM_CYCLES);
    sweep();
    reset_pulse(3);
    test_sum_wrap();
    test_random(RANDOM_CYCLES / 4);
    sweep();
    step();

    $display("%s: %0d results counted, %0d cleared, %0d dropped, %0d and %0d back to back", NAME,
             n_counted, n_uncounted, n_dropped, n_forward, n_forward_dropped);
    $display("%s: %0d reads, %0d in an update cycle, %0d just after, %0d clears, %0d resets", NAME,
             n_reads, n_read_same, n_read_after, n_clears, n_resets);
    check(n_outputs > RANDOM_CYCLES, "too few results passed on");
    check(n_uncounted > 20, "too few results met a site clear");
    check(n_dropped > 1000, "too few results dropped by their jobs");
    check(n_forward > 1000, "too few back-to-back results to one context");
    check(n_forward_dropped > 300, "too few results to one context after a dropped one");
    check(n_read_same > 1000, "too few reads in an update cycle");
    check(n_read_after > 1000, "too few reads just after an update");
    check(n_clears > 50, "too few site clears");
    check(n_resets >= 5, "too few resets");
    check(n_first_after_reset == n_resets, "a reset had no result in the next cycle");
    $display("%s: %0d passed, 0 failed", NAME, passed);
    $finish;
  end

endmodule
