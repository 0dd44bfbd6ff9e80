// =============================================================================
// tb_tc.sv : template cache testbench
// =============================================================================

module tb_tc;

  import saw_pkg::*;
  import saw_tc_pkg::*;
  import tb_tc_pkg::*;

  localparam longint unsigned CYCLE_LIMIT = 3_000_000;
  localparam int unsigned WAIT_LIMIT = 20_000;
  localparam int unsigned TRACE_MAX = 8192;
  localparam int unsigned EVENT_MAX = 16384;
  localparam int unsigned BOUND_MAX = 256;
  localparam int unsigned LINE_MAX = 256;
  localparam int unsigned LINE_OWN = 0;
  localparam int unsigned LINE_LIMIT = 2;

  localparam logic [7:0] CMD_SECTION = 8'h01;
  localparam logic [7:0] CMD_READ = 8'h02;
  localparam logic [7:0] CMD_TOUCH = 8'h03;
  localparam logic [7:0] CMD_DRAIN = 8'h04;
  localparam logic [7:0] CMD_RESUME = 8'h05;
  localparam logic [7:0] CMD_CHECK = 8'h06;
  localparam logic [7:0] CMD_PREEMPT = 8'h07;
  localparam logic [7:0] CMD_END = 8'hFF;

  localparam logic [3:0] EV_HIT = 4'h1;
  localparam logic [3:0] EV_MISS = 4'h2;
  localparam logic [3:0] EV_FILL = 4'h3;

  typedef struct {
    ctx_id_t         ctx;
    stream_id_t      stream;
    bit              epoch;
    int unsigned     cancels;
    beat_addr_t      addr;
    bit              trace;
    bit              must_err;
    longint unsigned accepted;
  } read_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                             clk = 1'b0;
  logic                             rst_n;
  longint unsigned                  cycle;

  logic                             rd_valid;
  logic                             rd_ready;
  tc_req_t                          rd;
  logic                             rsp_valid;
  tc_rsp_t                          rsp;
  logic                             run_valid;
  slot_t                            run_slot;
  logic            [     SLOTS-1:0] cancel;
  logic            [     SLOTS-1:0] epoch;
  logic            [     SLOTS-1:0] slot_valid;
  line_addr_t                       slot_base       [  SLOTS];
  ctx_cfg_t                         ctx_cfg         [NUM_CTX];
  logic                             maint_valid;
  logic                             maint_ready;
  tc_maint_t                        maint;
  logic                             swap_valid;
  logic            [     CTX_W-1:0] swap_ctx;
  line_addr_t                       swap_old_base;
  logic            [   NUM_CTX-1:0] swap_pending;
  logic                             poison_valid;
  logic            [   NUM_CTX-1:0] poison_ctx;
  logic            [ NUM_SITES-1:0] site_clean;
  logic                             touch_done_valid;
  tc_touch_done_t                   touch_done;
  logic                             arvalid;
  logic                             arready;
  logic            [   TC_ID_W-1:0] arid;
  logic            [AXI_ADDR_W-1:0] araddr;
  logic            [           7:0] arlen;
  logic            [           2:0] arsize;
  logic            [           1:0] arburst;
  logic                             rvalid;
  logic                             rready;
  logic            [   TC_ID_W-1:0] rid;
  logic            [AXI_DATA_W-1:0] rdata;
  logic            [           1:0] rresp;
  logic                             rlast;
  int unsigned                      protocol_errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  saw_tc dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rd_valid       (rd_valid),
      .o_rd_ready       (rd_ready),
      .i_rd             (rd),
      .o_rsp_valid      (rsp_valid),
      .o_rsp            (rsp),
      .i_run_valid      (run_valid),
      .i_run_slot       (run_slot),
      .i_cancel         (cancel),
      .i_slot_base_valid(slot_valid),
      .i_slot_base      (slot_base),
      .i_ctx_cfg        (ctx_cfg),
      .i_maint_valid    (maint_valid),
      .o_maint_ready    (maint_ready),
      .i_maint          (maint),
      .i_swap_valid     (swap_valid),
      .i_swap_ctx       (swap_ctx),
      .i_swap_old_base  (swap_old_base),
      .o_swap_pending   (swap_pending),
      .o_poison_valid   (poison_valid),
      .o_poison_ctx     (poison_ctx),
      .o_site_clean     (site_clean),
      .o_touch_done_valid(touch_done_valid),
      .o_touch_done     (touch_done),
      .o_arvalid        (arvalid),
      .i_arready        (arready),
      .o_arid           (arid),
      .o_araddr         (araddr),
      .o_arlen          (arlen),
      .o_arsize         (arsize),
      .o_arburst        (arburst),
      .i_rvalid         (rvalid),
      .o_rready         (rready),
      .i_rid            (rid),
      .i_rdata          (rdata),
      .i_rresp          (rresp),
      .i_rlast          (rlast)
  );

  tb_tc_mem u_mem (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_arvalid        (arvalid),
      .o_arready        (arready),
      .i_arid           (arid),
      .i_araddr         (araddr),
      .i_arlen          (arlen),
      .i_arsize         (arsize),
      .i_arburst        (arburst),
      .o_rvalid         (rvalid),
      .i_rready         (rready),
      .o_rid            (rid),
      .o_rdata          (rdata),
      .o_rresp          (rresp),
      .o_rlast          (rlast),
      .o_protocol_errors(protocol_errors)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int unsigned passed;
  int unsigned failed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_tc: FAIL at cycle %0d: %s", cycle, what);
      $display("tb_tc: %0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_tc: %s", what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      check(1'b0, "cycle watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Read driver
  // ---------------------------------------------------------------------------
  // Trace reads are held back while an earlier read of the same set is still
  // open, so the accesses of one set never overlap.
  read_t           issue_q       [         $];
  read_t           expect_q      [TC_STREAMS] [$];
  read_t           stale_q       [TC_STREAMS] [$];
  int unsigned     cancel_count  [TC_STREAMS];
  int unsigned     stale_answers;
  read_t           current;
  read_t           preload;
  bit              preload_valid;
  int unsigned     set_open      [   TC_SETS];
  int unsigned     issue_pct;
  int unsigned     responses     [TC_STREAMS];
  int unsigned     err_responses;
  longint unsigned last_abort    [   NUM_CTX];

  // Set of a context's copy of a line: A[6:0] XOR (bitrev(c) << (7 - CTX_W))
  function automatic tc_set_t cache_set(input ctx_id_t ctx, input line_addr_t line);
    ctx_id_t reversed;
    reversed = {<<{ctx}};
    return line[TC_SET_W-1:0] ^ (tc_set_t'(reversed) << (TC_SET_W - CTX_W));
  endfunction

  function automatic tc_set_t set_of(input read_t r);
    return cache_set(r.ctx, line_addr_t'(r.addr >> 1));
  endfunction

  function automatic read_t make_read(input ctx_id_t ctx, input int stream, input line_addr_t line,
                                      input bit half, input bit must_err);
    read_t r;
    r.ctx      = ctx;
    r.stream   = stream_id_t'(stream);
    r.epoch    = 1'b0;
    r.cancels  = 0;
    r.addr     = {line, half};
    r.trace    = 1'b0;
    r.must_err = must_err;
    r.accepted = 0;
    return r;
  endfunction

  logic rst_prev;

  always @(posedge clk) begin
    rst_prev <= rst_n;
    if (!rst_n) begin
      rd_valid <= preload_valid;
      current  <= preload;
      rd       <= '{slot: slot_t'(preload.stream), epoch: epoch[preload.stream], ctx: preload.ctx,
                    addr: preload.addr};
      if (preload_valid && preload.trace) begin
        set_open[set_of(preload)]++;
      end
      if (!rst_prev) begin
        check(!rd_ready && !arvalid && !rsp_valid && !maint_ready && !rready,
              "a port is active during reset");
      end
    end else begin
      bit free;
      free = !rd_valid;
      if (rd_valid && rd_ready) begin
        read_t taken;
        taken          = current;
        taken.accepted = cycle;
        if (current.cancels == cancel_count[current.stream]) begin
          expect_q[current.stream].push_back(taken);
        end else begin
          stale_q[current.stream].push_back(taken);
        end
        rd_valid <= 1'b0;
        free = 1'b1;
      end
      if (free && (issue_q.size() != 0) && ($urandom_range(99) < issue_pct)) begin
        read_t next;
        next = issue_q[0];
        if (!next.trace || (set_open[set_of(next)] == 0)) begin
          void'(issue_q.pop_front());
          if (next.trace) begin
            set_open[set_of(next)]++;
          end
          next.epoch   = epoch[next.stream];
          next.cancels = cancel_count[next.stream];
          current  <= next;
          rd_valid <= 1'b1;
          rd       <= '{slot: slot_t'(next.stream), epoch: epoch[next.stream], ctx: next.ctx,
                        addr: next.addr};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response checker
  // ---------------------------------------------------------------------------
  // Timed streams record the cycle each read was taken and its latency
  bit              timed_on      [TC_STREAMS];
  longint unsigned timed_accept  [TC_STREAMS] [$];
  longint unsigned timed_latency [TC_STREAMS] [$];

  always @(posedge clk) begin
    if (rst_n && rsp_valid) begin
      read_t want;
      check(rsp.slot < slot_t'(TC_STREAMS), "response on an unknown stream");
      if (rsp.epoch != epoch[rsp.slot]) begin
        check(stale_q[rsp.slot].size() != 0, $sformatf(
              "response to a cancelled read that was not outstanding, stream %0d", rsp.slot));
        want = stale_q[rsp.slot].pop_front();
        stale_answers++;
      end else begin
        check(expect_q[rsp.slot].size() != 0, $sformatf(
              "unexpected response on stream %0d", rsp.slot));
        want = expect_q[rsp.slot].pop_front();
      end
      if (rsp.err) begin
        check(want.must_err || (last_abort[want.ctx] + 4 >= want.accepted), $sformatf(
              "error response for ctx %0d beat %h", want.ctx, want.addr));
        check(rsp.data == '0, "error response with data");
        err_responses++;
      end else begin
        check(!want.must_err, $sformatf("data for a read that must fail, beat %h", want.addr));
        check(rsp.data == mem_row(want.addr), $sformatf(
              "data mismatch ctx %0d stream %0d beat %h", want.ctx, want.stream, want.addr));
      end
      if (want.trace) begin
        set_open[set_of(want)]--;
      end
      if (timed_on[rsp.slot]) begin
        timed_accept[rsp.slot].push_back(want.accepted);
        timed_latency[rsp.slot].push_back(cycle - want.accepted);
      end
      responses[rsp.slot]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Policy monitor
  // ---------------------------------------------------------------------------
  // Lookups of reads and touches and every install, recorded per set. Replays
  // of queued reads are not accesses and are not recorded.
  logic        [15:0] events      [TC_SETS] [$];
  bit                 preempt_on;
  ctx_id_t            preempt_ctx;
  bit                 resume_on;
  ctx_id_t            resume_ctx;
  int unsigned        resume_miss [TC_SETS];
  int unsigned        line_miss   [int];
  int unsigned        hits_seen;
  int unsigned        misses_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      op_e     kind;
      tc_set_t set;
      kind = dut.u_lookup.s2_r.kind;
      set  = dut.u_lookup.set2;
      if (((kind == OP_READ) || (kind == OP_TOUCH)) && !dut.u_lookup.abort2 &&
          !dut.u_lookup.o_touch_retry) begin
        if (dut.u_lookup.hit) begin
          events[set].push_back({EV_HIT, 4'h0, 8'(dut.u_lookup.s2_r.ctx)});
          hits_seen++;
        end else begin
          events[set].push_back({EV_MISS, 4'h0, 8'(dut.u_lookup.s2_r.ctx)});
          misses_seen++;
          if (resume_on && (dut.u_lookup.s2_r.ctx == resume_ctx)) begin
            resume_miss[set]++;
            line_miss[int'(dut.u_lookup.s2_r.line)]++;
          end
        end
      end
      if (dut.u_lookup.install) begin
        events[set].push_back({EV_FILL, 4'(dut.u_lookup.victim), 8'(dut.u_lookup.s2_r.ctx)});
      end
    end
  end

  function automatic void clear_events();
    for (int s = 0; s < TC_SETS; s++) begin
      events[s].delete();
      resume_miss[s] = 0;
    end
    line_miss.delete();
    preempt_on = 1'b0;
    resume_on  = 1'b0;
  endfunction

  // Poison record
  int unsigned poison_count;
  ctx_mask_t   poison_last;
  ctx_mask_t   poison_allowed;

  always @(posedge clk) begin
    if (rst_n && poison_valid) begin
      poison_count++;
      poison_last = poison_ctx;
      check(poison_ctx != '0, "poison without a requester");
      check((poison_ctx & ~poison_allowed) == '0, "poison of a context that asked for no bad line");
    end
  end

  // Touch record: every touch taken ends with exactly one completion, which
  // names the context and generation it was sent with
  typedef struct {
    ctx_id_t         ctx;
    gen_t            gen;
    bit              full;
    longint unsigned at;
  } done_t;

  logic        [NUM_SITES-1:0] touch_open;
  ctx_id_t                     open_ctx     [NUM_SITES];
  gen_t                        open_gen     [NUM_SITES];
  done_t                       done_q       [$];
  int unsigned                 touches_sent;
  int unsigned                 touches_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      touch_open = '0;
    end else begin
      if (touch_done_valid) begin
        site_id_t site;
        site = ctx_site(touch_done.ctx);
        check(touch_open[site] && (open_ctx[site] == touch_done.ctx) &&
              (open_gen[site] == touch_done.gen), $sformatf(
              "touch end of context %0d generation %0d with no such touch open",
              touch_done.ctx,
              touch_done.gen
              ));
        touch_open[site] = 1'b0;
        done_q.push_back('{ctx: touch_done.ctx, gen: touch_done.gen, full: touch_done.full,
                           at: cycle});
        touches_done++;
      end
      if (maint_valid && maint_ready && (maint.op == TCM_TOUCH)) begin
        check(!touch_open[maint.site], "touch sent while the site has one open");
        touch_open[maint.site] = 1'b1;
        open_ctx[maint.site]   = maint.ctx;
        open_gen[maint.site]   = maint.gen;
        touches_sent++;
      end
    end
  end

  task automatic wait_touch_free(input int site);
    int unsigned waited;
    waited = 0;
    while (touch_open[site]) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        check(1'b0, $sformatf("timed out waiting for the touch of site %0d to end", site));
      end
    end
  endtask

  // Next completion of a context, at most limit cycles away
  task automatic wait_done(input int ctx, input int unsigned limit, output done_t done);
    int unsigned waited;
    waited = 0;
    forever begin
      for (int i = 0; i < done_q.size(); i++) begin
        if (done_q[i].ctx == ctx_id_t'(ctx)) begin
          done = done_q[i];
          done_q.delete(i);
          return;
        end
      end
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        check(1'b0, $sformatf("no touch completion of context %0d", ctx));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cache state probes
  // ---------------------------------------------------------------------------
  function automatic tag_entry_t tag_of(input int set, input int way);
    case (way)
      0: return dut.u_lookup.g_tag[0].u_tag.mem_r[set];
      1: return dut.u_lookup.g_tag[1].u_tag.mem_r[set];
      2: return dut.u_lookup.g_tag[2].u_tag.mem_r[set];
      3: return dut.u_lookup.g_tag[3].u_tag.mem_r[set];
      4: return dut.u_lookup.g_tag[4].u_tag.mem_r[set];
      5: return dut.u_lookup.g_tag[5].u_tag.mem_r[set];
      6: return dut.u_lookup.g_tag[6].u_tag.mem_r[set];
      default: return dut.u_lookup.g_tag[7].u_tag.mem_r[set];
    endcase
  endfunction

  // Way holding the context's copy of the line, or -1. The owner flops must
  // agree with the tag.
  function automatic int way_of(input ctx_id_t ctx, input line_addr_t line);
    int set;
    set = int'(cache_set(ctx, line));
    for (int w = 0; w < TC_WAYS; w++) begin
      tag_entry_t entry;
      entry = tag_of(set, w);
      if (dut.u_lookup.u_repl.valid_r[set][w] && (entry.ctx == ctx) && (entry.tag == line[$bits(
              line_addr_t
          )-1:TC_SET_W])) begin
        check(dut.u_lookup.u_repl.owner_r[set][w] == ctx, "owner flops differ from the tag");
        return w;
      end
    end
    return -1;
  endfunction

  function automatic bit holds(input int ctx, input line_addr_t line);
    return way_of(ctx_id_t'(ctx), line) >= 0;
  endfunction

  function automatic int mshr_of(input int ctx, input line_addr_t line);
    for (int m = 0; m < TC_MSHRS; m++) begin
      if ((dut.u_mshr.state_r[m] != MSHR_FREE) && (dut.u_mshr.line_r[m] == line) &&
          (dut.u_mshr.ctx_r[m] == ctx_id_t'(ctx))) begin
        return m;
      end
    end
    return -1;
  endfunction

  function automatic int busy_mshrs();
    int count;
    count = 0;
    for (int m = 0; m < TC_MSHRS; m++) begin
      if (dut.u_mshr.state_r[m] != MSHR_FREE) begin
        count++;
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  // The stimulus runs at the falling edge, where it cannot race the rising
  // edge at which the cache and the testbench processes sample. An input that
  // must change only after the next rising edge is written with an
  // intra-assignment event control. Verilator keeps one pending update per
  // such statement, so none of them may run twice before that edge.
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  function automatic bit quiet();
    bit idle;
    idle = (issue_q.size() == 0) && !rd_valid && (busy_mshrs() == 0) &&
        (dut.u_maint.walk_state_r == '0) && (touch_open == '0) &&
        (dut.u_maint.purge_state_r == 0) && !dut.u_maint.maint_valid_r;
    for (int k = 0; k < TC_STREAMS; k++) begin
      idle = idle && (expect_q[k].size() == 0);
    end
    return idle;
  endfunction

  task automatic wait_quiet(input string what);
    int unsigned waited;
    waited = 0;
    while (!quiet()) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        check(1'b0, {"timed out waiting for ", what});
      end
    end
    wait_cycles(4);
  endtask

  task automatic wait_until_pending_clear(input int ctx, input string what);
    int unsigned waited;
    waited = 0;
    while (swap_pending[ctx]) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        check(1'b0, {"timed out waiting for ", what});
      end
    end
  endtask

  task automatic reset_dut(input bit with_preload);
    @(negedge clk);
    rst_n <= @(posedge clk) 1'b0;
    wait_cycles(3);
    issue_q.delete();
    for (int k = 0; k < TC_STREAMS; k++) begin
      expect_q[k].delete();
      stale_q[k].delete();
      cancel_count[k] = 0;
      responses[k] = 0;
    end
    for (int s = 0; s < TC_SETS; s++) begin
      set_open[s] = 0;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      last_abort[c] = 0;
    end
    ar_count.delete();
    hold_line.delete();
    error_line.delete();
    hold_all       = 1'b0;
    poison_allowed = '0;
    touches_sent -= $countones(touch_open);
    done_q.delete();
    epoch          = '0;
    cancel         = '0;
    preload_valid  = with_preload;
    clear_events();
    @(negedge clk);
    rst_n <= @(posedge clk) 1'b1;
    @(negedge clk);
    preload_valid = 1'b0;
  endtask

  // A touch of a site is sent only once the site's previous touch has ended,
  // as the context table does, and carries the context's current generation.
  task automatic send_maint(input tc_maint_op_e op, input int ctx, input int site,
                            input line_addr_t base);
    @(negedge clk);
    if (op == TCM_TOUCH) begin
      wait_touch_free(site);
    end
    maint_valid <= @(posedge clk) 1'b1;
    maint <= @(posedge clk) '{
        op: op,
        ctx: ctx_id_t'(ctx),
        site: site_id_t'(site),
        base: base,
        gen: ctx_cfg[ctx].gen
    };
    @(negedge clk);
    while (!maint_ready) begin
      @(negedge clk);
    end
    if (op inside {TCM_INVAL_CTX, TCM_INVAL_SITE}) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if ((op == TCM_INVAL_CTX) ? (c == ctx) : (ctx_site(ctx_id_t'(c)) == site_id_t'(site))) begin
          last_abort[c] = cycle;
        end
      end
    end
    maint_valid <= @(posedge clk) 1'b0;
  endtask

  task automatic send_swap(input int ctx, input line_addr_t old_base, input line_addr_t new_base);
    @(negedge clk);
    ctx_cfg[ctx].tmpl_base <= @(posedge clk) new_base;
    ctx_cfg[ctx].gen       <= @(posedge clk) ctx_cfg[ctx].gen + 1'b1;
    swap_valid             <= @(posedge clk) 1'b1;
    swap_ctx               <= @(posedge clk) ctx_id_t'(ctx);
    swap_old_base          <= @(posedge clk) old_base;
    @(negedge clk);
    swap_valid <= @(posedge clk) 1'b0;
  endtask

  function automatic void release_line(input line_addr_t line);
    u64_t key;
    key = u64_t'(line);
    hold_line.delete(key);
  endfunction

  task automatic read_line(input int ctx, input int stream, input line_addr_t line, input bit half,
                           input bit must_err);
    issue_q.push_back(make_read(ctx_id_t'(ctx), stream, line, half, must_err));
  endtask

  task automatic wait_responses(input int stream, input int unsigned count, input string what);
    int unsigned waited;
    waited = 0;
    while (responses[stream] < count) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        check(1'b0, {"timed out waiting for ", what});
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Trace sections
  // ---------------------------------------------------------------------------
  logic [127:0] trace_mem[TRACE_MAX];
  logic [ 31:0] event_mem[EVENT_MAX];
  logic [ 31:0] bound_mem[BOUND_MAX];
  logic [ 63:0] line_mem [ LINE_MAX];

  task automatic compare_section(input int section);
    int unsigned compared;
    int unsigned extra_sets;
    compared = 0;
    for (int i = 0; i < EVENT_MAX; i++) begin
      logic [15:0] got;
      int          set;
      if (event_mem[i] == 32'hFFFF_FFFF) begin
        break;
      end
      if (int'(event_mem[i][31:24]) != section) begin
        continue;
      end
      set = int'(event_mem[i][23:16]);
      check(events[set].size() != 0, $sformatf(
            "section %0d set %0d: missing event %h", section, set, event_mem[i][15:0]));
      got = events[set].pop_front();
      check(got == event_mem[i][15:0], $sformatf(
            "section %0d set %0d event %0d: got %h want %h",
            section,
            set,
            compared,
            got,
            event_mem[i][15:0]
            ));
      compared++;
    end
    for (int s = 0; s < TC_SETS; s++) begin
      check(events[s].size() == 0, $sformatf(
            "section %0d set %0d: %0d extra events", section, s, events[s].size()));
    end
    check(compared != 0, $sformatf("section %0d has no expected events", section));

    extra_sets = 0;
    for (int i = 0; i < BOUND_MAX; i++) begin
      int set;
      int base;
      int limit;
      if (bound_mem[i] == 32'hFFFF_FFFF) begin
        break;
      end
      if (int'(bound_mem[i][31:24]) != section) begin
        continue;
      end
      set   = int'(bound_mem[i][23:16]);
      base  = int'(bound_mem[i][15:8]);
      limit = int'(bound_mem[i][7:0]);
      check(int'(resume_miss[set]) <= base + limit, $sformatf(
            "section %0d set %0d: %0d misses after resumption, bound %0d + %0d",
            section,
            set,
            resume_miss[set],
            base,
            limit
            ));
      if (int'(resume_miss[set]) > base) begin
        extra_sets++;
      end
      $display("tb_tc: section %0d set %3d extra misses %0d, preempting lines %0d", section, set,
               int'(resume_miss[set]) - base, limit);
    end
    // Misses by line after a preemption, and their sum per set against the
    // preempting context's distinct lines there
    begin
      int own_extra[int];
      for (int i = 0; i < LINE_MAX; i++) begin
        int set;
        int kind;
        int alone;
        int model;
        int line;
        int seen;
        if (line_mem[i] == '1) begin
          break;
        end
        if (int'(line_mem[i][63:56]) != section) begin
          continue;
        end
        set   = int'(line_mem[i][55:48]);
        kind  = int'(line_mem[i][47:40]);
        alone = int'(line_mem[i][39:32]);
        model = int'(line_mem[i][31:24]);
        line  = int'(line_mem[i][23:0]);
        if (kind == LINE_LIMIT) begin
          check(own_extra.exists(set), $sformatf(
                "section %0d set %0d: no owned line checked", section, set));
          check(own_extra[set] <= alone, $sformatf(
                "section %0d set %0d: %0d extra misses, bound %0d",
                section,
                set,
                own_extra[set],
                alone
                ));
          $display("tb_tc: section %0d set %3d line-checked extra misses %0d, preempting lines %0d",
                   section, set, own_extra[set], alone);
          continue;
        end
        seen = line_miss.exists(line) ? int'(line_miss[line]) : 0;
        check(seen == model, $sformatf(
              "section %0d line %h: %0d misses after resumption, model %0d",
              section,
              line,
              seen,
              model
              ));
        if (!own_extra.exists(set)) begin
          own_extra[set] = 0;
        end
        own_extra[set] += seen - alone;
      end
    end
    $display("tb_tc: section %0d matched %0d events", section, compared);
  endtask

  task automatic run_traces();
    int section;
    $readmemh("tc_trace.hex", trace_mem);
    $readmemh("tc_events.hex", event_mem);
    $readmemh("tc_bound.hex", bound_mem);
    $readmemh("tc_lines.hex", line_mem);
    section = 0;
    for (int i = 0; i < TRACE_MAX; i++) begin
      logic    [127:0] word;
      logic    [  7:0] cmd;
      ctx_id_t         ctx;
      word = trace_mem[i];
      cmd  = word[127:120];
      ctx  = ctx_id_t'(word[119:112]);
      if (cmd == CMD_END) begin
        break;
      end
      case (cmd)
        CMD_SECTION: begin
          section = int'(word[95:64]);
          reset_dut(1'b0);
          latency_min = 2;
          latency_max = 40;
          issue_pct   = 60;
        end
        CMD_READ: begin
          read_t r;
          r       = make_read(ctx, int'(word[111:104]), line_addr_t'(word[63:1]), word[0], 1'b0);
          r.trace = 1'b1;
          issue_q.push_back(r);
        end
        CMD_TOUCH: begin
          wait_quiet("reads before a touch");
          send_maint(TCM_TOUCH, int'(ctx), int'(ctx_site(ctx)), line_addr_t'(word[63:0]));
          wait_cycles(4);
          wait_quiet("touch sequence");
        end
        CMD_DRAIN: begin
          wait_quiet("trace drain");
        end
        CMD_PREEMPT: begin
          wait_quiet("trace drain before the preemption");
          preempt_on  = 1'b1;
          preempt_ctx = ctx;
        end
        CMD_RESUME: begin
          wait_quiet("trace drain before resumption");
          preempt_on = 1'b0;
          resume_on  = 1'b1;
          resume_ctx = ctx;
        end
        CMD_CHECK: begin
          wait_quiet("end of section");
          compare_section(section);
        end
        default: check(1'b0, $sformatf("bad trace command %h", cmd));
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  // Lines are chosen so that each case uses its own sets.
  function automatic line_addr_t spread_line(input int tag, input int set);
    return line_addr_t'((tag << TC_SET_W) | set);
  endfunction

  task automatic case_mshrs_busy();
    line_addr_t  warm;
    int unsigned answered;
    $display("tb_tc: all miss registers busy, hit passing a miss");
    reset_dut(1'b0);
    issue_pct = 100;
    warm      = spread_line(12'h700, 40);
    read_line(9, 1, warm, 1'b0, 1'b0);
    wait_quiet("warm line");

    hold_all = 1'b1;
    for (int k = 0; k < 6; k++) begin
      read_line(8 + (k % 4), 0, spread_line(12'h710 + k, 41 + k), k[0], 1'b0);
    end
    wait_cycles(40);
    check(busy_mshrs() == TC_MSHRS, "four misses do not fill every miss register");
    check(dut.u_mshr.o_free_count == 0, "free count with every register busy");
    check(fills_of(spread_line(12'h714, 45)) == 0, "fifth miss issued without a register");
    answered = responses[0];
    read_line(9, 1, warm, 1'b1, 1'b0);
    wait_responses(1, 2, "hit on stream 1 behind misses on stream 0");
    check(responses[0] == answered, "stream 0 answered while its fills are held");
    hold_all = 1'b0;
    wait_quiet("held fills");
    for (int k = 0; k < 6; k++) begin
      check(fills_of(spread_line(12'h710 + k, 41 + k)) == 1, "each miss fetched once");
    end
  endtask

  // Three reads of one context merge into one register. The same line read
  // by a sibling context and by a context of another site takes a register
  // and a fill each, and every copy lands in its own context's set.
  task automatic case_merge();
    line_addr_t line;
    int         m;
    $display("tb_tc: merge within a context only");
    reset_dut(1'b0);
    issue_pct               = 100;
    line                    = spread_line(12'h720, 50);
    hold_line[u64_t'(line)] = 1'b1;
    read_line(3, 0, line, 1'b0, 1'b0);
    read_line(3, 1, line, 1'b1, 1'b0);
    read_line(3, 2, line, 1'b1, 1'b0);
    read_line(1, 1, line, 1'b0, 1'b0);
    read_line(6, 2, line, 1'b0, 1'b0);
    wait_cycles(30);
    m = mshr_of(3, line);
    check(m >= 0 && mshr_of(1, line) >= 0 && mshr_of(6, line) >= 0,
          "a context has no miss register of its own");
    check(busy_mshrs() == 3, "misses of three contexts not in three registers");
    check(fills_of(line) == 3, "fills of one line not one per context");
    release_line(line);
    wait_quiet("fills of three contexts");
    check(fills_of(line) == 3, "line fetched again after its fills");
    check(holds(3, line) && holds(1, line) && holds(6, line), "a context has no copy of the line");
    clear_events();
    read_line(3, 0, line, 1'b0, 1'b0);
    read_line(1, 1, line, 1'b1, 1'b0);
    read_line(6, 2, line, 1'b1, 1'b0);
    wait_quiet("hits of the three copies");
    for (int k = 0; k < 3; k++) begin
      int ctx;
      int set;
      ctx = (k == 0) ? 3 : ((k == 1) ? 1 : 6);
      set = int'(cache_set(ctx_id_t'(ctx), line));
      check(events[set].size() == 1 && events[set][0] == {EV_HIT, 4'h0, 8'(ctx)}, $sformatf(
            "context %0d does not hit its copy in set %0d", ctx, set));
    end
  endtask

  // Two contexts of one site and one of another site read every line of one
  // template: each misses once per line, then hits its own copy.
  task automatic case_two_contexts();
    line_addr_t base;
    int         ctx_list[3];
    $display("tb_tc: contexts of one and of two sites on one template");
    reset_dut(1'b0);
    issue_pct = 100;
    base      = line_addr_t'(34'h2_4000);
    ctx_list  = '{4, 5, 8};
    foreach (ctx_list[i]) begin
      for (int k = 0; k < TMPL_LINES; k++) begin
        read_line(ctx_list[i], i, base + k, k[0], 1'b0);
      end
    end
    wait_quiet("three copies of the template");
    clear_events();
    foreach (ctx_list[i]) begin
      for (int k = 0; k < TMPL_LINES; k++) begin
        read_line(ctx_list[i], (i + 1) % TC_STREAMS, base + k, !k[0], 1'b0);
      end
    end
    wait_quiet("reads of the three copies");
    for (int k = 0; k < TMPL_LINES; k++) begin
      check(fills_of(base + k) == 3, $sformatf("line %0d not filled once per context", k));
      foreach (ctx_list[i]) begin
        check(holds(ctx_list[i], base + k), $sformatf(
              "context %0d lost line %0d of its copy", ctx_list[i], k));
      end
    end
    for (int s = 0; s < TC_SETS; s++) begin
      int want;
      want = 0;
      foreach (ctx_list[i]) begin
        for (int k = 0; k < TMPL_LINES; k++) begin
          want += int'(cache_set(ctx_id_t'(ctx_list[i]), base + k) == tc_set_t'(s));
        end
      end
      check(events[s].size() == want, $sformatf(
            "set %0d: %0d accesses, %0d expected", s, events[s].size(), want));
      foreach (events[s][e]) begin
        check(events[s][e][15:12] == EV_HIT, $sformatf("set %0d: second read missed", s));
      end
    end
  endtask

  task automatic case_abort_in_fill();
    line_addr_t line;
    $display("tb_tc: contexts invalidated during a fill");

    // OKAY fills, one context aborted: only the other copy installed
    reset_dut(1'b0);
    issue_pct               = 100;
    line                    = spread_line(12'h740, 60);
    hold_line[u64_t'(line)] = 1'b1;
    read_line(1, 0, line, 1'b0, 1'b0);
    read_line(3, 1, line, 1'b1, 1'b0);
    read_line(2, 2, line, 1'b1, 1'b1);
    wait_cycles(30);
    send_maint(TCM_INVAL_CTX, 2, 0, '0);
    wait_responses(2, 1, "error answer of the aborted context");
    check(responses[0] == 0 && responses[1] == 0, "held fill answered early");
    release_line(line);
    wait_quiet("fill after abort");
    check(holds(1, line) && holds(3, line), "fill of a live context not installed");
    check(!holds(2, line), "fill of the aborted context installed");

    // OKAY fills, whole site aborted: discarded
    line = spread_line(12'h741, 61);
    hold_line[u64_t'(line)] = 1'b1;
    read_line(0, 0, line, 1'b0, 1'b1);
    read_line(1, 1, line, 1'b1, 1'b1);
    wait_cycles(30);
    check(!site_clean[0], "site clean with a fill outstanding");
    send_maint(TCM_INVAL_SITE, 0, 0, '0);
    wait_cycles(3);
    check(site_clean[0], "site not clean after its invalidate");
    release_line(line);
    wait_quiet("fill after site abort");
    check(!holds(0, line) && !holds(1, line), "fill of an aborted site installed");
    check(fills_of(line) == 2, "fills of an aborted site issued again");
    check(site_clean[0], "site not clean after its fill was discarded");

    // SLVERR, one context aborted: only the other is poisoned
    line = spread_line(12'h742, 62);
    hold_line[u64_t'(line)] = 1'b1;
    error_line[u64_t'(line)] = RESP_SLVERR;
    poison_allowed = ctx_mask_t'(1) << 1;
    poison_count = 0;
    read_line(0, 0, line, 1'b0, 1'b1);
    read_line(1, 1, line, 1'b1, 1'b1);
    wait_cycles(30);
    send_maint(TCM_INVAL_CTX, 0, 0, '0);
    wait_cycles(5);
    release_line(line);
    wait_quiet("errored fill");
    check(poison_count == 1 && poison_last == (ctx_mask_t'(1) << 1),
          "SLVERR poison not limited to the live context");
    check(!holds(0, line) && !holds(1, line), "errored fill installed");

    // DECERR, both contexts live: one poison per context
    line = spread_line(12'h743, 63);
    error_line[u64_t'(line)] = RESP_DECERR;
    poison_allowed = (ctx_mask_t'(1) << 2) | (ctx_mask_t'(1) << 3);
    poison_count = 0;
    hold_line[u64_t'(line)] = 1'b1;
    read_line(2, 0, line, 1'b0, 1'b1);
    read_line(3, 2, line, 1'b0, 1'b1);
    wait_cycles(30);
    release_line(line);
    wait_quiet("DECERR fill");
    check(poison_count == 2, "DECERR poison not sent once per context");
  endtask

  task automatic case_flash_in_flight();
    line_addr_t keep;
    $display("tb_tc: site invalidate with fills in flight");
    reset_dut(1'b0);
    issue_pct = 100;
    keep      = spread_line(12'h750, 70);
    hold_all  = 1'b1;
    read_line(0, 2, keep, 1'b0, 1'b0);
    read_line(4, 0, spread_line(12'h751, 71), 1'b0, 1'b1);
    read_line(5, 1, spread_line(12'h752, 72), 1'b1, 1'b1);
    read_line(6, 2, spread_line(12'h753, 73), 1'b0, 1'b1);
    wait_cycles(40);
    check(!site_clean[1], "site 1 clean with fills in flight");
    send_maint(TCM_INVAL_SITE, 4, 1, '0);
    wait_cycles(3);
    check(site_clean[1], "site 1 not clean after its invalidate");
    wait_responses(0, 1, "error answer on stream 0");
    wait_responses(1, 1, "error answer on stream 1");
    check(responses[2] == 0, "stream 2 answered ahead of its held fill");
    hold_all = 1'b0;
    wait_quiet("fills after the site invalidate");
    check(site_clean[1], "site 1 holds lines after its fills returned");
    check(holds(0, keep), "other site lost its fill");
    for (int k = 1; k < 4; k++) begin
      check(!holds(3 + k, spread_line(12'h750 + k, 70 + k)), "aborted fill installed");
    end
  endtask

  task automatic case_swap_during_fill();
    line_addr_t old_base;
    line_addr_t new_base;
    line_addr_t resident;
    line_addr_t pending;
    int         m;
    $display("tb_tc: template swap with a fill of the old template in flight");
    reset_dut(1'b0);
    issue_pct = 100;
    old_base  = line_addr_t'(34'h8000);
    new_base  = line_addr_t'(34'h9000);
    resident  = old_base + 5;
    pending   = old_base + 3;
    ctx_cfg[2].tmpl_base <= @(posedge clk) old_base;
    slot_valid[0] <= @(posedge clk) 1'b1;
    slot_base[0] <= @(posedge clk) old_base;
    read_line(2, 0, resident, 1'b0, 1'b0);
    wait_quiet("resident line");
    check(holds(2, resident), "resident line missing");

    hold_line[u64_t'(pending)] = 1'b1;
    read_line(2, 0, pending, 1'b1, 1'b0);
    wait_cycles(30);
    send_swap(2, old_base, new_base);
    wait_cycles(200);
    check(swap_pending[2], "purge ran while a slot still used the old base");
    slot_valid[0] <= @(posedge clk) 1'b0;
    wait_until_pending_clear(2, "purge of the old template");
    m = mshr_of(2, pending);
    check(m >= 0 && dut.u_mshr.drop_r[m], "fill of the old template not marked to drop");
    check(!holds(2, resident), "old template line survived the purge");

    rewrite_lines(u64_t'(old_base), TMPL_LINES);
    release_line(pending);
    wait_quiet("dropped fill and its reissue");
    check(fills_of(pending) == 2, "waiting read not issued again after the drop");
    clear_events();
    read_line(2, 1, pending, 1'b1, 1'b0);
    wait_quiet("read of the reissued line");
    check(events[cache_set(2, pending)].size() == 1 && events[cache_set(2, pending
          )][0][15:12] == EV_HIT, "reissued line not resident");

    // Aborted requester: the dropped fill is not issued again
    old_base = line_addr_t'(34'hA000);
    pending  = old_base + 9;
    ctx_cfg[6].tmpl_base <= @(posedge clk) old_base;
    hold_line[u64_t'(pending)] = 1'b1;
    read_line(6, 1, pending, 1'b0, 1'b1);
    wait_cycles(30);
    send_maint(TCM_INVAL_CTX, 6, 1, '0);
    send_swap(6, old_base, new_base + 64);
    wait_until_pending_clear(6, "purge with an aborted requester");
    release_line(pending);
    wait_quiet("dropped fill without requester");
    check(fills_of(pending) == 1, "dropped fill issued again with no requester left");
    check(!holds(6, pending), "dropped fill installed");
  endtask

  // A purge request names one context: its sibling and a context of another
  // site keep their copies of the same lines.
  task automatic case_purge_request();
    line_addr_t base;
    $display("tb_tc: purge request of one context's template");
    reset_dut(1'b0);
    issue_pct = 100;
    base      = line_addr_t'(34'hF000);
    for (int k = 0; k < 3; k++) begin
      read_line(1, k, base + 2 * k, 1'b0, 1'b0);
      read_line(2, k, base + 2 * k, 1'b0, 1'b0);
      read_line(5, k, base + 2 * k, 1'b1, 1'b0);
    end
    read_line(1, 0, base + TMPL_LINES, 1'b0, 1'b0);
    wait_quiet("lines of three contexts");
    send_maint(TCM_PURGE, 1, 0, base);
    wait_cycles(4);
    wait_quiet("purge request");
    for (int k = 0; k < 3; k++) begin
      check(!holds(1, base + 2 * k), "purged line of context 1 still valid");
      check(holds(2, base + 2 * k), "purge of context 1 removed its sibling's copy");
      check(holds(5, base + 2 * k), "purge of context 1 removed a copy of site 1");
    end
    check(holds(1, base + TMPL_LINES), "purge removed a line past the template");
  endtask

  // The templates just below and just above a purged one stay resident, so
  // none of their lines is fetched a second time.
  task automatic case_purge_neighbours();
    line_addr_t base;
    line_addr_t below;
    line_addr_t above;
    $display("tb_tc: purge between two resident templates of the same site");
    reset_dut(1'b0);
    issue_pct = 100;
    base      = line_addr_t'(34'h11000);
    below     = base - TMPL_LINES;
    above     = base + TMPL_LINES;
    for (int k = 0; k < TMPL_LINES; k++) begin
      read_line(2, 0, below + k, 1'b0, 1'b0);
      read_line(2, 0, base + k, 1'b0, 1'b0);
      read_line(2, 0, above + k, 1'b1, 1'b0);
    end
    wait_quiet("three templates");
    send_maint(TCM_PURGE, 2, 0, base);
    wait_cycles(4);
    wait_quiet("purge between templates");

    for (int k = 0; k < TMPL_LINES; k++) begin
      read_line(2, 1, below + k, 1'b1, 1'b0);
      read_line(2, 1, above + k, 1'b0, 1'b0);
    end
    read_line(2, 1, base, 1'b0, 1'b0);
    read_line(2, 1, base + TMPL_LINES - 1, 1'b0, 1'b0);
    wait_quiet("reads after the purge");
    for (int k = 0; k < TMPL_LINES; k++) begin
      check(fills_of(below + k) == 1, $sformatf("purge removed line %0d of the template below", k));
      check(fills_of(above + k) == 1, $sformatf("purge removed line %0d of the template above", k));
    end
    check(fills_of(base) == 2 && fills_of(base + TMPL_LINES - 1) == 2,
          "first or last line of the purged template survived");
  endtask

  // Touches of three sites walk at once, and the maintenance channel never
  // waits for them. A swap cancels the touch of context 3, and its touch of
  // the new base, sent after the purge starts, fills the new template.
  task automatic case_touch_then_swap();
    line_addr_t old_base;
    line_addr_t new_base;
    line_addr_t other_base;
    line_addr_t third_base;
    done_t      done;
    int         touched;
    $display("tb_tc: touches of three sites, one cancelled by a swap");
    reset_dut(1'b0);
    issue_pct   = 100;
    latency_min = 60;
    latency_max = 120;
    old_base    = line_addr_t'(34'hC000);
    new_base    = line_addr_t'(34'hD040);
    other_base  = line_addr_t'(34'hE000);
    third_base  = line_addr_t'(34'h12040);
    ctx_cfg[3].tmpl_base <= @(posedge clk) old_base;
    maint_stall_max = 0;
    send_maint(TCM_TOUCH, 3, 0, old_base);
    send_maint(TCM_TOUCH, 7, 1, other_base);
    send_maint(TCM_TOUCH, 11, 2, third_base);
    wait_cycles(30);
    check(maint_stall_max <= 2, "maintenance channel held by running touches");
    check((dut.u_maint.walk_state_r[0] == 2'd2) && (dut.u_maint.walk_state_r[1] == 2'd2) &&
          (dut.u_maint.walk_state_r[2] == 2'd2), "touches of three sites not walking at once");
    touched = 0;
    for (int k = 0; k < TMPL_LINES; k++) begin
      touched += int'(fills_of(old_base + k));
    end
    check(touched != 0, "touch issued no fill before the swap");
    send_swap(3, old_base, new_base);
    wait_done(3, 8, done);
    check(!done.full, "touch cut by a swap reported full");
    send_maint(TCM_TOUCH, 3, 0, new_base);
    wait_until_pending_clear(3, "purge after a cancelled touch");
    wait_quiet("touches");
    for (int k = 0; k < 3; k++) begin
      wait_done((k == 0) ? 3 : ((k == 1) ? 7 : 11), 10, done);
      check(done.full, "touch not full");
    end
    for (int k = 0; k < TMPL_LINES; k++) begin
      check(!holds(3, old_base + k), "line of the cancelled touch left after the purge");
      check(holds(3, new_base + k), "touch of the new base missed a line");
      check(holds(7, other_base + k), "touch of site 1 missed a line");
      check(holds(11, third_base + k), "touch of site 2 missed a line");
    end
    latency_min = 2;
    latency_max = 40;
  endtask

  task automatic case_reset_in_traffic();
    line_addr_t line;
    $display("tb_tc: reset in mid-traffic and a read in the first cycle after it");
    reset_dut(1'b0);
    issue_pct = 80;
    for (int k = 0; k < 300; k++) begin
      read_line($urandom_range(NUM_CTX - 1), $urandom_range(TC_STREAMS - 1), spread_line(
                12'h800 + $urandom_range(11), 90 + $urandom_range(5)), 1'($urandom_range(1)), 1'b0);
    end
    wait_cycles(150 + $urandom_range(200));
    check(busy_mshrs() != 0 || expect_q[0].size() + expect_q[1].size() + expect_q[2].size() != 0,
          "no traffic in flight at the reset");
    line    = spread_line(12'h8A0, 97);
    preload = make_read(9, 1, line, 1'b1, 1'b0);
    reset_dut(1'b1);
    check(rd_valid, "read not presented in the first cycle after reset");
    wait_cycles(2);
    check(expect_q[1].size() == 1 || responses[1] == 1, "read of the first cycle not taken");
    wait_quiet("read after reset");
    check(responses[1] == 1, "read of the first cycle not answered");
  endtask

  task automatic case_stress(input int unsigned count);
    line_addr_t bad[4];
    $display("tb_tc: random traffic with aborts, swaps, touches and bad fills");
    reset_dut(1'b0);
    issue_pct   = 90;
    latency_min = 1;
    latency_max = 80;
    arready_pct = 60;
    for (int k = 0; k < 4; k++) begin
      bad[k] = spread_line(12'h900 + k, 100 + k);
      error_line[u64_t'(bad[k])] = k[0] ? RESP_DECERR : RESP_SLVERR;
    end
    poison_count = 0;
    for (int unsigned n = 0; n < count; n++) begin
      int         ctx;
      int         pick;
      line_addr_t line;
      bit         is_bad;
      ctx = $urandom_range(NUM_CTX - 1);
      pick = $urandom_range(99);
      is_bad = (pick < 2);
      if (is_bad) begin
        line = bad[pick];
        poison_allowed[ctx] = 1'b1;
      end else begin
        line = spread_line(12'hA00 + $urandom_range(11), 100 + $urandom_range(23));
      end
      read_line(ctx, $urandom_range(TC_STREAMS - 1), line, 1'($urandom_range(1)), is_bad);
      if ((n % 64) == 63) begin
        while (issue_q.size() > 48) begin
          @(negedge clk);
        end
        case ($urandom_range(
            5
        ))
          0: send_maint(TCM_INVAL_CTX, $urandom_range(NUM_CTX - 1), 0, '0);
          1: begin
            int victim;
            victim = $urandom_range(NUM_CTX - 1);
            if (!swap_pending[victim]) begin
              send_swap(victim, spread_line(12'hA00 + $urandom_range(11), 100), spread_line(
                        12'hB00, 0));
            end
          end
          2: begin
            int toucher;
            toucher = $urandom_range(NUM_CTX - 1);
            send_maint(TCM_TOUCH, toucher, int'(ctx_site(ctx_id_t'(toucher))), spread_line(
                       12'hA00 + $urandom_range(11), 100));
          end
          default: ;
        endcase
      end
    end
    wait_quiet("random traffic");
    check(protocol_errors == 0, "AXI protocol error seen by the memory");
    $display("tb_tc: random traffic: %0d error answers, %0d poison strobes", err_responses,
             poison_count);
    check(poison_count != 0, "no bad fill reached the cache");
    arready_pct = 70;
  endtask

  `include "tb_tc_tags.svh"
  `include "tb_tc_slots.svh"
  `include "tb_tc_races.svh"
  `include "tb_tc_mutant_checks.svh"
  `include "tb_tc_touch.svh"

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(32'd20240611));
    cycle         = 0;
    passed        = 0;
    failed        = 0;
    rst_n         = 1'b0;
    rd_valid      = 1'b0;
    maint_valid   = 1'b0;
    maint         = '0;
    swap_valid    = 1'b0;
    swap_ctx      = '0;
    swap_old_base = '0;
    slot_valid    = '0;
    run_valid     = 1'b0;
    run_slot      = '0;
    cancel        = '0;
    epoch         = '0;
    preload_valid = 1'b0;
    preload       = make_read(0, 0, '0, 1'b0, 1'b0);
    issue_pct     = 60;
    err_responses = 0;
    stale_answers = 0;
    touches_sent  = 0;
    touches_done  = 0;
    touch_last_site = -1;
    watch_on      = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      slot_base[k] = '0;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_cfg[c] = '0;
    end

    run_traces();
    case_mshrs_busy();
    case_merge();
    case_two_contexts();
    case_abort_in_fill();
    case_flash_in_flight();
    case_swap_during_fill();
    case_purge_request();
    case_purge_neighbours();
    case_touch_then_swap();
    case_swap_sibling();
    case_site_flush();
    case_touch_own();
    case_reset_in_traffic();
    case_prefetch_share();
    case_fetch_together();
    case_run_first();
    case_cancel_stages();
    case_cancel_at_fill();
    case_cancel_fill_on_bus();
    case_inval_sweep();
    case_touch_waits_swap();
    case_touch_stop_flash();
    run_touch_cases();
    case_cancel_stress(3000);
    case_stress(6000);
    run_mutant_checks();

    check(hits_seen != 0 && misses_seen != 0, "no hit or no miss observed");
    check(dut.u_preempt.extra_checks != 0, "preemption bound never checked on an extra miss");
    check(dut.u_props.gone_checks != 0, "invalidated contexts never checked against held lines");
    $display("tb_tc: preemption bound checked %0d times, %0d with extra misses",
             dut.u_preempt.checks, dut.u_preempt.extra_checks);
    $display("tb_tc: preemption invariants checked %0d, %0d and %0d times before, during and after",
             dut.u_preempt.before_checks, dut.u_preempt.preempt_checks, dut.u_preempt.after_checks);
    $display("tb_tc: LRU equivalence checked on %0d lookups and %0d full-set victims",
             dut.u_props.lru_checks, dut.u_props.victim_checks);
    check(dut.u_props.lru_checks != 0 && dut.u_props.victim_checks != 0,
          "LRU equivalence never checked on a held or full stack");
    check(dut.u_preempt.before_checks != 0 && dut.u_preempt.preempt_checks != 0 &&
          dut.u_preempt.after_checks != 0, "preemption invariants never checked in some phase");
    $display("tb_tc: %0d hits and %0d misses observed", hits_seen, misses_seen);
    $display("tb_tc: %0d touches taken, %0d ended", touches_sent, touches_done);
    check(touches_sent == touches_done, "a touch taken did not end exactly once");
    $display("tb_tc: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
