// =============================================================================
// tb_xnorm.sv : correlator, presenter and normalizer against the model
// =============================================================================

module tb_xnorm #(
    parameter string NAME = "tb_xnorm"
);
  import saw_pkg::*;

  // ---------------------------------------------------------------------------
  // Case file layout
  // ---------------------------------------------------------------------------
  localparam int PULSE_WORDS = 16;
  localparam int EXP_WORDS = 16;
  localparam int BATCH_WORDS = 16;
  localparam int CTX_WORDS = 8;
  localparam int MAX_PULSES = 4096;
  localparam int MAX_BATCHES = 64;
  localparam int MAX_TMPL_ROWS = 32768;
  localparam int WIN_SLOTS = 16;
  localparam int TMPL_BEATS = NUM_PHASES * WIN_ROWS;
  localparam int NUM_SLOTS = 4;

  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int STALL_LIMIT = 20_000;
  localparam int RESET_CYCLES = 6;
  localparam int SETTLE_CYCLES = 300;

  localparam int P_CTX = 0;
  localparam int P_MODE = 1;
  localparam int P_RT = 2;
  localparam int P_SPAN = 3;
  localparam int P_MAIN_MIN = 4;
  localparam int P_SIDE_MAX = 5;
  localparam int P_TICKET = 6;
  localparam int P_SEG = 7;
  localparam int P_TS_LO = 8;
  localparam int P_TS_HI = 9;
  localparam int P_SEQ = 10;
  localparam int P_GAP = 11;
  localparam int P_TMPL = 13;

  localparam int E_VALID = 0;
  localparam int E_LAG = 1;
  localparam int E_PHASE = 2;
  localparam int E_RHO = 3;
  localparam int E_RHO_SIDE = 4;
  localparam int E_RHO2 = 5;
  localparam int E_EDGE = 6;
  localparam int E_PASS = 7;
  localparam int E_GEN = 8;
  localparam int E_LC = 9;

  localparam int B_FIRST = 0;
  localparam int B_COUNT = 1;
  localparam int B_LAT_MIN = 2;
  localparam int B_LAT_MAX = 3;
  localparam int B_READY = 4;
  localparam int B_RESET_AT = 5;
  localparam int B_ABANDON = 6;
  localparam int B_MEASURE = 7;

  localparam int C_TMPL = 0;
  localparam int C_GEN = 1;
  localparam int C_MODE = 2;
  localparam int C_SPAN = 3;
  localparam int C_MAIN_MIN = 4;
  localparam int C_SIDE_MAX = 5;

  // ---------------------------------------------------------------------------
  // Case memories
  // ---------------------------------------------------------------------------
  logic [31:0] cfg_mem[8];
  logic [31:0] pulse_mem[MAX_PULSES*PULSE_WORDS];
  logic [31:0] exp_mem[MAX_PULSES*EXP_WORDS];
  logic [31:0] batch_mem[MAX_BATCHES*BATCH_WORDS];
  logic [31:0] ctx_mem[MAX_BATCHES*NUM_CTX*CTX_WORDS];
  row_t win_mem[MAX_PULSES*WIN_SLOTS];
  row_t tmpl_mem[MAX_TMPL_ROWS];

  int num_pulses;
  int num_batches;
  logic [63:0] tmpl_area;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  logic disp_valid;
  logic disp_ready;
  pulse_t disp;
  logic abandon_valid;
  logic [CTX_W-1:0] abandon_ctx;
  logic occ_valid;
  logic [CTX_W-1:0] occ_ctx;
  logic start_valid;
  logic [CTX_W-1:0] start_ctx;
  logic end_valid;
  logic [CTX_W-1:0] end_ctx;
  logic boundary;
  logic [2:0] slot_busy;

  logic ld_valid;
  seg_rd_t ld;
  logic ld_data_valid;
  row_t ld_data;

  logic rd_valid;
  logic rd_ready;
  tc_req_t rd;
  logic rsp_valid;
  tc_rsp_t rsp;
  logic [2:0] slot_base_valid;
  line_addr_t slot_base[3];

  logic begin_valid;
  norm_begin_t begin_tok;
  logic win_valid;
  norm_win_t win_tok;
  logic ref_valid;
  norm_ref_t ref_tok;
  logic group_valid;
  norm_group_t group_tok;
  logic norm_abandon_valid;
  slot_t norm_abandon_slot;
  logic lc_valid;
  slot_t lc_slot;
  lag_t lc;

  logic res_valid;
  result_t res;

  logic [CTX_W-1:0] frac_slot_ctx[3];
  logic [2:0] frac_slot_release;
  logic frac_target_valid;
  slot_t frac_target_slot;
  logic [PHASE_W-1:0] frac_target_phase;
  logic frac_switch_valid;
  slot_t frac_switch_slot;
  logic [PHASE_W-1:0] frac_switch_phase;
  logic frac_stop;
  logic frac_advance;
  logic frac_issue_valid;
  logic frac_issue_final;
  logic [WROW_W-1:0] frac_beat_index;
  logic frac_beat_full;
  beat_t frac_beat;
  logic frac_switch_ready;
  logic frac_err_valid;
  slot_t frac_err_slot;
  logic frac_run_valid;
  slot_t frac_run_slot;
  logic [2:0] frac_cancel;

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  saw_xcor u_xcor (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_disp_valid        (disp_valid),
      .o_disp_ready        (disp_ready),
      .i_disp              (disp),
      .i_abandon_valid     (abandon_valid),
      .i_abandon_ctx       (abandon_ctx),
      .i_withdraw_valid    (1'b0),
      .i_withdraw_ctx      ('0),
      .o_occ_valid         (occ_valid),
      .o_occ_ctx           (occ_ctx),
      .o_start_valid       (start_valid),
      .o_start_ctx         (start_ctx),
      .o_end_valid         (end_valid),
      .o_end_ctx           (end_ctx),
      .o_boundary          (boundary),
      .o_slot_busy         (slot_busy),
      .o_withdrawn_valid   (),
      .o_withdrawn_ctx     (),
      .o_withdrawn_mode    (),
      .o_ld_valid          (ld_valid),
      .o_ld                (ld),
      .i_ld_data_valid     (ld_data_valid),
      .i_ld_data           (ld_data),
      .o_begin_valid       (begin_valid),
      .o_begin             (begin_tok),
      .o_win_valid         (win_valid),
      .o_win               (win_tok),
      .o_ref_valid         (ref_valid),
      .o_ref               (ref_tok),
      .o_group_valid       (group_valid),
      .o_group             (group_tok),
      .o_norm_abandon_valid(norm_abandon_valid),
      .o_norm_abandon_slot (norm_abandon_slot),
      .i_lc_valid          (lc_valid),
      .i_lc_slot           (lc_slot),
      .i_lc                (lc),
      .o_frac_slot_ctx     (frac_slot_ctx),
      .o_frac_slot_release (frac_slot_release),
      .o_frac_target_valid (frac_target_valid),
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

  saw_norm u_norm (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_begin_valid  (begin_valid),
      .i_begin        (begin_tok),
      .i_win_valid    (win_valid),
      .i_win          (win_tok),
      .i_ref_valid    (ref_valid),
      .i_ref          (ref_tok),
      .i_group_valid  (group_valid),
      .i_group        (group_tok),
      .i_abandon_valid(norm_abandon_valid),
      .i_abandon_slot (norm_abandon_slot),
      .o_lc_valid     (lc_valid),
      .o_lc_slot      (lc_slot),
      .o_lc           (lc),
      .o_res_valid    (res_valid),
      .o_res          (res)
  );

  // ---------------------------------------------------------------------------
  // Batch state
  // ---------------------------------------------------------------------------
  int batch;
  int batch_first;
  int batch_end;
  int lat_min;
  int lat_max;
  int ready_pct;
  int abandon_pct;
  bit measure;
  bit running;
  int unsigned batch_start;
  int unsigned reset_cycle;

  int ctx_tmpl[NUM_CTX];
  gen_t ctx_gen[NUM_CTX];
  line_addr_t ctx_base[NUM_CTX];

  // Pulse bookkeeping
  int disp_count[MAX_PULSES];
  int res_count[MAX_PULSES];
  bit inflight[MAX_PULSES];
  bit queued[MAX_PULSES];
  bit may_repeat[MAX_PULSES];
  bit mac_done[MAX_PULSES];
  int slack[MAX_PULSES];
  int end_pending[NUM_CTX];
  int unsigned end_seen[NUM_CTX];
  int abandon_victims[$];
  int seg_owner[NUM_SEG];
  int redo_q[$];
  int ctx_order[NUM_CTX][$];
  int next_pulse;
  int gap_left;
  int cur_pulse;

  bit trace;
  int checks = 0;
  int errors = 0;
  int results_seen = 0;
  int abandons = 0;
  int suspensions = 0;
  int switch_reads = 0;
  int resets = 0;
  int unsigned last_progress;

  // Measurements
  int drain_token_min = 1 << 30;
  int drain_token_max = 0;
  int drain_mac_min = 1 << 30;
  int drain_mac_max = 0;
  int exh_cycles_min = 1 << 30;
  int exh_cycles_max = 0;
  int cf_cycles_min = 1 << 30;
  int cf_cycles_max = 0;
  int tcf_min = 1 << 30;
  int tcf_max = 0;
  int unsigned last_token_cycle[MAX_PULSES];
  int unsigned end_cycle[MAX_PULSES];
  int unsigned end_fifo[$];
  int unsigned start_fifo[$];
  int measure_order[$];
  bit measure_drain;

  function automatic logic [31:0] pw(int pulse, int word);
    return pulse_mem[pulse*PULSE_WORDS+word];
  endfunction

  function automatic logic [31:0] ew(int pulse, int word);
    return exp_mem[pulse*EXP_WORDS+word];
  endfunction

  function automatic logic [31:0] bw(int index, int word);
    return batch_mem[index*BATCH_WORDS+word];
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("%s: ERROR cycle %0d: %s", NAME, cycle, what);
    if (errors >= 20) $fatal(1, "%s: too many errors", NAME);
  endtask

  // ---------------------------------------------------------------------------
  // Reference correlation
  // ---------------------------------------------------------------------------
  function automatic longint slot_i(logic [31:0] word);
    return longint'($signed(word[11:0]));
  endfunction

  function automatic longint slot_q(logic [31:0] word);
    return longint'($signed(word[27:16]));
  endfunction

  function automatic logic [31:0] win_word(int pulse, int k);
    if (k < 0 || k >= WIN_LEN) return '0;
    return win_mem[pulse*WIN_SLOTS+k/LANES][32*(k%LANES)+:32];
  endfunction

  function automatic logic [31:0] ref_word(int tmpl, int phase, int m);
    return tmpl_mem[tmpl*TMPL_BEATS+phase*WIN_ROWS+m/LANES][32*(m%LANES)+:32];
  endfunction

  function automatic ccorr_t corr_ref(int pulse, int tmpl, int phase, int lag);
    longint re;
    longint im;
    logic [31:0] x;
    logic [31:0] r;
    re = 0;
    im = 0;
    for (int m = 0; m < WIN_LEN; m++) begin
      x = win_word(pulse, m + lag);
      r = ref_word(tmpl, phase, m);
      re += slot_i(x) * slot_i(r) + slot_q(x) * slot_q(r);
      im += slot_q(x) * slot_i(r) - slot_i(x) * slot_q(r);
    end
    return '{im: corr_t'(im), re: corr_t'(re)};
  endfunction

  function automatic int fine_start(int coarse);
    int group;
    group = (coarse + 28 + 64) / 8 - 8;
    if (group < 0) group = 0;
    if (group > 6) group = 6;
    return LAG_MIN + 8 * group;
  endfunction

  // ---------------------------------------------------------------------------
  // Window buffer loader model
  // ---------------------------------------------------------------------------
  row_t ld_pipe[SEG_RD_LAT];
  logic ld_pipe_valid[SEG_RD_LAT];

  function automatic row_t segment_row(seg_rd_t request);
    int   pulse;
    row_t row;
    pulse = seg_owner[request.seg];
    row   = {8{$urandom()}};
    if (pulse < 0) return row;
    if (request.row == 0) begin
      row = '0;
      row[HDR_TS_LSB+:64] = {pw(pulse, P_TS_HI), pw(pulse, P_TS_LO)};
      row[HDR_SEQ_LSB+:32] = pw(pulse, P_SEQ);
      row[HDR_PORT_LSB+:8] = 8'(ctx_site(CTX_W'(pw(pulse, P_CTX))));
    end else if (request.row <= WIN_ROWS) begin
      row = win_mem[pulse*WIN_SLOTS+request.row-1];
    end
    return row;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < SEG_RD_LAT; i++) ld_pipe_valid[i] <= 1'b0;
    end else begin
      ld_pipe_valid[0] <= ld_valid;
      ld_pipe[0] <= ld_valid ? segment_row(ld) : {8{$urandom()}};
      for (int i = 1; i < SEG_RD_LAT; i++) begin
        ld_pipe_valid[i] <= ld_pipe_valid[i-1];
        ld_pipe[i] <= ld_pipe[i-1];
      end
    end
  end

  assign ld_data_valid = ld_pipe_valid[SEG_RD_LAT-1];
  assign ld_data = ld_pipe[SEG_RD_LAT-1];

  // ---------------------------------------------------------------------------
  // Template cache read channel model
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned due;
    int row;
    logic epoch;
  } cache_req_t;

  cache_req_t cache_q[TC_STREAMS][$];
  bit stale_port[TC_STREAMS];

  // A cancel withdraws every read of its slot, queued, taken in the same
  // cycle or still offered at the port. A beat already picked still leaves.
  always @(posedge clk) begin
    cache_req_t entry;
    longint offset;
    longint area;
    int lat;
    int pick;
    int due_streams[$];
    if (!rst_n) begin
      for (int s = 0; s < TC_STREAMS; s++) begin
        cache_q[s].delete();
        stale_port[s] = 1'b0;
      end
      rd_ready  <= 1'b0;
      rsp_valid <= 1'b0;
    end else begin
      if (rd_valid && rd_ready) begin
        offset = longint'(rd.addr) - longint'({ctx_base[rd.ctx], 1'b0});
        if (rd.slot >= 3) fail($sformatf("read of unknown slot %0d", rd.slot));
        if (offset < 0 || offset >= TMPL_BEATS)
          fail($sformatf("read of beat %h outside the template of context %0d", rd.addr, rd.ctx));

        // Template memory, addressed by the beat alone
        area = longint'(rd.addr) - longint'(tmpl_area >> 5);
        if (area < 0 || area >= longint'(MAX_TMPL_ROWS)) area = 0;
        lat = lat_min + $urandom_range(lat_max - lat_min);
        entry.due = cycle + lat;
        entry.row = int'(area);
        entry.epoch = rd.epoch;
        if (frac_cancel[rd.slot] || stale_port[rd.slot]) stale_port[rd.slot] = 1'b0;
        else cache_q[rd.slot].push_back(entry);
      end
      for (int s = 0; s < TC_STREAMS; s++) begin
        if (frac_cancel[s]) begin
          cache_q[s].delete();
          stale_port[s] = rd_valid && !rd_ready && rd.slot == slot_t'(s);
        end
      end
      rd_ready <= ($urandom_range(99) < ready_pct);

      due_streams.delete();
      for (int s = 0; s < TC_STREAMS; s++) begin
        if (cache_q[s].size() != 0 && cache_q[s][0].due <= cycle) due_streams.push_back(s);
      end
      rsp_valid <= 1'b0;
      rsp.slot <= slot_t'($urandom());
      rsp.err <= 1'($urandom());
      rsp.data <= {8{$urandom()}};
      if (due_streams.size() != 0) begin
        pick  = due_streams[$urandom_range(due_streams.size()-1)];
        entry = cache_q[pick].pop_front();
        rsp_valid <= 1'b1;
        rsp.slot <= slot_t'(pick);
        rsp.epoch <= entry.epoch;
        rsp.err <= 1'b0;
        rsp.data <= tmpl_mem[entry.row];
      end
    end
  end

  // Every slot in use shows the base its pulse was dispatched with
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < 3; s++) begin
        if (slot_base_valid[s] && slot_base[s] != ctx_base[frac_slot_ctx[s]])
          fail($sformatf("slot %0d shows base %h, its context %0d is on %h", s, slot_base[s],
                         frac_slot_ctx[s], ctx_base[frac_slot_ctx[s]]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dispatch and abandon driver
  // ---------------------------------------------------------------------------
  function automatic pulse_t make_pulse(int pulse);
    pulse_t value;
    value.ticket = ticket_t'(pw(pulse, P_TICKET));
    value.ctx = CTX_W'(pw(pulse, P_CTX));
    value.site = ctx_site(value.ctx);
    value.seg = seg_id_t'(pw(pulse, P_SEG));
    value.mode = mode_e'(pw(pulse, P_MODE));
    value.rt = pw(pulse, P_RT) != 0;
    value.span = SPAN_W'(pw(pulse, P_SPAN));
    value.main_min = rho_t'(pw(pulse, P_MAIN_MIN));
    value.side_max = rho_t'(pw(pulse, P_SIDE_MAX));
    value.tmpl_base = ctx_base[value.ctx];
    value.gen = ctx_gen[value.ctx];
    return value;
  endfunction

  function automatic bit batch_idle();
    if (!running) return 1'b1;
    if (next_pulse < batch_end || redo_q.size() != 0 || disp_valid) return 1'b0;
    for (int p = batch_first; p < batch_end; p++) if (inflight[p]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic requeue(input int pulse);
    int ctx;
    ctx = int'(pw(pulse, P_CTX));
    foreach (ctx_order[ctx][i]) begin
      if (ctx_order[ctx][i] == pulse) begin
        ctx_order[ctx].delete(i);
        break;
      end
    end
    inflight[pulse] = 1'b0;
    may_repeat[pulse] = 1'b1;
    queued[pulse] = 1'b1;
    redo_q.push_back(pulse);
  endtask

  // An abandon drops the pulses of the context whose last group has not left
  // the correlator. It is never issued in a cycle that offers a pulse, nor
  // near the last MAC cycle of a pulse of that context, because the outcome
  // of either meeting is not specified.
  task automatic abandon_one();
    int victims[$];
    int ctx;
    for (int p = batch_first; p < batch_end; p++) if (inflight[p]) victims.push_back(p);
    if (victims.size() == 0) return;
    ctx = int'(pw(victims[$urandom_range(victims.size()-1)], P_CTX));
    // An end seen in this cycle is not yet in end_seen, which another block
    // updates at the same edge
    if (end_pending[ctx] != 0 || cycle - end_seen[ctx] < 4) return;
    if (end_valid && end_ctx == CTX_W'(ctx)) return;
    abandon_valid <= 1'b1;
    abandon_ctx   <= CTX_W'(ctx);
    if (trace) $display("%s: %0d abandon ctx %0d", NAME, cycle, ctx);
    abandon_victims.delete();
    foreach (victims[i]) begin
      if (int'(pw(victims[i], P_CTX)) == ctx && !mac_done[victims[i]]) begin
        requeue(victims[i]);
        abandon_victims.push_back(victims[i]);
      end
    end
    abandons++;
  endtask

  always @(posedge clk) begin
    int pick;
    bit handshake;
    handshake = disp_valid && disp_ready && rst_n;

    // A pulse that ended as the abandon arrived may still report
    if (abandon_valid && end_valid && end_ctx == abandon_ctx) begin
      foreach (abandon_victims[i]) slack[abandon_victims[i]]++;
    end
    abandon_valid <= 1'b0;

    if (handshake) begin
      if (trace) $display("%s: %0d dispatch pulse %0d ctx %0d", NAME, cycle, cur_pulse, disp.ctx);
      if (seg_owner[disp.seg] >= 0 && seg_owner[disp.seg] != cur_pulse
          && inflight[seg_owner[disp.seg]])
        $fatal(1, "%s: segment %0d reused while in flight", NAME, disp.seg);
      seg_owner[disp.seg] = cur_pulse;
      inflight[cur_pulse] = 1'b1;
      mac_done[cur_pulse] = 1'b0;
      disp_count[cur_pulse]++;
      if (!may_repeat[cur_pulse]) ctx_order[disp.ctx].push_back(cur_pulse);
      if (measure) measure_order.push_back(cur_pulse);
      disp_valid <= 1'b0;
    end

    if (running && rst_n && abandon_pct != 0 && !disp_valid && !abandon_valid && $urandom_range(
            999
        ) < abandon_pct) begin
      abandon_one();
    end else if (running && (!disp_valid || handshake)) begin
      pick = -1;
      while (redo_q.size() != 0 && pick < 0) begin
        pick = redo_q.pop_front();
        if (!queued[pick]) pick = -1;
        else queued[pick] = 1'b0;
      end
      if (pick < 0 && next_pulse < batch_end) begin
        if (gap_left > 0) begin
          gap_left--;
        end else begin
          pick = next_pulse;
          next_pulse++;
          if (next_pulse < batch_end) gap_left = int'(pw(next_pulse, P_GAP));
        end
      end
      if (pick >= 0) begin
        cur_pulse = pick;
        disp <= make_pulse(pick);
        disp_valid <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result checker
  // ---------------------------------------------------------------------------
  task automatic check_field(input int pulse, input string name, input longint seen,
                             input longint expected);
    checks++;
    if (seen != expected)
      fail($sformatf("pulse %0d %s: expected %0d, seen %0d", pulse, name, expected, seen));
  endtask

  always @(posedge clk) begin
    int pulse;
    int expected_lag;
    if (rst_n && res_valid) begin
      pulse = int'(res.seq[19:0]);
      results_seen++;
      if (trace) $display("%s: %0d result pulse %0d", NAME, cycle, pulse);
      last_progress = cycle;
      if (pulse >= num_pulses) begin
        fail($sformatf("result with unknown sequence number %h", res.seq));
      end else begin
        if (inflight[pulse]) begin
          inflight[pulse] = 1'b0;
          if (!may_repeat[pulse]) begin
            if (ctx_order[res.ctx].size() == 0 || ctx_order[res.ctx][0] != pulse)
              fail($sformatf("pulse %0d of context %0d out of order", pulse, res.ctx));
            else void'(ctx_order[res.ctx].pop_front());
          end
        end else if (slack[pulse] != 0) begin
          slack[pulse]--;
          queued[pulse] = 1'b0;
        end else begin
          fail($sformatf("result for pulse %0d that is not in flight", pulse));
        end
        res_count[pulse]++;

        // Header fields
        check_field(pulse, "TICKET", res.ticket, pw(pulse, P_TICKET) & 'hF);
        check_field(pulse, "CTX", res.ctx, pw(pulse, P_CTX));
        check_field(pulse, "SEG", res.seg, pw(pulse, P_SEG));
        check_field(pulse, "TS", longint'(res.timestamp), longint'({
                    pw(pulse, P_TS_HI), pw(pulse, P_TS_LO)}));
        check_field(pulse, "SEQ", res.seq, pw(pulse, P_SEQ));
        check_field(pulse, "GEN", res.gen, ew(pulse, E_GEN));
        check_field(pulse, "MODE", res.mode, pw(pulse, P_MODE));

        // Measurement
        expected_lag = int'(signed'(ew(pulse, E_LAG)));
        check_field(pulse, "VALID", res.valid, ew(pulse, E_VALID));
        check_field(pulse, "LAG", longint'($signed(res.lag)), expected_lag);
        check_field(pulse, "PHASE", res.phase, ew(pulse, E_PHASE));
        check_field(pulse, "RHO2", res.rho2, ew(pulse, E_RHO2));
        check_field(pulse, "RHO", res.rho, ew(pulse, E_RHO));
        check_field(pulse, "RHO_SIDE", res.rho_side, ew(pulse, E_RHO_SIDE));
        check_field(pulse, "EDGE", res.edge_hit, ew(pulse, E_EDGE));
        check_field(pulse, "PASS", res.pass, ew(pulse, E_PASS));

        // Drain
        if (measure_drain && last_token_cycle[pulse] != 0) begin
          int drain;
          drain = int'(cycle - last_token_cycle[pulse]);
          if (drain < drain_token_min) drain_token_min = drain;
          if (drain > drain_token_max) drain_token_max = drain;
          if (end_cycle[pulse] != 0) begin
            drain = int'(cycle - end_cycle[pulse]);
            if (drain < drain_mac_min) drain_mac_min = drain;
            if (drain > drain_mac_max) drain_mac_max = drain;
          end
        end
        last_token_cycle[pulse] = 0;
        end_cycle[pulse] = 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Token monitor on the normalizer inputs
  // ---------------------------------------------------------------------------
  logic suspended_q;
  int   slot_pulse  [NUM_SLOTS];

  always @(posedge clk) suspended_q <= rst_n && slot_busy[2];

  int slot_win_row[NUM_SLOTS];
  int slot_ref_beat[NUM_SLOTS];
  int slot_ref_phase[NUM_SLOTS];
  int unsigned slot_coarse_end[NUM_SLOTS];

  always @(posedge clk) begin
    int pulse;
    int tmpl;
    ccorr_t expected;
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) slot_pulse[s] = -1;
      for (int c = 0; c < NUM_CTX; c++) end_pending[c] = 0;
      end_fifo.delete();
      start_fifo.delete();
    end else begin
      if (begin_valid) begin
        if (trace)
          $display(
              "%s: %0d begin slot %0d pulse %0d", NAME, cycle, begin_tok.slot, begin_tok.seq[19:0]
          );
        pulse = int'(begin_tok.seq[19:0]);
        if (pulse >= num_pulses) begin
          fail($sformatf("begin token with unknown sequence number %h", begin_tok.seq));
          pulse = -1;
        end else begin
          check_field(pulse, "begin ticket", begin_tok.ticket, pw(pulse, P_TICKET));
          check_field(pulse, "begin ctx", begin_tok.ctx, pw(pulse, P_CTX));
          check_field(pulse, "begin seg", begin_tok.seg, pw(pulse, P_SEG));
          check_field(pulse, "begin mode", begin_tok.mode, pw(pulse, P_MODE));
          check_field(pulse, "begin span", begin_tok.span, pw(pulse, P_SPAN));
          check_field(pulse, "begin main_min", begin_tok.main_min, pw(pulse, P_MAIN_MIN));
          check_field(pulse, "begin side_max", begin_tok.side_max, pw(pulse, P_SIDE_MAX));
        end
        slot_pulse[begin_tok.slot] = pulse;
        slot_win_row[begin_tok.slot] = 0;
        slot_ref_beat[begin_tok.slot] = -1;
      end

      if (win_valid) begin
        pulse = slot_pulse[win_tok.slot];
        if (pulse < 0) begin
          fail($sformatf("window row on idle slot %0d", win_tok.slot));
        end else begin
          checks++;
          if (win_tok.data != row_beat(win_mem[pulse*WIN_SLOTS+slot_win_row[win_tok.slot]]))
            fail($sformatf("pulse %0d window row %0d differs", pulse, slot_win_row[win_tok.slot]));
          check_field(pulse, "window last", win_tok.last,
                      slot_win_row[win_tok.slot] == WIN_ROWS - 1);
          slot_win_row[win_tok.slot] = win_tok.last ? 0 : slot_win_row[win_tok.slot] + 1;
        end
      end

      if (ref_valid) begin
        pulse = slot_pulse[ref_tok.slot];
        if (pulse < 0) begin
          fail($sformatf("reference beat on idle slot %0d", ref_tok.slot));
        end else begin
          if (ref_tok.first) begin
            slot_ref_beat[ref_tok.slot]  = 0;
            slot_ref_phase[ref_tok.slot] = int'(ref_tok.phase);
          end
          if (slot_ref_beat[ref_tok.slot] < 0 || slot_ref_phase[ref_tok.slot] != ref_tok.phase) begin
            fail($sformatf(
                 "pulse %0d reference beat of phase %0d without first", pulse, ref_tok.phase));
          end else begin
            tmpl = int'(pw(pulse, P_TMPL));
            checks++;
            if (ref_tok.data != row_beat(
                    tmpl_mem[tmpl*TMPL_BEATS+ref_tok.phase*WIN_ROWS+slot_ref_beat[ref_tok.slot]]
                ))
              fail($sformatf(
                   "pulse %0d reference phase %0d beat %0d differs",
                   pulse,
                   ref_tok.phase,
                   slot_ref_beat[ref_tok.slot]
                   ));
            check_field(pulse, "reference last", ref_tok.last,
                        slot_ref_beat[ref_tok.slot] == WIN_ROWS - 1);
            slot_ref_beat[ref_tok.slot] = ref_tok.last ? -1 : slot_ref_beat[ref_tok.slot] + 1;
          end
        end
      end

      if (group_valid) begin
        pulse = slot_pulse[group_tok.slot];
        if (pulse < 0) begin
          fail($sformatf("group on idle slot %0d", group_tok.slot));
        end else begin
          tmpl = int'(pw(pulse, P_TMPL));
          if (pw(pulse, P_MODE) == 0 || group_tok.pass == PASS_MAIN) begin
            checks++;
            if (group_tok.pass != PASS_MAIN
                || !(group_tok.lag_start inside {-32, -16, 0, 16})
                || (pw(
                    pulse, P_MODE
                ) != 0 && group_tok.phase != 0))
              fail($sformatf(
                   "pulse %0d group pass %0d phase %0d lag %0d not in the plan",
                   pulse,
                   group_tok.pass,
                   group_tok.phase,
                   group_tok.lag_start
                   ));
          end else begin
            check_field(pulse, "fine group lag", longint'($signed(group_tok.lag_start)), fine_start(
                        int'(signed'(ew(pulse, E_LC)))));
          end
          for (int i = 0; i < GROUP_LAGS; i++) begin
            expected = corr_ref(pulse, tmpl, int'(group_tok.phase), int'(group_tok.lag_start) + i);
            checks++;
            if (group_tok.corr[i] != expected)
              fail($sformatf(
                   "pulse %0d C(%0d, %0d): expected (%0d, %0d), seen (%0d, %0d)",
                   pulse,
                   int'(group_tok.lag_start) + i,
                   group_tok.phase,
                   expected.re,
                   expected.im,
                   group_tok.corr[i].re,
                   group_tok.corr[i].im
                   ));
          end

          // Coarse to fine turnaround
          if (pw(pulse, P_MODE) != 0 && group_tok.pass == PASS_MAIN && group_tok.last_of_phase)
            slot_coarse_end[group_tok.slot] = cycle;
          if (pw(
                  pulse, P_MODE
              ) != 0 && group_tok.pass == PASS_FINE && group_tok.first_of_phase &&
                  group_tok.phase == 0 && measure && slot_coarse_end[group_tok.slot] != 0) begin
            int turnaround;
            turnaround = int'(cycle - slot_coarse_end[group_tok.slot]) - (WIN_ROWS - 1);
            if (turnaround < tcf_min) tcf_min = turnaround;
            if (turnaround > tcf_max) tcf_max = turnaround;
            slot_coarse_end[group_tok.slot] = 0;
          end

          if (group_tok.last_of_pulse) begin
            mac_done[pulse] = 1'b1;
            if (end_pending[pw(pulse, P_CTX)] != 0) end_pending[pw(pulse, P_CTX)]--;
            last_token_cycle[pulse] = cycle;
            if (end_fifo.size() != 0) end_cycle[pulse] = end_fifo.pop_front();
          end
        end
      end

      if (norm_abandon_valid) begin
        if (trace)
          $display(
              "%s: %0d norm abandon slot %0d pulse %0d",
              NAME,
              cycle,
              norm_abandon_slot,
              slot_pulse[norm_abandon_slot]
          );
        slot_pulse[norm_abandon_slot] = -1;
      end

      if (lc_valid) begin
        pulse = slot_pulse[lc_slot];
        if (pulse < 0) fail($sformatf("coarse peak on idle slot %0d", lc_slot));
        else
          check_field(pulse, "coarse peak", longint'($signed(lc)), int'(signed'(ew(pulse, E_LC))));
      end

      if (slot_busy[2] && !suspended_q) suspensions++;
      if (rd_valid && rd_ready && (!frac_run_valid || rd.slot != frac_run_slot)) switch_reads++;

      if (end_valid) begin
        if (trace) $display("%s: %0d end ctx %0d", NAME, cycle, end_ctx);
        end_pending[end_ctx]++;
        end_seen[end_ctx] = cycle;
      end

      // Pulse occupancy in the measurement batch
      if (end_valid && measure_drain) end_fifo.push_back(cycle);
      if (start_valid && measure) start_fifo.push_back(cycle);
      if (end_valid && measure && start_fifo.size() != 0 && measure_order.size() != 0) begin
        int length;
        length = int'(cycle - start_fifo.pop_front()) + 1;
        pulse  = measure_order.pop_front();
        check_field(pulse, "end context", end_ctx, pw(pulse, P_CTX));
        if (pw(pulse, P_MODE) == 0) begin
          if (length < exh_cycles_min) exh_cycles_min = length;
          if (length > exh_cycles_max) exh_cycles_max = length;
        end else begin
          if (length < cf_cycles_min) cf_cycles_min = length;
          if (length > cf_cycles_max) cf_cycles_max = length;
        end
      end
    end
  end

  // Samples keep bits 11:0 and 27:16 of their 32-bit slot
  function automatic beat_t row_beat(row_t row);
    beat_t beat;
    for (int s = 0; s < LANES; s++) beat[s] = csample_t'({row[32*s+16+:12], row[32*s+:12]});
    return beat;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset behaviour
  // ---------------------------------------------------------------------------
  logic rst_seen = 1'b0;
  bit   reset_flagged;

  always @(posedge clk) begin
    rst_seen <= !rst_n;
    if (rst_n) reset_flagged = 1'b0;
    if (!rst_n && rst_seen && !reset_flagged) begin
      if (disp_ready || res_valid || rd_valid || ld_valid || begin_valid || win_valid
          || ref_valid || group_valid || lc_valid || start_valid || end_valid || occ_valid
          || frac_err_valid) begin
        reset_flagged = 1'b1;
        fail($sformatf(
             "active during reset: disp_ready %b res %b rd %b ld %b tokens %b%b%b%b lc %b events %b%b%b%b",
             disp_ready,
             res_valid,
             rd_valid,
             ld_valid,
             begin_valid,
             win_valid,
             ref_valid,
             group_valid,
             lc_valid,
             start_valid,
             end_valid,
             occ_valid,
             frac_err_valid
             ));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic load_batch(input int index);
    int base;
    batch = index;
    batch_first = int'(bw(index, B_FIRST));
    batch_end = batch_first + int'(bw(index, B_COUNT));
    lat_min = int'(bw(index, B_LAT_MIN));
    lat_max = int'(bw(index, B_LAT_MAX));
    ready_pct = int'(bw(index, B_READY));
    abandon_pct = int'(bw(index, B_ABANDON));
    measure = bw(index, B_MEASURE) != 0;
    measure_drain = abandon_pct == 0 && bw(index, B_RESET_AT) == 0;
    reset_cycle = bw(index, B_RESET_AT);
    for (int c = 0; c < NUM_CTX; c++) begin
      base = (index * NUM_CTX + c) * CTX_WORDS;
      ctx_tmpl[c] = int'(ctx_mem[base+C_TMPL]);
      ctx_gen[c] = gen_t'(ctx_mem[base+C_GEN]);
      ctx_base[c] = line_addr_t'((tmpl_area + 64'(ctx_tmpl[c]) * 64'(TMPL_BYTES)) >> 6);
    end
    next_pulse = batch_first;
    gap_left   = 0;
    end_fifo.delete();
    start_fifo.delete();
    measure_order.delete();
  endtask

  initial begin
    trace = $test$plusargs("trace");
    $readmemh("cfg.hex", cfg_mem);
    $readmemh("pulse.hex", pulse_mem);
    $readmemh("expect.hex", exp_mem);
    $readmemh("batch.hex", batch_mem);
    $readmemh("ctxcfg.hex", ctx_mem);
    $readmemh("win.hex", win_mem);
    $readmemh("tmpl.hex", tmpl_mem);
    num_pulses  = int'(cfg_mem[0]);
    num_batches = int'(cfg_mem[1]);
    tmpl_area   = {cfg_mem[7], cfg_mem[6]};
    if (cfg_mem[3] != WIN_LEN || cfg_mem[4] != NUM_PHASES)
      $fatal(
          1,
          "%s: cases are for W=%0d P=%0d, build has W=%0d P=%0d",
          NAME,
          cfg_mem[3],
          cfg_mem[4],
          WIN_LEN,
          NUM_PHASES
      );

    for (int p = 0; p < MAX_PULSES; p++) begin
      disp_count[p] = 0;
      res_count[p] = 0;
      inflight[p] = 1'b0;
      queued[p] = 1'b0;
      may_repeat[p] = 1'b0;
      mac_done[p] = 1'b0;
      slack[p] = 0;
      last_token_cycle[p] = 0;
      end_cycle[p] = 0;
    end
    for (int s = 0; s < NUM_SEG; s++) seg_owner[s] = -1;
    for (int c = 0; c < NUM_CTX; c++) begin
      end_pending[c] = 0;
      end_seen[c] = 0;
    end
    running = 1'b0;
    disp_valid = 1'b0;
    disp = '0;
    abandon_valid = 1'b0;
    abandon_ctx = '0;
    lat_min = 1;
    lat_max = 1;
    ready_pct = 100;
    load_batch(0);

    // The sequence runs at the falling edge, where it cannot race the rising
    // edge at which the design and the stand-ins sample. The reset changes
    // only after the next rising edge, so it is written with an
    // intra-assignment event control.
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n <= @(posedge clk) 1'b1;

    for (int b = 0; b < num_batches; b++) begin
      load_batch(b);
      batch_start = cycle;
      last_progress = cycle;
      running = 1'b1;
      while (!batch_idle()) begin
        @(negedge clk);
        if (reset_cycle != 0 && cycle == batch_start + reset_cycle) begin
          rst_n <= @(posedge clk) 1'b0;
          resets++;
          repeat (RESET_CYCLES) @(negedge clk);
          for (int p = batch_first; p < batch_end; p++) begin
            slack[p] = 0;
            if (inflight[p]) begin
              inflight[p] = 1'b0;
              queued[p]   = 1'b1;
              redo_q.push_back(p);
            end
          end
          for (int c = 0; c < NUM_CTX; c++) ctx_order[c].delete();
          rst_n <= @(posedge clk) 1'b1;
          last_progress = cycle;
        end
        if (cycle - last_progress > STALL_LIMIT)
          $fatal(1, "%s: no result for %0d cycles in batch %0d", NAME, STALL_LIMIT, b);
      end
      running = 1'b0;
      repeat (SETTLE_CYCLES) @(negedge clk);
      $display("%s: batch %0d done at cycle %0d, %0d results, slots busy %b", NAME, b, cycle,
               results_seen, slot_busy);
    end

    // Every pulse measured
    for (int p = 0; p < num_pulses; p++) begin
      checks++;
      if (res_count[p] == 0) fail($sformatf("pulse %0d produced no result", p));
      else if (res_count[p] > 1 + slack[p] && !may_repeat[p])
        fail($sformatf("pulse %0d produced %0d results", p, res_count[p]));
    end

    $display("%s: %0d results, %0d dispatches, %0d suspensions, %0d switch reads", NAME,
             results_seen, disp_count.sum(), suspensions, switch_reads);
    $display("%s: %0d abandons, %0d resets in traffic", NAME, abandons, resets);
    checks += 3;
    if (suspensions == 0) fail("no pulse was suspended");
    if (abandons == 0) fail("no pulse was abandoned");
    if (resets == 0) fail("no reset in traffic");

    // Latencies
    $display("%s: drain from last group token to result: %0d to %0d cycles", NAME, drain_token_min,
             drain_token_max);
    $display("%s: drain from last MAC cycle to result: %0d to %0d cycles", NAME, drain_mac_min,
             drain_mac_max);
    $display("%s: exhaustive pulse %0d to %0d cycles (W_EXH %0d)", NAME, exh_cycles_min,
             exh_cycles_max, PULSE_WORK_EXH);
    $display("%s: coarse-fine pulse %0d to %0d cycles (W_CF %0d)", NAME, cf_cycles_min,
             cf_cycles_max, PULSE_WORK_CF);
    $display("%s: coarse to fine turnaround %0d to %0d cycles (T_CF %0d)", NAME, tcf_min, tcf_max,
             T_CF);
    checks += 4;
    if (drain_mac_max + 2 > DRAIN_MAX) fail("drain exceeds the specified limit");
    if (exh_cycles_max != PULSE_WORK_EXH || exh_cycles_min != PULSE_WORK_EXH)
      fail("exhaustive pulse length differs from W_EXH");
    if (cf_cycles_max > PULSE_WORK_CF) fail("coarse-fine pulse longer than W_CF");
    if (tcf_max > T_CF) fail("coarse to fine turnaround longer than T_CF");

    $display("%s: %0d passed, %0d failed", NAME, checks - errors, errors);
    if (errors != 0) $fatal(1, "%s: %0d checks failed", NAME, errors);
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "%s: watchdog expired at cycle %0d", NAME, cycle);
  end

endmodule
