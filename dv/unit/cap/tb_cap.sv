// =============================================================================
// tb_cap.sv : capture port unit testbench
// =============================================================================

module tb_cap #(
    parameter string NAME = "tb_cap"
);
  import saw_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int WATCHDOG = 600000;
  localparam int PORT_ID = NUM_PORTS - 1;
  localparam int CFG_WORDS = 24;
  localparam int MAX_EPISODES = 32;
  localparam int MAX_BEATS = 65536;
  localparam int MAX_TRIG = 2048;
  localparam int MAX_ROWS = MAX_TRIG * WIN_ROWS;
  localparam int SITE_RESET_CYCLES = 20;
  localparam int DISABLE_CYCLES = 40;
  localparam int QUIET_CYCLES = 300;

  // Write-port patterns set by the case generator
  localparam int READY_ALWAYS = 0;
  localparam int READY_RANDOM = 1;
  localparam int READY_SLOW = 2;
  localparam int READY_SHARED = 3;
  localparam int READY_RULE = 4;
  localparam int SHARED_PORTS = 8;
  localparam int LOADER_PERIOD = 160;
  localparam int LOADER_BUSY = 27;

  // ---------------------------------------------------------------------------
  // Clock and DUT
  // ---------------------------------------------------------------------------
  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   tvalid;
  logic                   tready;
  logic     [TDATA_W-1:0] tdata;
  cap_cfg_t               cfg;
  logic                   site_rst;
  logic                   site_keep;
  logic                   alloc_req;
  logic                   alloc_ack;
  logic                   alloc_ok;
  seg_id_t                alloc_seg;
  logic                   wr_valid;
  logic                   wr_ready;
  seg_wr_t                wr;
  cap_cnt_t               cnt;

  always #CLK_HALF clk = ~clk;

  saw_cap #(
      .PORT(PORT_ID)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_tvalid   (tvalid),
      .o_tready   (tready),
      .i_tdata    (tdata),
      .i_cfg      (cfg),
      .i_site_rst (site_rst),
      .i_site_keep(site_keep),
      .o_alloc_req(alloc_req),
      .i_alloc_ack(alloc_ack),
      .i_alloc_ok (alloc_ok),
      .i_alloc_seg(alloc_seg),
      .o_wr_valid (wr_valid),
      .i_wr_ready (wr_ready),
      .o_wr       (wr),
      .o_cnt      (cnt)
  );

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  logic [63:0] cfg_mem[MAX_EPISODES*CFG_WORDS+1];
  logic [191:0] beat_mem[MAX_BEATS];
  logic [63:0] trig_mem[MAX_TRIG];
  logic [255:0] row_mem[MAX_ROWS];

  int ep_beats;
  int ep_beat_base;
  int ep_trig_n;
  int ep_trig_base;
  int ep_pre;
  int ep_holdoff;
  int ep_threshold;
  int ep_ready;
  int ep_refuse;
  int ep_gap;
  int ep_site_reset;
  int ep_disable;
  int ep_tail_reset;
  int ep_drops;
  int ep_site_keep;
  int ep_rule_ports;
  int ep_rule_loader;
  int ep_rule_phase;
  int ep_bound_history;
  int ep_bound_stage;
  int ep_bound_table;

  // ---------------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------------
  int passed = 0;
  int cycle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      $display("%s: FAIL at cycle %0d: %s", NAME, cycle, what);
      $fatal(1, "%s: %0d passed, 1 failed", NAME, passed);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "%s: watchdog expired", NAME);
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------
  typedef enum int {
    S_FREE,
    S_OPEN
  } seg_status_e;

  seg_status_e               seg_status        [ NUM_SEG];
  int                        seg_rows          [ NUM_SEG] [WIN_ROWS+1];
  logic        [      255:0] seg_data          [ NUM_SEG] [WIN_ROWS+1];
  int                        seg_pool          [       $];

  bit                        committed         [MAX_TRIG];
  bit                        refused           [MAX_TRIG];
  int                        beat_ptr;
  int                        accepted;
  int                        requests;
  int                        refusals;
  int                        cancels;
  int                        headers;
  int                        headers_total;
  int                        headers_lost;
  int                        seq_expect;
  int                        last_trig;
  int                        reset_beats;
  int                        keep_beats;
  int                        granted_open;
  bit                        scoring;

  // Drain-rule port model: the loader takes its cycles a set time after each
  // window's request, and the port gets every P-th cycle left to the writes,
  // the other ports first after the loader's run
  int                        loader_wait;
  int                        loader_left;
  int                        free_cycles;
  bit                        prev_alloc_req;

  // Buffer fill counted from the port and the extractor strobes
  int                        stored_beats;
  int                        started;
  int                        window_row;
  int                        window_first_beat;
  int                        rows_made;
  int                        rows_written;
  int                        finals_written;
  int                        high_history;
  int                        high_stage;
  int                        high_table;

  // Allocation answer in flight
  bit                        ack_pending;
  int                        ack_delay;

  // Signals of the previous cycle
  bit                        prev_enable;
  bit                        prev_site_rst;
  bit                        prev_site_keep;
  bit                        prev_rst_n;
  bit                        prev_wr_wait;
  seg_wr_t                   prev_wr;
  bit                        prev_tvalid_wait;
  logic        [TDATA_W-1:0] prev_tdata;

  function automatic void scoreboard_reset();
    seg_pool.delete();
    for (int i = 0; i < NUM_SEG; i++) begin
      seg_status[i] = S_FREE;
      seg_pool.push_back(i);
    end
    for (int t = 0; t < MAX_TRIG; t++) begin
      committed[t] = 1'b0;
      refused[t]   = 1'b0;
    end
    accepted       = 0;
    requests       = 0;
    refusals       = 0;
    cancels        = 0;
    headers        = 0;
    seq_expect     = 0;
    last_trig      = -1;
    granted_open   = 0;
    ack_pending    = 1'b0;
    prev_wr_wait   = 1'b0;
    reset_beats    = 0;
    keep_beats     = 0;
    headers_lost   = 0;
    loader_wait    = -1;
    loader_left    = 0;
    free_cycles    = 0;
    prev_alloc_req = 1'b0;
    stored_beats   = 0;
    started        = 0;
    window_row     = 0;
    rows_made      = 0;
    rows_written   = 0;
    finals_written = 0;
    high_history   = 0;
    high_stage     = 0;
    high_table     = 0;
  endfunction

  // Beat index of a sample, rounded down for the zero samples before 0
  function automatic int beat_of(input int sample);
    return (sample >= 0) ? sample / LANES : -((LANES - 1 - sample) / LANES);
  endfunction

  function automatic int find_trigger(logic [63:0] ts);
    for (int t = last_trig + 1; t < ep_trig_n; t++) begin
      if (trig_mem[ep_trig_base+t] == ts) begin
        return t;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Observer
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      observe();
    end
    prev_enable   = cfg.enable;
    prev_site_rst = site_rst;
    prev_site_keep = site_keep;
    prev_rst_n    = rst_n;
  end

  // The history holds the beats from the oldest one a row reads to the
  // newest one stored. The staging buffer holds the rows made and not yet
  // taken by the write register, and the window table every window from its
  // start until its header or cancel is taken.
  task automatic measure_fill();
    int in_stage;
    int in_table;
    in_stage   = rows_made - rows_written - int'(wr_valid && (wr.kind == WR_DATA));
    in_table   = started - finals_written - int'(wr_valid && (wr.kind != WR_DATA));
    high_stage = (in_stage > high_stage) ? in_stage : high_stage;
    high_table = (in_table > high_table) ? in_table : high_table;

    if (dut.start) begin
      int trig;
      check(started < ep_trig_n, "window started without a trigger");
      trig = int'(trig_mem[ep_trig_base+started]);
      window_first_beat = beat_of(trig - ((ep_pre > WIN_LEN - 1) ? WIN_LEN - 1 : ep_pre));
      window_row = 0;
      started++;
    end
    if (dut.ext_push) begin
      int held = stored_beats - (window_first_beat + window_row);
      high_history = (held > high_history) ? held : high_history;
      window_row++;
      rows_made++;
    end
    if (dut.det_valid) begin
      stored_beats++;
    end
    if (wr_valid && wr_ready) begin
      if (wr.kind == WR_DATA) begin
        rows_written++;
      end else begin
        finals_written++;
      end
    end
  endtask

  task automatic observe();
    if (ep_ready == READY_RULE) begin
      measure_fill();
    end

    // Stream: never backpressure while enabled and out of reset
    if (prev_rst_n) begin
      check(tready == (prev_enable && !prev_site_rst && !site_rst),
            "tready does not follow enable and reset");
      check(!(tvalid && tready && site_rst), "beat accepted in a site reset");
    end
    if (prev_tvalid_wait) begin
      check(tvalid && (tdata == prev_tdata), "testbench changed a waiting beat");
    end
    prev_tvalid_wait = tvalid && !tready;
    prev_tdata       = tdata;
    if (tvalid && tready) begin
      beat_ptr++;
      accepted++;
    end

    // Allocation requests and answers
    if (alloc_ack) begin
      check(alloc_req, "answer shown without a request");
      ack_pending = 1'b0;
      requests++;
      if (alloc_ok) begin
        check(seg_status[alloc_seg] == S_FREE, "segment granted twice");
        seg_status[alloc_seg] = S_OPEN;
        for (int r = 0; r <= WIN_ROWS; r++) begin
          seg_rows[alloc_seg][r] = 0;
        end
        granted_open++;
      end else begin
        refusals++;
        if (requests - 1 < MAX_TRIG) begin
          refused[requests-1] = 1'b1;
        end
      end
    end else if (alloc_req && !ack_pending) begin
      ack_pending = 1'b1;
      // The buffer answers after one cycle plus its round-robin wait
      if (ep_ready == READY_RULE) begin
        ack_delay = ep_rule_ports;
      end else begin
        ack_delay = $urandom_range((ep_ready == READY_SHARED) ? SHARED_PORTS : NUM_PORTS, 1);
      end
    end

    // Row writes
    if (prev_wr_wait) begin
      check(wr_valid && (wr == prev_wr), "write payload changed while waiting");
    end
    prev_wr_wait = wr_valid && !wr_ready;
    prev_wr      = wr;
    if (wr_valid && wr_ready) begin
      int seg = int'(wr.seg);
      check(seg_status[seg] == S_OPEN, $sformatf("write to segment %0d not granted", seg));
      case (wr.kind)
        WR_DATA: begin
          check((wr.row >= 1) && (int'(wr.row) <= WIN_ROWS), "data row out of range");
          seg_rows[seg][wr.row]++;
          seg_data[seg][wr.row] = wr.data;
        end
        WR_HEADER: begin
          int t = scoring ? find_trigger(wr.data[HDR_TS_LSB+:64]) : 0;
          check(wr.row == 0, "header not in row 0");
          check((t >= 0) || !scoring, $sformatf(
                "header timestamp %0d is no expected trigger", wr.data[HDR_TS_LSB+:64]));
          check((int'(wr.data[HDR_SEQ_LSB+:32]) == seq_expect) || !scoring,
                "sequence number wrong");
          check(int'(wr.data[HDR_PORT_LSB+:3]) == PORT_ID, "port field wrong");
          check(wr.data[HDR_FLAGS_LSB+:8] == '0, "capture flags not zero");
          check(wr.data[103:99] == '0 && wr.data[255:112] == '0, "reserved header bits set");
          for (int r = 1; r <= WIN_ROWS; r++) begin
            check(seg_rows[seg][r] == 1, $sformatf("row %0d written %0d times", r, seg_rows[seg][r]
                  ));
            if (scoring) begin
              check(seg_data[seg][r] == row_mem[(ep_trig_base+t)*WIN_ROWS+r-1], $sformatf(
                    "trigger %0d row %0d wrong", t, r));
            end
          end
          // A header taken in a site reset or abort does not commit
          last_trig = t;
          if (site_rst) begin
            headers_lost++;
          end else begin
            committed[t] = 1'b1;
            seq_expect++;
            headers++;
            headers_total++;
          end
          seg_status[seg] = S_FREE;
          seg_pool.push_back(seg);
          granted_open--;
        end
        WR_CANCEL: begin
          cancels++;
          seg_status[seg] = S_FREE;
          seg_pool.push_back(seg);
          granted_open--;
        end
        default: begin
          check(1'b0, "unknown write kind");
        end
      endcase
    end

    // The sequence number restarts once a site reset ends, and runs on
    // through a site-error abort
    if (site_rst && site_keep) begin
      keep_beats = accepted;
    end else if (site_rst) begin
      headers     = 0;
      reset_beats = accepted;
    end
    if (prev_site_rst && !site_rst && !prev_site_keep) begin
      seq_expect = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  // Inputs change one time unit after the rising edge.
  task automatic drive();
    // Stream, held while waiting
    if (!prev_tvalid_wait) begin
      if ((beat_ptr < ep_beats) && ($urandom_range(99, 0) >= ep_gap)) begin
        tvalid = 1'b1;
        tdata  = beat_mem[ep_beat_base+beat_ptr];
      end else begin
        tvalid = 1'b0;
      end
    end

    // Allocation answer after a random delay, or after the requests of the
    // other ports of the drain rule
    alloc_ack = 1'b0;
    alloc_ok  = 1'b0;
    if (ack_pending) begin
      if (ack_delay > 1) begin
        ack_delay--;
      end else begin
        alloc_ack = 1'b1;
        alloc_ok  = !((ep_refuse != 0) && (requests % 3 == 2)) && (seg_pool.size() > 0);
        if (alloc_ok) begin
          alloc_seg = SEG_W'(seg_pool.pop_front());
        end
      end
    end

    // Write port
    case (ep_ready)
      READY_ALWAYS: wr_ready = 1'b1;
      READY_RANDOM: wr_ready = $urandom_range(1, 0) == 1;
      READY_SLOW: wr_ready = (cycle % 12) == 0;
      READY_RULE: begin
        if (alloc_req && !prev_alloc_req) begin
          loader_wait = ep_rule_phase;
        end
        prev_alloc_req = alloc_req;
        if (loader_wait == 0) begin
          loader_left = ep_rule_loader;
        end
        loader_wait = (loader_wait >= 0) ? loader_wait - 1 : -1;
        if (loader_left > 0) begin
          wr_ready = 1'b0;
          loader_left--;
          free_cycles = 0;
        end else begin
          wr_ready = (free_cycles % ep_rule_ports) == ep_rule_ports - 1;
          free_cycles++;
        end
      end
      default: wr_ready = ((cycle % SHARED_PORTS) == 3) && ((cycle % LOADER_PERIOD) >= LOADER_BUSY);
    endcase
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    drive();
  endtask

  task automatic load_episode(input int e);
    int b = 1 + e * CFG_WORDS;
    ep_beats         = int'(cfg_mem[b+0]);
    ep_beat_base     = int'(cfg_mem[b+1]);
    ep_trig_n        = int'(cfg_mem[b+2]);
    ep_trig_base     = int'(cfg_mem[b+3]);
    ep_pre           = int'(cfg_mem[b+4]);
    ep_holdoff       = int'(cfg_mem[b+5]);
    ep_threshold     = int'(cfg_mem[b+6]);
    ep_ready         = int'(cfg_mem[b+7]);
    ep_refuse        = int'(cfg_mem[b+8]);
    ep_gap           = int'(cfg_mem[b+9]);
    ep_site_reset    = int'(cfg_mem[b+10]);
    ep_disable       = int'(cfg_mem[b+11]);
    ep_tail_reset    = int'(cfg_mem[b+12]);
    ep_drops         = int'(cfg_mem[b+13]);
    ep_site_keep     = int'(cfg_mem[b+14]);
    ep_rule_ports    = int'(cfg_mem[b+15]);
    ep_rule_loader   = int'(cfg_mem[b+16]);
    ep_bound_history = int'(cfg_mem[b+17]);
    ep_bound_stage   = int'(cfg_mem[b+18]);
    ep_bound_table   = int'(cfg_mem[b+19]);
    ep_rule_phase    = int'(cfg_mem[b+20]);
  endtask

  // ---------------------------------------------------------------------------
  // One episode
  // ---------------------------------------------------------------------------
  task automatic run_episode(input int e);
    int quiet;
    int expect_trig;
    int expect_commit;
    load_episode(e);
    if ((ep_ready == READY_RULE) && (ep_rule_ports > NUM_PORTS)) begin
      $display("%s: episode %0d needs %0d ports, skipped", NAME, e, ep_rule_ports);
      return;
    end
    $display("%s: episode %0d, %0d beats, %0d triggers, pre %0d, holdoff %0d", NAME, e, ep_beats,
             ep_trig_n, ep_pre, ep_holdoff);

    // Global reset with the new configuration, stream waiting from the first
    // cycle after it
    rst_n         = 1'b0;
    tvalid        = 1'b0;
    site_rst      = 1'b0;
    site_keep     = 1'b0;
    alloc_ack     = 1'b0;
    cfg.enable    = 1'b1;
    cfg.pre       = 7'(ep_pre);
    cfg.holdoff   = 16'(ep_holdoff);
    cfg.threshold = 32'(ep_threshold);
    repeat (3) @(posedge clk);
    #1;
    scoreboard_reset();
    scoring = 1'b1;
    beat_ptr = 0;
    prev_tvalid_wait = 1'b0;
    rst_n = 1'b1;
    tvalid = 1'b1;
    tdata = beat_mem[ep_beat_base];

    while (beat_ptr < ep_beats) begin
      step();

      // Pause the port for a while
      if ((ep_disable != 0) && (beat_ptr == ep_disable) && cfg.enable) begin
        cfg.enable = 1'b0;
        repeat (DISABLE_CYCLES) begin
          step();
        end
        cfg.enable = 1'b1;
        ep_disable = 0;
      end

      // Site reset or site-error abort in the middle of traffic. A site-error
      // abort starts while a header is offered, so that it meets the abort.
      if ((ep_site_reset != 0) && (beat_ptr >= ep_site_reset) && (ep_site_keep != 0 ?
          (wr_valid && (wr.kind == WR_HEADER)) : (wr_valid || alloc_req))) begin
        int triggers_held = int'(cnt.triggers);
        site_rst  = 1'b1;
        site_keep = ep_site_keep != 0;
        repeat (SITE_RESET_CYCLES) begin
          step();
          if (site_keep) begin
            check(int'(cnt.committed) == headers, "committed count wrong in a site-error abort");
            check(int'(cnt.triggers) >= triggers_held, "trigger count lost in a site-error abort");
          end else begin
            check(cnt == '0, "counters not clear in a site reset");
          end
        end
        site_rst = 1'b0;
        site_keep = 1'b0;
        ep_site_reset = 0;
      end
    end
    tvalid = 1'b0;
    check(ep_site_reset == 0, "site reset never started");

    // Drain
    quiet = 0;
    while (quiet < QUIET_CYCLES) begin
      step();
      quiet = (wr_valid || alloc_req || ack_pending) ? 0 : quiet + 1;
    end

    // Counters and completeness
    check(granted_open == 0, "a granted segment was neither committed nor cancelled");
    if (keep_beats != 0) begin
      expect_trig = ep_trig_n;
      for (int t = 0; t < ep_trig_n; t++) begin
        if (trig_mem[ep_trig_base+t] >= 64'(8 * keep_beats)) begin
          check(committed[t], $sformatf("trigger %0d after the site-error abort not stored", t));
        end
      end
    end else if (reset_beats == 0) begin
      expect_trig = ep_trig_n;
    end else begin
      expect_trig = 0;
      for (int t = 0; t < ep_trig_n; t++) begin
        if (trig_mem[ep_trig_base+t] >= 64'(8 * reset_beats)) begin
          expect_trig++;
          check(committed[t], $sformatf("trigger %0d after the site reset not stored", t));
        end
      end
    end
    check(int'(cnt.triggers) == expect_trig, $sformatf(
          "trigger count %0d, expected %0d", cnt.triggers, expect_trig));
    check(int'(cnt.committed) == headers, "committed count wrong");
    if (keep_beats != 0) begin
      check(headers > 0, "no window stored around the site-error abort");
      check(headers_lost > 0, "no header met the site-error abort");
    end else if (reset_beats == 0) begin
      // A window dropped before its request gets no segment and no cancel
      check(int'(cnt.drop_noseg) == refusals, "drop_noseg count wrong");
      check(int'(cnt.drop_drain) >= cancels, "drop_drain below the cancels seen");
      check(requests == headers + refusals + cancels, "request without an outcome");
      check(headers + refusals + int'(cnt.drop_drain) == ep_trig_n, "windows lost");
      if (ep_drops == 0) begin
        check(cnt.drop_drain == 0, "drain drop on a port with time to drain");
        check(requests == ep_trig_n, "one request per trigger");
      end
    end else begin
      check(cnt.drop_drain == 0, "drain drop on a free port");
    end
    if (ep_drops != 0) begin
      check(cancels > 0, "slow port caused no drain drop");
    end else if ((reset_beats == 0) && (keep_beats == 0)) begin
      check(cancels == 0, "window dropped on a port with time to drain");
      expect_commit = 0;
      for (int t = 0; t < ep_trig_n; t++) begin
        check(committed[t] == !refused[t], $sformatf(
              "trigger %0d stored %0d refused %0d", t, committed[t], refused[t]));
        expect_commit += int'(!refused[t]);
      end
      check(headers == expect_commit, "committed windows");
    end
    if (ep_refuse != 0) begin
      check(refusals > 0, "no refusal made");
    end
    $display("%s:   %0d committed, %0d refused, %0d dropped (%0d after allocation)", NAME, headers,
             refusals, cnt.drop_drain, cancels);

    // Each high-water mark must reach its derived bound and fit its depth
    if (ep_ready == READY_RULE) begin
      $display("%s:   %0d ports, history %0d of %0d, staging %0d of %0d, windows %0d of %0d", NAME,
               ep_rule_ports, high_history, $bits(dut.hist_valid_r), high_stage, dut.STAGE_DEPTH,
               high_table, $bits(dut.win_closed_r));
      check(started == ep_trig_n, "a window did not start");
      check(high_history == ep_bound_history, $sformatf(
            "history held %0d beats, derived bound %0d", high_history, ep_bound_history));
      check(high_stage == ep_bound_stage, $sformatf(
            "staging held %0d rows, derived bound %0d", high_stage, ep_bound_stage));
      check(high_table == ep_bound_table, $sformatf(
            "window table held %0d windows, derived bound %0d", high_table, ep_bound_table));
      check(high_history <= $bits(dut.hist_valid_r), "history bound above its depth");
      check(high_stage <= dut.STAGE_DEPTH, "staging bound above its depth");
      check(high_table <= $bits(dut.win_closed_r), "window table bound above its depth");
    end

    // Global reset in the middle of traffic: replay the stream and cut it
    if (ep_tail_reset != 0) begin
      scoring  = 1'b0;
      beat_ptr = 0;
      quiet    = 0;
      while ((quiet < ep_beats / 3) || !(wr_valid || alloc_req)) begin
        step();
        quiet++;
        check(quiet < ep_beats, "no window in flight to reset");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int episodes;
    int seed = 32'hCA9_0002;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $readmemh("cap_cfg.hex", cfg_mem);
    $readmemh("cap_beats.hex", beat_mem);
    $readmemh("cap_trig.hex", trig_mem);
    $readmemh("cap_rows.hex", row_mem);
    episodes = int'(cfg_mem[0]);
    check((episodes > 0) && (episodes <= MAX_EPISODES), "case file");
    headers_total = 0;
    cfg           = '0;
    wr_ready      = 1'b0;
    alloc_seg     = '0;
    for (int e = 0; e < episodes; e++) begin
      run_episode(e);
    end
    check(headers_total > 100, "too few windows checked");
    $display("%s: %0d passed, 0 failed", NAME, passed);
    $finish;
  end

endmodule
