// =============================================================================
// xcor_bench.sv : correlator and reference presenter testbench body
// =============================================================================

module xcor_bench
  import saw_pkg::*;
#(
    parameter string NAME = "tb_xcor"
);

  localparam int G = WIN_ROWS;
  localparam int P = NUM_PHASES;
  localparam int NP = 64;
  localparam int NT = 4;
  localparam int NUM_SLOTS = 3;
  localparam int SWAP_FIRST = 60;
  localparam int TMPL_BEATS = P * G;
  localparam int EXP_PER_PULSE = NUM_LAGS * P;
  localparam int CTX_STRIDE = NUM_CTX / NT;
  localparam int LC_DELAY = 8;
  localparam int IDLE_START_MAX = 12;
  localparam int RANDOM_STEPS = 200;
  localparam int WORK_EXH = PULSE_WORK_EXH;
  localparam int WORK_CF = PULSE_WORK_CF;
  localparam int PHASE_WORK = LAG_GROUPS * G;
  localparam longint WATCHDOG = 64'd2_000_000;
  localparam line_addr_t TBASE = line_addr_t'('h40000);
  localparam gen_t GEN_SWAP = 8'h40;

  // ---------------------------------------------------------------------------
  // Clock, reset and stimulus files
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("%s: watchdog expired at cycle %0d", NAME, cycle);
      $fatal(1, "%s: watchdog", NAME);
    end
  end

  logic [255:0] seg_mem  [             NP*(G+1)];
  logic [255:0] tmem     [      2*NT*TMPL_BEATS];
  logic [ 63:0] exp_mem  [(NP+NT)*EXP_PER_PULSE];
  logic [ 47:0] pulse_mem[                   NP];

  initial begin
    $readmemh("seg.hex", seg_mem);
    $readmemh("tmem.hex", tmem);
    $readmemh("exp.hex", exp_mem);
    $readmemh("pulse.hex", pulse_mem);
  end

  int passes = 0;
  int fails = 0;

  function automatic void pass_check();
    passes++;
  endfunction

  function automatic void fail(string msg);
    fails++;
    $display("%s: FAIL cycle %0d: %s", NAME, cycle, msg);
    if (fails >= 10) begin
      $display("%s: %0d passed, %0d failed", NAME, passes, fails);
      $fatal(1, "%s: too many failures", NAME);
    end
  endfunction

  function automatic void check(bit cond, string msg);
    if (cond) begin
      pass_check();
    end else begin
      fail(msg);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pulse table helpers
  // ---------------------------------------------------------------------------
  function automatic int tmpl_of(int id);
    return int'(pulse_mem[id][7:0]);
  endfunction

  function automatic logic [CTX_W-1:0] ctx_of_tmpl(int t);
    return CTX_W'(t * CTX_STRIDE + (t % CTX_STRIDE));
  endfunction

  function automatic int tmpl_of_ctx(logic [CTX_W-1:0] ctx);
    for (int t = 0; t < NT; t++) begin
      if (ctx_of_tmpl(t) == ctx) begin
        return t;
      end
    end
    return -1;
  endfunction

  function automatic mode_e mode_of(int id);
    return pulse_mem[id][8] ? MODE_COARSE_FINE : MODE_EXHAUSTIVE;
  endfunction

  function automatic lag_t lf_of(int id, bit copy);
    return copy ? lag_t'(pulse_mem[id][46:40]) : lag_t'(pulse_mem[id][30:24]);
  endfunction

  function automatic lag_t lc_of(int id, bit copy);
    return copy ? lag_t'(pulse_mem[id][38:32]) : lag_t'(pulse_mem[id][22:16]);
  endfunction

  function automatic line_addr_t base_of(int t, bit copy);
    return TBASE + line_addr_t'((int'(copy) * NT + t) * TMPL_BEATS / 2);
  endfunction

  function automatic gen_t gen_of(int t, bit copy);
    return gen_t'(8'h20 + t) + (copy ? GEN_SWAP : 8'h00);
  endfunction

  // Template copy that each template's context is warm on
  bit tmpl_copy[NT];

  function automatic pulse_t make_pulse(int id, bit rt);
    pulse_t p;
    p.ticket   = ticket_t'(id);
    p.ctx      = ctx_of_tmpl(tmpl_of(id));
    p.site     = ctx_site(p.ctx);
    p.seg      = seg_id_t'(id);
    p.mode     = mode_of(id);
    p.rt       = rt;
    p.span     = SPAN_W'(id);
    p.main_min = rho_t'(16'h1000 + id);
    p.side_max = rho_t'(16'h7000 - id);
    p.tmpl_base = base_of(tmpl_of(id), tmpl_copy[tmpl_of(id)]);
    p.gen = gen_of(tmpl_of(id), tmpl_copy[tmpl_of(id)]);
    return p;
  endfunction

  function automatic beat_t to_beat(logic [255:0] row);
    beat_t beat;
    for (int i = 0; i < LANES; i++) begin
      beat[i].i = row[32*i+:12];
      beat[i].q = row[32*i+16+:12];
    end
    return beat;
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                        disp_valid;
  logic                        disp_ready;
  pulse_t                      disp;
  logic                        abandon_valid;
  logic        [    CTX_W-1:0] abandon_ctx;
  logic                        occ_valid;
  logic        [    CTX_W-1:0] occ_ctx;
  logic                        start_valid;
  logic        [    CTX_W-1:0] start_ctx;
  logic                        end_valid;
  logic        [    CTX_W-1:0] end_ctx;
  logic                        boundary;
  logic        [          2:0] slot_busy;
  logic                        withdraw_valid;
  logic        [    CTX_W-1:0] withdraw_ctx;
  logic                        withdrawn_valid;
  logic        [    CTX_W-1:0] withdrawn_ctx;
  mode_e                       withdrawn_mode;
  logic                        ld_valid;
  seg_rd_t                     ld;
  logic                        ld_data_valid;
  row_t                        ld_data;
  logic                        begin_valid;
  norm_begin_t                 begin_token;
  logic                        win_valid;
  norm_win_t                   win_token;
  logic                        ref_valid;
  norm_ref_t                   ref_token;
  logic                        group_valid;
  norm_group_t                 group_token;
  logic                        norm_abandon_valid;
  slot_t                       norm_abandon_slot;
  logic                        lc_valid;
  slot_t                       lc_slot;
  lag_t                        lc;

  logic        [    CTX_W-1:0] frac_slot_ctx      [NUM_SLOTS];
  logic        [NUM_SLOTS-1:0] frac_slot_release;
  logic                        frac_target_valid;
  logic                        frac_target_urgent;
  slot_t                       frac_target_slot;
  logic        [  PHASE_W-1:0] frac_target_phase;
  logic                        frac_switch_valid;
  slot_t                       frac_switch_slot;
  logic        [  PHASE_W-1:0] frac_switch_phase;
  logic                        frac_stop;
  logic                        frac_advance;
  logic                        frac_issue_valid;
  logic                        frac_issue_final;
  logic        [   WROW_W-1:0] frac_beat_index;
  logic                        frac_beat_full;
  beat_t                       frac_beat;
  logic                        frac_switch_ready;
  logic        [NUM_SLOTS-1:0] slot_base_valid;
  line_addr_t                  slot_base          [NUM_SLOTS];
  logic                        frac_err_valid;
  slot_t                       frac_err_slot;

  logic                        rd_valid;
  logic                        rd_ready;
  tc_req_t                     rd;
  logic                        rsp_valid;
  tc_rsp_t                     rsp;

  // Reads of every slot but the running one are prefetches
  logic                 frac_run_valid;
  slot_t                frac_run_slot;
  logic [NUM_SLOTS-1:0] frac_cancel;

  saw_xcor dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_disp_valid        (disp_valid),
      .o_disp_ready        (disp_ready),
      .i_disp              (disp),
      .i_abandon_valid     (abandon_valid),
      .i_abandon_ctx       (abandon_ctx),
      .i_withdraw_valid    (withdraw_valid),
      .i_withdraw_ctx      (withdraw_ctx),
      .o_occ_valid         (occ_valid),
      .o_occ_ctx           (occ_ctx),
      .o_start_valid       (start_valid),
      .o_start_ctx         (start_ctx),
      .o_end_valid         (end_valid),
      .o_end_ctx           (end_ctx),
      .o_boundary          (boundary),
      .o_slot_busy         (slot_busy),
      .o_withdrawn_valid   (withdrawn_valid),
      .o_withdrawn_ctx     (withdrawn_ctx),
      .o_withdrawn_mode    (withdrawn_mode),
      .o_ld_valid          (ld_valid),
      .o_ld                (ld),
      .i_ld_data_valid     (ld_data_valid),
      .i_ld_data           (ld_data),
      .o_begin_valid       (begin_valid),
      .o_begin             (begin_token),
      .o_win_valid         (win_valid),
      .o_win               (win_token),
      .o_ref_valid         (ref_valid),
      .o_ref               (ref_token),
      .o_group_valid       (group_valid),
      .o_group             (group_token),
      .o_norm_abandon_valid(norm_abandon_valid),
      .o_norm_abandon_slot (norm_abandon_slot),
      .i_lc_valid          (lc_valid),
      .i_lc_slot           (lc_slot),
      .i_lc                (lc),
      .o_frac_slot_ctx     (frac_slot_ctx),
      .o_frac_slot_release (frac_slot_release),
      .o_frac_target_valid (frac_target_valid),
      .o_frac_target_urgent(frac_target_urgent),
      .o_frac_target_slot  (frac_target_slot),
      .o_frac_target_phase (frac_target_phase),
      .o_frac_switch_valid (frac_switch_valid),
      .o_frac_switch_slot  (frac_switch_slot),
      .o_frac_switch_phase (frac_switch_phase),
      .o_frac_stop         (frac_stop),
      .o_frac_advance      (frac_advance),
      .o_frac_issue_valid  (frac_issue_valid),
      .o_frac_issue_final  (frac_issue_final),
      .o_frac_beat_index   (frac_beat_index),
      .i_frac_beat_full    (frac_beat_full),
      .i_frac_beat         (frac_beat),
      .i_frac_switch_ready (frac_switch_ready),
      .o_slot_base_valid   (slot_base_valid),
      .o_slot_base         (slot_base)
  );

  saw_frac u_frac (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_slot_ctx       (frac_slot_ctx),
      .i_slot_base      (slot_base),
      .i_slot_release   (frac_slot_release),
      .i_target_valid   (frac_target_valid),
      .i_target_urgent  (frac_target_urgent),
      .i_target_slot    (frac_target_slot),
      .i_target_phase   (frac_target_phase),
      .i_switch_valid   (frac_switch_valid),
      .i_switch_slot    (frac_switch_slot),
      .i_switch_phase   (frac_switch_phase),
      .i_stop           (frac_stop),
      .i_advance        (frac_advance),
      .i_issue_valid    (frac_issue_valid),
      .i_issue_final    (frac_issue_final),
      .i_beat_index     (frac_beat_index),
      .o_beat_full      (frac_beat_full),
      .o_beat           (frac_beat),
      .o_switch_ready   (frac_switch_ready),
      .o_err_valid      (frac_err_valid),
      .o_err_slot       (frac_err_slot),
      .o_run_valid      (frac_run_valid),
      .o_run_slot       (frac_run_slot),
      .o_cancel         (frac_cancel),
      .o_rd_valid       (rd_valid),
      .i_rd_ready       (rd_ready),
      .o_rd             (rd),
      .i_rsp_valid      (rsp_valid),
      .i_rsp            (rsp)
  );

  // ---------------------------------------------------------------------------
  // Window buffer model
  // ---------------------------------------------------------------------------
  logic         seg_valid_1;
  logic         seg_valid_2;
  logic [255:0] seg_data_1;
  logic [255:0] seg_data_2;

  always @(posedge clk) begin
    if (!rst_n) begin
      seg_valid_1 <= 1'b0;
      seg_valid_2 <= 1'b0;
    end else begin
      seg_valid_1 <= ld_valid;
      seg_valid_2 <= seg_valid_1;
      seg_data_2  <= seg_data_1;
      if (ld_valid) begin
        if (int'(ld.seg) >= NP || int'(ld.row) > G) begin
          fail($sformatf("loader read outside the window: seg %0d row %0d", ld.seg, ld.row));
        end else begin
          seg_data_1 <= seg_mem[int'(ld.seg)*(G+1)+int'(ld.row)];
        end
      end
    end
  end

  assign ld_data_valid = seg_valid_2;
  assign ld_data       = seg_data_2;

  // ---------------------------------------------------------------------------
  // Template cache model
  // ---------------------------------------------------------------------------
  typedef struct {
    longint       due;
    logic [255:0] data;
    logic         err;
    logic         epoch;
  } cache_rsp_t;

  cache_rsp_t             stream_q             [NUM_SLOTS][$];
  int                     ready_pct = 100;
  int                     lat_min = 4;
  int                     lat_max = 4;
  int                     miss_pct = 0;
  int                     miss_lat = 40;
  int                     err_countdown = 0;
  int                     err_slot = -1;
  logic       [CTX_W-1:0] err_ctx;
  int                     requests = 0;
  int                     stream1_requests = 0;
  logic       [CTX_W-1:0] last_stream1_ctx;
  bit                     stale_port           [NUM_SLOTS];

  // A cancel withdraws every read of its slot, queued, taken in the same
  // cycle or still offered at the port. Beats already picked still leave.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_SLOTS; k++) begin
        stream_q[k].delete();
        stale_port[k] = 1'b0;
      end
      rsp_valid <= 1'b0;
      rd_ready  <= 1'b0;
    end else begin
      if (rd_valid && rd_ready) begin
        cache_accept(rd);
        if (frac_cancel[rd.slot] || stale_port[rd.slot]) begin
          void'(stream_q[rd.slot].pop_back());
          stale_port[rd.slot] = 1'b0;
        end
      end
      for (int k = 0; k < NUM_SLOTS; k++) begin
        if (frac_cancel[k]) begin
          stream_q[k].delete();
          stale_port[k] = rd_valid && !rd_ready && rd.slot == slot_t'(k);
        end
      end
      rd_ready <= ($urandom_range(0, 99) < ready_pct);
      cache_respond();
    end
  end

  task automatic cache_accept(tc_req_t req);
    cache_rsp_t entry;
    longint     offset;
    int         t;
    int         tmpl;
    int         latency;

    requests++;
    if (!frac_run_valid || req.slot != frac_run_slot) begin
      stream1_requests++;
      last_stream1_ctx = req.ctx;
    end
    offset = longint'(req.addr) - 2 * longint'(TBASE);
    t = tmpl_of_ctx(req.ctx);
    tmpl = int'(offset / TMPL_BEATS);
    if (req.slot >= slot_t'(NUM_SLOTS) || t < 0 || offset < 0 || offset >= 2 * NT * TMPL_BEATS
        || (tmpl % NT) != t) begin
      fail($sformatf("bad template read: slot %0d ctx %0d addr %h", req.slot, req.ctx, req.addr));
      entry.data = '0;
    end else begin
      entry.data = tmem[offset];
    end
    latency = lat_min + $urandom_range(0, lat_max - lat_min);
    if ($urandom_range(0, 99) < miss_pct) begin
      latency += miss_lat + $urandom_range(0, miss_lat);
    end
    entry.due   = cycle + latency;
    entry.err   = 1'b0;
    entry.epoch = req.epoch;
    if (err_countdown > 0 && req.ctx == err_ctx) begin
      err_countdown--;
      if (err_countdown == 0) begin
        entry.err  = 1'b1;
        entry.data = {8{$urandom()}};
        err_slot   = int'(req.slot);
      end
    end
    stream_q[req.slot].push_back(entry);
  endtask

  task automatic cache_respond();
    int due[$];
    int pick;

    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (stream_q[k].size() > 0 && stream_q[k][0].due <= cycle) begin
        due.push_back(k);
      end
    end
    rsp_valid <= 1'b0;
    if (due.size() != 0) begin
      pick = due[$urandom_range(0, due.size() - 1)];
      rsp_valid  <= 1'b1;
      rsp.slot   <= slot_t'(pick);
      rsp.err    <= stream_q[pick][0].err;
      rsp.epoch  <= stream_q[pick][0].epoch;
      rsp.data   <= stream_q[pick][0].data;
      void'(stream_q[pick].pop_front());
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int                      slot_pulse            [NUM_SLOTS];
  bit                      slot_copy             [NUM_SLOTS];
  bit                      slot_poison           [NUM_SLOTS];
  bit                      slot_abort            [NUM_SLOTS];
  int                      slot_rows             [NUM_SLOTS];
  int                      slot_beat             [NUM_SLOTS];
  int                      slot_phase            [NUM_SLOTS];
  bit                      slot_cover            [NUM_SLOTS] [P*LAG_GROUPS+LAG_GROUPS+P];
  bit                      slot_coarse           [NUM_SLOTS];
  bit                      slot_ended            [NUM_SLOTS];
  int                      slot_resume           [NUM_SLOTS];
  int                      slot_work             [NUM_SLOTS];
  int                      slot_resume_work      [NUM_SLOTS];
  int                      slot_preempt_work     [NUM_SLOTS];
  int                      slot_preempts         [NUM_SLOTS];
  longint                  slot_resume_cycle     [NUM_SLOTS];
  longint                  slot_resume_gap       [NUM_SLOTS];

  int                      dispatches            [       NP];
  int                      completions           [       NP];
  int                      ended                 [       NP];
  int                      dropped               [       NP];
  gen_t                    gen_expect            [       NP];
  bit                      gen_checked           [       NP];
  longint                  first_issue           [       NP];
  longint                  last_issue            [       NP];
  longint                  last_coarse           [       NP];
  longint                  first_fine            [       NP];
  longint                  disp_cycle            [       NP];
  int                      pulse_issues          [       NP];
  int                      resume_count          [       NP];
  int                      preempt_work          [       NP];
  int                      resume_work           [       NP];
  longint                  resume_cycle          [       NP];
  longint                  resume_gap            [       NP];
  bit                      disp_idle             [       NP];
  longint                  prev_issue_cycle = -1;
  int                      prev_issue_pulse = -1;
  bit                      prev_issue_end = 1'b0;
  int                      prev_issue_phase;
  int                      prev_issue_lag;
  int                      prev_issue_slot;
  logic   [LAG_GROUPS-1:0] groups_preempted = '0;
  int                      starts = 0;
  int                      ends = 0;
  longint                  end_cycle = -1;
  logic   [     CTX_W-1:0] end_ctx_seen;
  int                      issue_count = 0;
  int                      max_switch = 0;
  int                      switch_time;
  longint                  ready_cycle = -1;
  bit                      ready_prev = 1'b0;
  int                      max_tcf = 0;
  int                      max_idle_start = 0;
  int                      preemptions = 0;
  int                      poisoned_ctx = -1;
  int                      ref_errors = 0;

  typedef struct {
    longint due;
    slot_t  slot;
    lag_t   value;
  } lc_item_t;
  lc_item_t lc_q[$];

  function automatic int exp_index(int id, bit copy, int lag, int phase);
    if (copy) begin
      return NP * EXP_PER_PULSE + ((id - SWAP_FIRST) * NUM_LAGS + lag - LAG_MIN) * P + phase;
    end
    return (id * NUM_LAGS + lag - LAG_MIN) * P + phase;
  endfunction

  function automatic void slot_clear(int s);
    slot_pulse[s]  = -1;
    slot_poison[s] = 1'b0;
    slot_abort[s]  = 1'b0;
    slot_rows[s]   = 0;
    slot_beat[s]   = 0;
    slot_phase[s]  = -1;
    slot_coarse[s] = 1'b0;
    slot_ended[s]  = 1'b0;
    slot_resume[s] = -1;
    slot_work[s] = 0;
    slot_resume_work[s] = -1;
    slot_preempt_work[s] = -1;
    slot_preempts[s] = 0;
    slot_resume_cycle[s] = -1;
    slot_resume_gap[s] = -1;
    for (int k = 0; k < P * LAG_GROUPS + LAG_GROUPS + P; k++) begin
      slot_cover[s][k] = 1'b0;
    end
  endfunction

  function automatic void on_begin(norm_begin_t b);
    int s;
    int id;
    int t;
    bit copy;
    logic [255:0] header;

    s  = int'(b.slot);
    id = int'(b.seg);
    check(s < NUM_SLOTS && slot_pulse[s] < 0 && !slot_abort[s], $sformatf(
          "begin on busy slot %0d", s));
    if (id >= NP) begin
      fail($sformatf("begin names segment %0d", id));
      return;
    end
    t = tmpl_of(id);
    copy = (b.gen == gen_of(t, 1'b1));
    header = seg_mem[id*(G+1)];
    check(b.ticket == ticket_t'(id) && b.ctx == ctx_of_tmpl(t) && b.mode == mode_of(id
          ) && b.span == SPAN_W'(id) && b.main_min == rho_t'(16'h1000 + id) &&
              b.side_max == rho_t'(16'h7000 - id),
          $sformatf("begin fields of pulse %0d", id));
    check(b.timestamp == header[63:0] && b.seq == header[95:64], $sformatf(
          "begin header of pulse %0d", id));
    check(b.gen == gen_of(t, 1'b0) || (copy && id >= SWAP_FIRST), $sformatf(
          "begin generation %h of pulse %0d", b.gen, id));
    if (gen_checked[id]) begin
      check(b.gen == gen_expect[id], $sformatf(
            "pulse %0d used generation %h, expected %h", id, b.gen, gen_expect[id]));
    end
    check(slot_base_valid[s] && slot_base[s] == base_of(t, copy), $sformatf(
          "base of slot %0d does not match generation", s));
    slot_clear(s);
    slot_pulse[s] = id;
    slot_copy[s]  = copy;
    if (poisoned_ctx >= 0 && ctx_of_tmpl(t) == CTX_W'(poisoned_ctx)) begin
      slot_poison[s] = 1'b1;
    end
  endfunction

  function automatic void on_win(norm_win_t w);
    int s;
    int id;
    s  = int'(w.slot);
    id = slot_pulse[s];
    if (id < 0 || slot_abort[s]) begin
      fail($sformatf("window row on idle slot %0d", s));
      return;
    end
    slot_rows[s]++;
    check(slot_rows[s] <= G && w.data == to_beat(seg_mem[id*(G+1)+slot_rows[s]]
          ) && w.last == (slot_rows[s] == G), $sformatf(
          "window row %0d of pulse %0d", slot_rows[s], id));
  endfunction

  function automatic void on_ref(norm_ref_t r);
    int s;
    int id;
    int t;
    int index;
    s  = int'(r.slot);
    id = slot_pulse[s];
    if (id < 0 || slot_abort[s]) begin
      fail($sformatf("reference beat on idle slot %0d", s));
      return;
    end
    if (r.first) begin
      slot_beat[s]  = 0;
      slot_phase[s] = int'(r.phase);
    end else begin
      slot_beat[s]++;
    end
    t = tmpl_of(id);
    index = ((int'(slot_copy[s]) * NT + t) * P + int'(r.phase)) * G + slot_beat[s];
    check(int'(r.phase) == slot_phase[s] && slot_beat[s] < G && r.last == (slot_beat[s] == G - 1),
          $sformatf("reference beat order of pulse %0d", id));
    if (!slot_poison[s]) begin
      check(r.data == to_beat(tmem[index]), $sformatf(
            "reference beat %0d phase %0d of pulse %0d", slot_beat[s], r.phase, id));
    end
  endfunction

  function automatic void on_group(norm_group_t g);
    int s;
    int id;
    int lag;
    int index;
    int bit_index;
    bit cf;
    bit good;
    s  = int'(g.slot);
    id = slot_pulse[s];
    if (id < 0 || slot_abort[s]) begin
      fail($sformatf("group on idle slot %0d", s));
      return;
    end
    cf = mode_of(id) == MODE_COARSE_FINE;

    // Values
    if (!slot_poison[s]) begin
      good = 1'b1;
      for (int j = 0; j < GROUP_LAGS; j++) begin
        lag   = int'(g.lag_start) + j;
        index = exp_index(id, slot_copy[s], lag, int'(g.phase));
        if (g.corr[j].re != exp_mem[index][31:0] || g.corr[j].im != exp_mem[index][63:32]) begin
          good = 1'b0;
          $display("%s: pulse %0d lag %0d phase %0d got (%0d, %0d) expected (%0d, %0d)", NAME, id,
                   lag, g.phase, g.corr[j].re, g.corr[j].im, $signed(exp_mem[index][31:0]),
                   $signed(exp_mem[index][63:32]));
        end
      end
      check(good, $sformatf("correlations of pulse %0d phase %0d lag %0d", id, g.phase, g.lag_start
            ));
    end

    // Flags and coverage
    if (g.pass == PASS_MAIN) begin
      check((int'(g.lag_start) - LAG_MIN) % GROUP_LAGS == 0 && (!cf || g.phase == '0), $sformatf(
            "main group position of pulse %0d", id));
      check(
          g.first_of_phase == (g.lag_start == lag_t'(LAG_MIN))
            && g.last_of_phase == (g.lag_start == lag_t'(LAG_MIN + 3 * GROUP_LAGS))
            && g.last_of_pulse == (!cf && g.last_of_phase && g.phase == PHASE_W'(P - 1)),
          $sformatf("main group flags of pulse %0d", id));
      bit_index = int'(g.phase) * LAG_GROUPS + (int'(g.lag_start) - LAG_MIN) / GROUP_LAGS;
      if (cf && g.last_of_phase) begin
        slot_coarse[s] = 1'b1;
        lc_q.push_back('{due: cycle + LC_DELAY, slot: g.slot, value: lc_of(id, slot_copy[s])});
      end
    end else begin
      check(cf && slot_coarse[s] && g.lag_start == lf_of(id, slot_copy[s]
            ) && g.first_of_phase && g.last_of_phase &&
                g.last_of_pulse == (g.phase == PHASE_W'(P - 1)),
            $sformatf("fine group of pulse %0d", id));
      bit_index = P * LAG_GROUPS + LAG_GROUPS + int'(g.phase);
    end
    slot_cover[s][bit_index] = 1'b1;

    if (g.last_of_pulse) begin
      good = 1'b1;
      for (int k = 0; k < P * LAG_GROUPS; k++) begin
        if (!cf && !slot_cover[s][k]) good = 1'b0;
      end
      for (int k = 0; k < LAG_GROUPS; k++) begin
        if (cf && !slot_cover[s][k]) good = 1'b0;
      end
      for (int k = 0; k < P; k++) begin
        if (cf && !slot_cover[s][P*LAG_GROUPS+LAG_GROUPS+k]) good = 1'b0;
      end
      check(good, $sformatf("pulse %0d ended with groups missing", id));
      check(slot_rows[s] == G, $sformatf("pulse %0d ended before its window", id));
      check(end_cycle == cycle - 4 && end_ctx_seen == ctx_of_tmpl(tmpl_of(id)), $sformatf(
            "end event of pulse %0d", id));
      if (!slot_poison[s]) begin
        completions[id]++;
      end
      slot_clear(s);
    end
  endfunction

  // Issue tracking uses the sequencer output, which the scoreboard maps to a
  // pulse through the begin tokens.
  function automatic void on_issue();
    int id;
    int s;
    s  = int'(dut.run_slot);
    id = slot_pulse[s];
    issue_count++;
    if (id < 0) begin
      fail($sformatf("issue on slot %0d without a pulse", s));
      return;
    end
    if (first_issue[id] < 0) begin
      first_issue[id] = cycle;
      if (disp_idle[id]) begin
        if (cycle - disp_cycle[id] > max_idle_start) begin
          max_idle_start = int'(cycle - disp_cycle[id]);
        end
      end
    end
    if (prev_issue_pulse >= 0 && prev_issue_slot != s && !prev_issue_end
        && slot_pulse[prev_issue_slot] == prev_issue_pulse && !slot_abort[prev_issue_slot]) begin
      // The previous pulse is still in a slot, so it was preempted
      preemptions++;
      if (mode_of(prev_issue_pulse) == MODE_EXHAUSTIVE) begin
        groups_preempted[(prev_issue_lag-LAG_MIN)/GROUP_LAGS] = 1'b1;
        slot_resume[prev_issue_slot] = prev_issue_phase
            + ((prev_issue_lag == LAG_MIN + 3 * GROUP_LAGS) ? 1 : 0);
      end else begin
        slot_resume[prev_issue_slot] = 0;
      end
      slot_preempt_work[prev_issue_slot] = slot_work[prev_issue_slot];
      slot_resume_work[prev_issue_slot] =
          resume_point(prev_issue_pulse, slot_work[prev_issue_slot]);
      slot_preempts[prev_issue_slot]++;
      switch_time = int'(cycle - ((ready_cycle > prev_issue_cycle) ? ready_cycle : prev_issue_cycle));
      if (switch_time > max_switch) begin
        max_switch = switch_time;
      end
      check(switch_time <= SWITCH_MAX, $sformatf(
            "switch from pulse %0d to %0d took %0d cycles", prev_issue_pulse, id, switch_time));
    end
    if (dut.mac_pass == PASS_MAIN && dut.mac_last_block && dut.mac_last_of_phase && mode_of(
            id
        ) == MODE_COARSE_FINE) begin
      last_coarse[id] = cycle;
    end
    if (dut.mac_pass == PASS_FINE && dut.mac_first_block && dut.mac_phase == '0
        && last_coarse[id] >= 0 && first_fine[id] < last_coarse[id]) begin
      first_fine[id] = cycle;
      if (int'(cycle - last_coarse[id]) > max_tcf) begin
        max_tcf = int'(cycle - last_coarse[id]);
      end
      check(cycle - last_coarse[id] <= T_CF, $sformatf(
            "coarse to fine turnaround of pulse %0d took %0d cycles", id, cycle - last_coarse[id]));
    end
    if (slot_resume[s] >= 0) begin
      check(
          dut.mac_pass == PASS_MAIN && int'(dut.mac_phase) == slot_resume[s]
            && dut.mac_lag_start == lag_t'(LAG_MIN) && dut.mac_first_block,
          $sformatf(
          "pulse %0d resumed at phase %0d lag %0d, expected phase %0d",
          id,
          dut.mac_phase,
          int'(dut.mac_lag_start),
          slot_resume[s]
          ));
      slot_resume[s] = -1;
    end

    // Work position counted by the bench, taken back to its resume point
    if (slot_resume_work[s] >= 0) begin
      slot_work[s] = slot_resume_work[s];
      slot_resume_work[s] = -1;
      slot_resume_cycle[s] = cycle;
      slot_resume_gap[s] = cycle - prev_issue_cycle;
    end
    slot_work[s]++;
    pulse_issues[id]++;

    last_issue[id]   = cycle;
    prev_issue_cycle = cycle;
    prev_issue_phase = int'(dut.mac_phase);
    prev_issue_lag   = int'(dut.mac_lag_start);
    prev_issue_pulse = id;
    prev_issue_slot  = s;
    prev_issue_end   = dut.mac_last_block && dut.mac_last_of_pulse;
    if (prev_issue_end) begin
      ended[id]++;
      slot_ended[s] = 1'b1;
      check(slot_work[s] == mac_work(id), $sformatf(
            "pulse %0d ended at work position %0d, expected %0d, after %0d preemptions",
            id, slot_work[s], mac_work(id), slot_preempts[s]));
      resume_count[id] = slot_preempts[s];
      preempt_work[id] = slot_preempt_work[s];
      resume_cycle[id] = slot_resume_cycle[s];
      resume_gap[id]   = slot_resume_gap[s];
      if (slot_preempts[s] > 0) begin
        resume_work[id] = resume_point(id, slot_preempt_work[s]);
      end
    end
  endfunction

  // MAC cycles of a pulse run without preemption
  function automatic int mac_work(int id);
    return (mode_of(id) == MODE_EXHAUSTIVE) ? WORK_EXH : LAG_GROUPS * G + P * G;
  endfunction

  // An exhaustive pulse resumes at the first lag group of the phase it was
  // in, and a coarse-fine pulse at the start of its coarse pass.
  function automatic int resume_point(int id, int work);
    return (mode_of(id) == MODE_EXHAUSTIVE) ? (work / PHASE_WORK) * PHASE_WORK : 0;
  endfunction

  logic             issue_prev;
  logic [CTX_W-1:0] issue_ctx_prev;
  logic             taken_prev;
  line_addr_t       taken_base_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_clear(s);
      end
      lc_q.delete();
      lc_valid <= 1'b0;
      for (int id = 0; id < NP; id++) begin
        dropped[id] = dispatches[id] - completions[id];
        ended[id]   = completions[id];
      end
      issue_prev <= 1'b0;
      taken_prev <= 1'b0;
      prev_issue_pulse = -1;
    end else begin
      // A zeroed beat can reach the array in the cycle its error is reported
      if (frac_err_valid) begin
        ref_errors++;
        check(int'(frac_err_slot) == err_slot, "reference error names the wrong slot");
        poisoned_ctx = int'(err_ctx);
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (slot_pulse[s] >= 0 && ctx_of_tmpl(tmpl_of(slot_pulse[s])) == err_ctx) begin
            slot_poison[s] = 1'b1;
          end
        end
      end

      if (begin_valid) on_begin(begin_token);
      if (win_valid) on_win(win_token);
      if (ref_valid) on_ref(ref_token);
      if (group_valid) on_group(group_token);

      if (norm_abandon_valid) begin
        check(slot_pulse[norm_abandon_slot] < 0 || slot_abort[norm_abandon_slot], $sformatf(
              "unexpected abandon of slot %0d", norm_abandon_slot));
        slot_clear(int'(norm_abandon_slot));
      end

      // Readiness of a real-time pulse waiting in the next slot
      if (dut.u_seq.next_valid_r && dut.u_seq.next_rt && dut.slot_loaded[dut.u_seq.next_slot_r]
          && frac_switch_ready) begin
        if (!ready_prev) ready_cycle = cycle;
        ready_prev = 1'b1;
      end else begin
        ready_prev = 1'b0;
      end

      // A dispatched pulse counts as a user of its base from the next cycle
      if (taken_prev) begin
        check(dut.u_seq.next_valid_r && slot_base_valid[dut.u_seq.next_slot_r]
              && slot_base[dut.u_seq.next_slot_r] == taken_base_prev,
              "base of a dispatched pulse not shown from the next cycle");
      end
      taken_prev <= disp_valid && disp_ready && !(abandon_valid && abandon_ctx == disp.ctx);
      taken_base_prev <= disp.tmpl_base;

      // Events
      if (issue_prev) begin
        check(occ_valid && occ_ctx == issue_ctx_prev, "occupancy during a MAC cycle");
      end
      issue_prev <= dut.issue_valid;
      if (dut.issue_valid) begin
        on_issue();
        if (slot_pulse[dut.run_slot] >= 0) begin
          issue_ctx_prev <= ctx_of_tmpl(tmpl_of(slot_pulse[dut.run_slot]));
        end
      end
      if (start_valid) starts++;
      if (end_valid) begin
        ends++;
        end_cycle    = cycle;
        end_ctx_seen = end_ctx;
      end
      if (dut.u_seq.preempt && slot_busy[2]) begin
        fail("preemption with the suspended slot taken");
      end

      // A pulse whose last block has issued is past the abandon point
      if (abandon_valid) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (slot_pulse[s] >= 0 && !slot_ended[s] && ctx_of_tmpl(
                  tmpl_of(slot_pulse[s])
              ) == abandon_ctx) begin
            slot_abort[s] = 1'b1;
          end
        end
        for (int id = 0; id < NP; id++) begin
          if (ctx_of_tmpl(tmpl_of(id)) == abandon_ctx) begin
            dropped[id] = dispatches[id] - ended[id];
          end
        end
      end

      // Coarse peak model
      lc_valid <= 1'b0;
      if (lc_q.size() > 0 && lc_q[0].due <= cycle) begin
        lc_valid <= 1'b1;
        lc_slot  <= lc_q[0].slot;
        lc       <= lc_q[0].value;
        void'(lc_q.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus tasks
  // ---------------------------------------------------------------------------
  // The sequence stands either at the falling edge after a drive or at a
  // rising edge, where it has seen none of the updates of that edge. It waits
  // for a rising edge at the falling edge before it, so that neither its
  // drives nor its reads of the models race the edge. tick(n) moves to the
  // n-th rising edge from either place.
  bit at_rise = 1'b0;

  task automatic tick(int n = 1);
    repeat (at_rise ? n : n - 1) @(negedge clk);
    if (n > 0) begin
      at_rise = 1'b1;
    end
  endtask

  // Stimulus is driven at the falling edge, so it is stable at every rising
  // edge where the design and the models sample it.
  task automatic dispatch(int id, bit rt, bit also_abandon = 1'b0);
    @(negedge clk);
    disp_valid = 1'b1;
    disp       = make_pulse(id, rt);
    if (also_abandon) begin
      abandon_valid = 1'b1;
      abandon_ctx   = ctx_of_tmpl(tmpl_of(id));
    end
    while (!disp_ready) begin
      @(negedge clk);
    end
    disp_cycle[id] = cycle;
    disp_idle[id]  = slot_busy == 3'b000;
    if (!also_abandon) begin
      dispatches[id]++;
    end
    first_issue[id] = -1;
    pulse_issues[id] = 0;
    resume_count[id] = 0;
    @(negedge clk);
    disp_valid    = 1'b0;
    abandon_valid = 1'b0;
    at_rise       = 1'b0;
  endtask

  task automatic abandon(int t);
    @(negedge clk);
    abandon_valid = 1'b1;
    abandon_ctx   = ctx_of_tmpl(t);
    @(negedge clk);
    abandon_valid = 1'b0;
    at_rise       = 1'b0;
  endtask

  task automatic wait_done(int id, int count = 1);
    while (completions[id] < count) begin
      tick();
    end
  endtask

  task automatic wait_quiet();
    int quiet = 0;
    while (quiet < 20) begin
      tick();
      quiet = (slot_busy == 3'b000 && !group_valid) ? quiet + 1 : 0;
    end
  endtask

  task automatic cache_mode(int ready, int lmin, int lmax, int miss);
    ready_pct = ready;
    lat_min   = lmin;
    lat_max   = lmax;
    miss_pct  = miss;
  endtask

  // Dispatch on a given template copy, whose generation the result must carry
  task automatic dispatch_copy(int id, bit rt, bit copy);
    tmpl_copy[tmpl_of(id)] = copy;
    gen_checked[id]        = 1'b1;
    gen_expect[id]         = gen_of(tmpl_of(id), copy);
    dispatch(id, rt);
  endtask

  // Preempt background pulse bg by real-time pulse rt_id, dispatched once bg
  // has run at MAC cycles, so that the preemption lands between MAC counts lo
  // and hi. The resumed pulse must run exactly the work left from its resume
  // point, after no more than the switch time.
  int resume_gap_max = 0;

  // The turnaround stretches the lead of a mark before the fine pass, so a
  // preemption meant for the fine pass is not dispatched before it starts.
  function automatic int fine_mark(int at);
    return (at > PHASE_WORK) ? at : PHASE_WORK + 1;
  endfunction

  task automatic preempt_resume(int bg, int rt_id, int at, int lo, int hi, string where);
    int     done;
    int     remaining;
    int     turnaround;
    longint resumed_span;

    done = completions[bg];
    dispatch(bg, 1'b0);
    while (pulse_issues[bg] < at) tick();
    dispatch(rt_id, 1'b1);
    wait_done(bg, done + 1);

    remaining = mac_work(bg) - resume_work[bg];
    resumed_span = last_issue[bg] - resume_cycle[bg] + 1;
    turnaround = 0;
    if (mode_of(bg) == MODE_COARSE_FINE) begin
      turnaround = int'(first_fine[bg] - last_coarse[bg]) - 1;
    end
    check(resume_count[bg] == 1 && preempt_work[bg] >= lo && preempt_work[bg] <= hi, $sformatf(
          "%s: pulse %0d preempted %0d times, at MAC cycle %0d, not within %0d to %0d", where,
          bg, resume_count[bg], preempt_work[bg], lo, hi));
    check(last_issue[rt_id] - first_issue[rt_id] + 1 == mac_work(rt_id)
          && last_issue[rt_id] < resume_cycle[bg], $sformatf(
          "%s: real-time pulse %0d did not run whole between the preemption and the resume", where,
          rt_id));
    check(pulse_issues[bg] == preempt_work[bg] + remaining, $sformatf(
          "%s: pulse %0d ran %0d MAC cycles, expected %0d before and %0d after the preemption",
          where, bg, pulse_issues[bg], preempt_work[bg], remaining));
    check(resumed_span == remaining + turnaround && turnaround < T_CF, $sformatf(
          "%s: resumed pulse %0d took %0d cycles for %0d MAC cycles and a turnaround of %0d",
          where, bg, resumed_span, remaining, turnaround));
    check(resume_gap[bg] >= 1 && resume_gap[bg] <= SWITCH_MAX, $sformatf(
          "%s: pulse %0d resumed %0d cycles after the real-time pulse", where, bg, resume_gap[bg]));
    if (resume_gap[bg] > resume_gap_max) begin
      resume_gap_max = int'(resume_gap[bg]);
    end
    $display("%s: %s: preempted at MAC cycle %0d, resumed at %0d, %0d recomputed, %s %0d",
             NAME, where, preempt_work[bg], resume_work[bg], preempt_work[bg] - resume_work[bg],
             "cycles from the real-time end to its own", last_issue[bg] - last_issue[rt_id]);
    wait_quiet();
  endtask

  // Waits for the last MAC cycle of pulse id, abandons the context of
  // template t in it when asked, and tells whether the correlator switched
  // pulses in that cycle and which cycle it was
  task automatic at_last_mac(int id, bit drop, int t, output bit switched, output longint at);
    @(negedge clk);
    while (!(dut.u_seq.pulse_done && slot_pulse[dut.run_slot] == id)) @(negedge clk);
    at = cycle;
    if (drop) begin
      abandon_valid = 1'b1;
      abandon_ctx   = ctx_of_tmpl(t);
    end
    #1;
    switched = frac_switch_valid;
    @(negedge clk);
    abandon_valid = 1'b0;
    at_rise       = 1'b0;
  endtask

  // Asks for the withdraw of the next-slot pulse id for one cycle and watches
  // the six cycles after it. A withdrawn pulse is marked dropped, so the
  // normalizer abandon of its slot is expected.
  task automatic withdraw(int id, output int seen, output logic [NUM_SLOTS-1:0] released,
                          output logic [NUM_SLOTS-1:0] cancelled);
    @(negedge clk);
    withdraw_valid = 1'b1;
    withdraw_ctx   = ctx_of_tmpl(tmpl_of(id));
    @(negedge clk);
    withdraw_valid = 1'b0;
    seen           = 0;
    released       = '0;
    cancelled      = '0;
    for (int k = 0; k < 6; k++) begin
      released  = released | frac_slot_release;
      cancelled = cancelled | frac_cancel;
      if (withdrawn_valid) begin
        seen++;
        check(withdrawn_ctx == ctx_of_tmpl(tmpl_of(id)), "withdraw reported for another context");
        check(withdrawn_mode == mode_of(id), "withdraw reported with another mode");
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (slot_pulse[s] == id && !slot_ended[s]) begin
            slot_abort[s] = 1'b1;
          end
        end
        dropped[id]++;
      end
      @(negedge clk);
    end
    at_rise = 1'b0;
  endtask

  task automatic do_reset(int n);
    rst_n <= @(posedge clk) 1'b0;
    tick(n);
    rst_n <= @(posedge clk) 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  longint span;
  int     roll;
  int     random_abandons = 0;
  int     pick;
  int     idle_tmpl;
  int     lead;
  bit     switched   [2];
  longint switch_gap [2];
  longint last_mac;
  int     withdraw_seen;
  logic [NUM_SLOTS-1:0] withdraw_released;
  logic [NUM_SLOTS-1:0] withdraw_cancelled;

  initial begin
    rst_n         = 1'b0;
    disp_valid    = 1'b0;
    abandon_valid = 1'b0;
    abandon_ctx   = '0;
    withdraw_valid = 1'b0;
    withdraw_ctx  = '0;
    disp          = '0;
    for (int t = 0; t < NT; t++) begin
      tmpl_copy[t] = 1'b0;
    end
    for (int id = 0; id < NP; id++) begin
      dispatches[id]  = 0;
      completions[id] = 0;
      ended[id]       = 0;
      dropped[id]     = 0;
      gen_checked[id] = 1'b0;
      first_issue[id] = -1;
      pulse_issues[id] = 0;
      resume_count[id] = 0;
      last_issue[id]  = -1;
      last_coarse[id] = -1;
      first_fine[id]  = -1;
      disp_idle[id]   = 1'b0;
    end
    tick(5);
    rst_n <= @(posedge clk) 1'b1;
    tick(2);

    // Back-to-back exhaustive pulses, warm template
    cache_mode(100, 4, 4, 0);
    for (int id = 0; id < 8; id++) begin
      dispatch(id, 1'b0);
    end
    wait_done(7);
    span = last_issue[7] - first_issue[0] + 1;
    check(span == 8 * WORK_EXH, $sformatf(
          "8 exhaustive pulses took %0d MAC cycles, idle %0d", span, span - 8 * WORK_EXH));
    $display("%s: back-to-back exhaustive: %0d pulses in %0d cycles, %0d idle MAC cycles", NAME, 8,
             span, span - 8 * WORK_EXH);
    $display("%s: dispatch to first MAC from idle, warm template: %0d cycles", NAME,
             first_issue[0] - disp_cycle[0]);
    check(first_issue[0] - disp_cycle[0] <= IDLE_START_MAX, "slow start from idle");
    wait_quiet();

    // Coarse-then-fine and exhaustive mixed, warm template
    for (int id = 8; id < 16; id++) begin
      dispatch(id, 1'b0);
    end
    wait_done(15);
    for (int id = 8; id < 16; id++) begin
      if (mode_of(id) == MODE_COARSE_FINE) begin
        check(last_issue[id] - first_issue[id] + 1 <= WORK_CF, $sformatf(
              "coarse-fine pulse %0d took %0d cycles", id, last_issue[id] - first_issue[id] + 1));
      end
      if (id > 8) begin
        check(first_issue[id] == last_issue[id-1] + 1, $sformatf(
              "idle MAC cycles before pulse %0d", id));
      end
    end
    $display("%s: coarse-fine turnaround %0d cycles (limit %0d)", NAME, max_tcf, T_CF);
    wait_quiet();

    // Cache bubbles, backpressure and idle starts
    cache_mode(70, 3, 12, 15);
    for (int id = 16; id < 28; id++) begin
      if (id % 3 == 0) begin
        wait_quiet();
      end
      dispatch(id, 1'b0);
      tick($urandom_range(0, 40));
    end
    wait_done(27);
    wait_quiet();
    $display("%s: dispatch to first MAC from idle with misses: at most %0d cycles", NAME,
             max_idle_start);

    // Starved read channel, so phases turn current before all their beats
    cache_mode(15, 2, 30, 0);
    for (int id = 8; id < 13; id++) begin
      dispatch(id, 1'b0);
    end
    wait_done(12);
    wait_quiet();

    // Preemption by real-time pulses
    cache_mode(100, 4, 6, 0);
    dispatch(28, 1'b0);
    tick($urandom_range(WORK_EXH / 5, WORK_EXH * 3 / 4));
    dispatch(34, 1'b1);
    wait_done(28);
    check(first_issue[34] > first_issue[28] && last_issue[34] < last_issue[28],
          "real-time pulse 34 did not preempt pulse 28");
    wait_quiet();

    dispatch(29, 1'b0);
    tick($urandom_range(2, WORK_CF / 3));
    dispatch(35, 1'b1);
    wait_done(29);
    check(last_issue[35] < last_issue[29], "real-time pulse 35 did not preempt pulse 29");
    wait_quiet();

    dispatch(30, 1'b0);
    tick(WORK_EXH * 3 / 8);
    dispatch(36, 1'b1);
    while (first_issue[36] < 0) tick();
    dispatch(37, 1'b1);
    wait_done(30);
    check(last_issue[36] < first_issue[37] && last_issue[37] < last_issue[30],
          "real-time pulse 37 did not run ahead of the suspended pulse 30");
    wait_quiet();

    dispatch(31, 1'b0);
    dispatch(32, 1'b0);
    dispatch(38, 1'b1);
    while (first_issue[38] < 0) tick();
    dispatch(33, 1'b0);
    wait_done(33);
    check(last_issue[38] < last_issue[32] && last_issue[32] < first_issue[33],
          "suspended pulse 32 did not resume ahead of pulse 33");
    wait_quiet();

    // Preemption points spread over the four groups of a phase
    cache_mode(100, 4, 4, 0);
    for (int k = 0; k < 2 * LAG_GROUPS; k++) begin
      dispatch(28 + (k % 2) * 2, 1'b0);
      tick(3 * WORK_EXH / 8 + k * G);
      dispatch(34 + (k % 2) * 2, 1'b1);
      wait_quiet();
    end
    check(groups_preempted == {LAG_GROUPS{1'b1}}, $sformatf(
          "exhaustive pulses preempted after groups %b only", groups_preempted));
    cache_mode(100, 4, 6, 0);

    pick = completions[34];
    dispatch(39, 1'b1);
    tick(50);
    dispatch(34, 1'b1);
    wait_done(34, pick + 1);
    check(first_issue[34] > last_issue[39], "a real-time pulse preempted another");
    wait_quiet();
    $display("%s: %0d preemptions, switch at most %0d cycles (limit %0d)", NAME, preemptions,
             max_switch, SWITCH_MAX);
    check(preemptions >= 4, "too few preemptions seen");

    // Resume point and lost work of a preempted pulse. The real-time pulse
    // is dispatched about its switch time ahead of the intended boundary.
    cache_mode(100, 4, 4, 0);
    lead = 3 * G / 2 + 6;
    preempt_resume(28, 34, 0, 1, PHASE_WORK - 1, "exhaustive, early");
    preempt_resume(28, 34, (P / 2 + 1) * PHASE_WORK + 2 * G - lead, (P / 2 + 1) * PHASE_WORK + 1,
                   (P / 2 + 2) * PHASE_WORK - 1, "exhaustive, mid-phase");
    preempt_resume(28, 34, (P - 1) * PHASE_WORK + 2 * G - lead, (P - 1) * PHASE_WORK + 1,
                   P * PHASE_WORK - 1, "exhaustive, last phase");
    preempt_resume(29, 34, 0, 1, PHASE_WORK - 1, "coarse-fine, coarse pass");
    preempt_resume(29, 34, PHASE_WORK - lead + G / 2, PHASE_WORK, PHASE_WORK,
                   "coarse-fine, turnaround");
    preempt_resume(29, 34, fine_mark(PHASE_WORK + (P / 2) * G - lead), PHASE_WORK + 1,
                   PHASE_WORK + (P - 1) * G, "coarse-fine, fine pass");
    preempt_resume(29, 34, fine_mark(PHASE_WORK + (P - 1) * G - lead), PHASE_WORK + (P - 2) * G,
                   PHASE_WORK + (P - 1) * G, "coarse-fine, last phase");
    $display("%s: resumed pulses started at most %0d cycles after the real-time pulse (limit %0d)",
             NAME, resume_gap_max, SWITCH_MAX);

    // Abandon of a context with no slot, in the last MAC cycle of a pulse,
    // costs the next pulse no cycle
    cache_mode(100, 4, 4, 0);
    idle_tmpl = 0;
    while (idle_tmpl == tmpl_of(2) || idle_tmpl == tmpl_of(3)) idle_tmpl++;
    pick = completions[3];
    dispatch(2, 1'b0);
    dispatch(3, 1'b0);
    @(negedge clk);
    while (!(dut.u_seq.pulse_done && slot_pulse[dut.run_slot] == 2)) @(negedge clk);
    abandon_valid = 1'b1;
    abandon_ctx   = ctx_of_tmpl(idle_tmpl);
    @(negedge clk);
    abandon_valid = 1'b0;
    at_rise       = 1'b0;
    wait_done(3, pick + 1);
    check(first_issue[3] == last_issue[2] + 1, $sformatf(
          "abandon of an idle context left %0d idle MAC cycles at a pulse boundary",
          first_issue[3] - last_issue[2] - 1));
    wait_quiet();

    // Abandon of an occupied next slot in the last MAC cycle of another
    // site's real-time pulse, against the same run without it: the suspended
    // pulse resumes on the same cycle in both
    for (int drop = 0; drop < 2; drop++) begin
      pick = completions[30];
      dispatch(30, 1'b0);
      tick(WORK_EXH * 3 / 8);
      dispatch(36, 1'b1);
      while (first_issue[36] < 0) tick();
      dispatch(31, 1'b0);
      at_last_mac(36, drop[0], tmpl_of(31), switched[drop], last_mac);
      wait_done(30, pick + 1);
      switch_gap[drop] = resume_cycle[30] - last_issue[36];
      wait_quiet();
      if (drop == 1) begin
        dispatch(31, 1'b0);
        wait_quiet();
      end
    end
    check(switched[0] && switched[1] && switch_gap[1] == switch_gap[0], $sformatf(
          "abandon of the next slot: switch %0d, resume after %0d cycles, %0d without the abandon",
          switched[1], switch_gap[1], switch_gap[0]));
    $display("%s: abandon of the next slot at a pulse end: resume after %0d cycles, %0d without",
             NAME, switch_gap[1], switch_gap[0]);

    // Abandon of the suspended slot in the last MAC cycle of another site's
    // real-time pulse, with a real-time pulse of a third site next: it
    // starts on the same cycle as without the abandon
    for (int drop = 0; drop < 2; drop++) begin
      pick = completions[37];
      dispatch(30, 1'b0);
      tick(WORK_EXH * 3 / 8);
      dispatch(36, 1'b1);
      while (first_issue[36] < 0) tick();
      dispatch(37, 1'b1);
      at_last_mac(36, drop[0], tmpl_of(30), switched[drop], last_mac);
      wait_done(37, pick + 1);
      switch_gap[drop] = first_issue[37] - last_issue[36];
      wait_quiet();
      if (drop == 1) begin
        dispatch(30, 1'b0);
        wait_quiet();
      end
    end
    check(switched[0] && switched[1] && switch_gap[1] == switch_gap[0], $sformatf(
          "abandon of the suspended slot: switch %0d, next pulse after %0d cycles, %0d without",
          switched[1], switch_gap[1], switch_gap[0]));
    $display("%s: abandon of the suspended slot at a pulse end: next after %0d cycles, %s %0d",
             NAME, switch_gap[1], "without", switch_gap[0]);

    // The same with a background pulse next, which takes the switch that the
    // suspended pulse would have had
    dispatch(30, 1'b0);
    tick(WORK_EXH * 3 / 8);
    dispatch(36, 1'b1);
    while (first_issue[36] < 0) tick();
    dispatch(31, 1'b0);
    at_last_mac(36, 1'b1, tmpl_of(30), switched[1], last_mac);
    wait_quiet();
    check(switched[1] && first_issue[31] - last_issue[36] <= SWITCH_MAX, $sformatf(
          "abandon of the suspended slot, background pulse next: switch %0d, next pulse after %0d",
          switched[1], first_issue[31] - last_issue[36]));
    dispatch(30, 1'b0);
    wait_quiet();

    // Abandon of the running pulse in its last MAC cycle, against the same run
    // without it: the next pulse, of another site, starts on the same cycle
    for (int drop = 0; drop < 2; drop++) begin
      pick = completions[31];
      dispatch(30, 1'b0);
      dispatch(31, 1'b0);
      at_last_mac(30, drop[0], tmpl_of(30), switched[drop], last_mac);
      wait_done(31, pick + 1);
      switch_gap[drop] = first_issue[31] - last_mac;
      wait_quiet();
      if (drop == 1) begin
        dispatch(30, 1'b0);
        wait_quiet();
      end
    end
    check(switched[0] && switched[1] && switch_gap[1] == switch_gap[0], $sformatf(
          "abandon of the running pulse: switch %0d, next pulse after %0d cycles, %0d without",
          switched[1], switch_gap[1], switch_gap[0]));
    $display("%s: abandon of the running pulse at its end: next pulse after %0d cycles, %s %0d",
             NAME, switch_gap[1], "without", switch_gap[0]);

    // Abandon of the running, next, suspended and arriving pulses
    cache_mode(90, 3, 10, 5);
    dispatch(40, 1'b0);
    tick($urandom_range(WORK_EXH / 10, WORK_EXH / 2));
    abandon(tmpl_of(40));
    wait_quiet();
    dispatch(40, 1'b0);

    dispatch(41, 1'b0);
    dispatch(42, 1'b0);
    tick(20);
    abandon(tmpl_of(42));
    wait_done(41);
    dispatch(42, 1'b0);
    wait_done(42);
    wait_quiet();

    dispatch(43, 1'b0);
    tick(WORK_EXH / 4);
    dispatch(44, 1'b1);
    while (first_issue[44] < 0) tick();
    tick(WORK_EXH / 16);
    abandon(tmpl_of(43));
    wait_done(44);
    dispatch(43, 1'b0);
    wait_done(43);
    wait_quiet();

    dispatch(45, 1'b0, 1'b1);
    tick(100);
    check(slot_busy == 3'b000, "a pulse offered with its own abandon was kept");
    dispatch(45, 1'b0);

    dispatch(46, 1'b0);
    dispatch(46, 1'b0);
    tick(WORK_EXH / 3);
    abandon(tmpl_of(46));
    wait_quiet();
    dispatch(46, 1'b0);
    dispatch(47, 1'b0);
    wait_done(47);
    wait_quiet();

    // Withdraw of a background pulse of the running context from the next
    // slot: the slot is released and its reads cancelled, the running pulse
    // runs on untouched, and the withdrawn pulse runs again later
    cache_mode(100, 4, 4, 0);
    pick = completions[40];
    dispatch(40, 1'b0);
    while (pulse_issues[40] < WORK_EXH / 4) tick();
    roll = stream1_requests;
    dispatch(44, 1'b0);
    tick(16);
    check(slot_busy == 3'b011 && stream1_requests > roll, "withdrawn pulse had no reads");
    withdraw(44, withdraw_seen, withdraw_released, withdraw_cancelled);
    check(withdraw_seen == 1, $sformatf("withdraw reported %0d times", withdraw_seen));
    check($countones(withdraw_released) == 1 && withdraw_cancelled == withdraw_released
          && !(frac_run_valid && withdraw_released[frac_run_slot]), $sformatf(
          "withdraw released slots %b and cancelled %b", withdraw_released, withdraw_cancelled));
    check(slot_busy == 3'b001, "withdrawn next slot still busy");
    wait_done(40, pick + 1);
    check(resume_count[40] == 0 && last_issue[40] - first_issue[40] + 1 == WORK_EXH,
          "running pulse disturbed by the withdraw of the next slot");
    pick = completions[44];
    dispatch(44, 1'b0);
    wait_done(44, pick + 1);
    wait_quiet();
    $display("%s: withdraw of the next slot: released %b, running pulse ran %0d MAC cycles", NAME,
             withdraw_released, last_issue[40] - first_issue[40] + 1);

    // A withdraw that meets the last MAC cycle of the running pulse is
    // refused, because that cycle switches to the next slot
    pick = completions[44];
    dispatch(40, 1'b0);
    dispatch(44, 1'b0);
    @(negedge clk);
    while (pulse_issues[40] < WORK_EXH - 2) @(negedge clk);
    at_rise = 1'b0;
    withdraw(44, withdraw_seen, withdraw_released, withdraw_cancelled);
    check(withdraw_seen == 0 && withdraw_released == '0, $sformatf(
          "withdraw in the last MAC cycle taken: %0d, released %b", withdraw_seen,
          withdraw_released));
    wait_done(44, pick + 1);
    check(first_issue[44] - last_issue[40] == 1, $sformatf(
          "pulse after a refused withdraw started %0d cycles after the last MAC cycle",
          first_issue[44] - last_issue[40]));
    wait_quiet();

    // Withdraw of a coarse-fine pulse waiting behind an exhaustive pulse of
    // another context, reported with its own mode
    pick = completions[40];
    roll = completions[45];
    dispatch(40, 1'b0);
    while (pulse_issues[40] < WORK_EXH / 4) tick();
    dispatch(45, 1'b0);
    tick(16);
    withdraw(45, withdraw_seen, withdraw_released, withdraw_cancelled);
    check(withdraw_seen == 1 && mode_of(45) == MODE_COARSE_FINE, $sformatf(
          "coarse-fine withdraw reported %0d times", withdraw_seen));
    wait_done(40, pick + 1);
    dispatch(45, 1'b0);
    wait_done(45, roll + 1);
    wait_quiet();

    // Reference read error
    err_ctx       = ctx_of_tmpl(tmpl_of(48));
    err_countdown = P * G / 2 + 1;
    dispatch(48, 1'b0);
    dispatch(49, 1'b0);
    while (ref_errors == 0) tick();
    tick(4);
    abandon(tmpl_of(48));
    poisoned_ctx = -1;
    wait_done(49);
    dispatch(48, 1'b0);
    dispatch(50, 1'b0);
    dispatch(51, 1'b0);
    wait_done(51);
    wait_quiet();

    // Reset in mid-traffic, then a dispatch in the first cycle after it
    cache_mode(80, 3, 20, 10);
    for (int id = 52; id < 56; id++) begin
      dispatch(id, id == 54);
    end
    tick($urandom_range(300, 900));
    do_reset(3);
    check(slot_busy == 3'b000 && !group_valid && !begin_valid, "outputs quiet after reset");
    for (int id = 52; id < 60; id++) begin
      if (completions[id] == 0) begin
        dispatch(id, 1'b0);
      end
    end
    wait_quiet();

    // Random traffic with real-time pulses and abandons
    for (int step = 0; step < RANDOM_STEPS; step++) begin
      if (step % 30 == 0) begin
        cache_mode($urandom_range(60, 100), 2, $urandom_range(3, 16), $urandom_range(0, 15));
      end
      roll = $urandom_range(0, 99);
      if (roll < 12) begin
        abandon($urandom_range(0, NT - 1));
        random_abandons++;
      end else begin
        dispatch($urandom_range(0, SWAP_FIRST - 1), $urandom_range(0, 3) == 0);
      end
      tick($urandom_range(0, 150));
    end
    wait_quiet();
    $display("%s: random traffic: %0d steps, %0d abandons, %0d preemptions in all", NAME,
             RANDOM_STEPS, random_abandons, preemptions);

    // Template swap while the next pulse prefetches, so the pulses dispatched
    // before it keep the old base
    cache_mode(100, 4, 8, 0);
    dispatch_copy(60, 1'b0, 1'b0);
    pick = stream1_requests;
    dispatch_copy(61, 1'b0, 1'b0);
    while (stream1_requests == pick) tick();
    dispatch_copy(62, 1'b0, 1'b1);
    dispatch_copy(63, 1'b0, 1'b1);
    wait_done(63);
    wait_quiet();

    // One context on two bases at once: the running real-time pulse on the
    // new copy, the suspended and the next pulse on the old one. The fills
    // never miss, so the real-time pulse loads within the quarter pulse left
    // to the preempted one also in the small build.
    cache_mode(100, 3, 10, 0);
    dispatch_copy(60, 1'b0, 1'b0);
    tick(WORK_EXH / 4);
    dispatch_copy(62, 1'b1, 1'b1);
    while (first_issue[62] < 0) tick();
    dispatch_copy(61, 1'b0, 1'b0);
    tick(2);
    check(
        slot_base_valid == 3'b111
          && slot_base[dut.u_seq.run_slot_r] == base_of(2, 1'b1)
          && slot_base[dut.u_seq.suspended_slot_r] == base_of(2, 1'b0)
          && slot_base[dut.u_seq.next_slot_r] == base_of(2, 1'b0),
        "slot bases of one context on two copies");
    dispatch_copy(63, 1'b0, 1'b1);
    wait_done(63);
    check(last_issue[62] < last_issue[60] && last_issue[60] < first_issue[61],
          "order of the pulses on two copies");
    wait_quiet();

    // Closing checks
    for (int id = 0; id < NP; id++) begin
      check(completions[id] == dispatches[id] - dropped[id] && ended[id] == completions[id],
            $sformatf(
            "pulse %0d completed %0d times, dispatched %0d, dropped %0d",
            id,
            completions[id],
            dispatches[id],
            dropped[id]
            ));
    end
    check(starts > 0 && ends > 0, "no start or end events");
    for (int s = 0; s < NUM_SLOTS; s++) begin
      check(slot_pulse[s] < 0 && !slot_abort[s], $sformatf("slot %0d left busy", s));
    end
    $display("%s: %0d MAC cycles, %0d template reads", NAME, issue_count, requests);
    $display("%s: %0d passed, %0d failed", NAME, passes, fails);
    if (fails != 0) begin
      $fatal(1, "%s: failures", NAME);
    end
    $finish;
  end

endmodule
