// =============================================================================
// saw_ctx_context.sv : job slots, claim FIFO and watchdog of one context
// =============================================================================

module saw_ctx_context
  import saw_pkg::*;
  import saw_ctx_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [CTX_W-1:0] i_ctx,
    input logic [     31:0] i_cycle,

    // Site state
    input logic i_site_down,
    input logic i_site_reset,

    // Acceptance and claims
    input  logic    i_accept,
    input  job_t    i_accept_job,
    input  logic    i_commit,
    input  seg_id_t i_commit_seg,
    output logic    o_claim,

    // Dispatch
    output logic   o_ready,
    output logic   o_rt,
    output logic   o_last,
    output logic   o_need_credit,
    output logic   o_pulse_records,
    output pulse_t o_pulse,
    input  logic   i_dispatch,

    // Record queue reservation
    output logic [CLAIM_CNT_W-1:0] o_records_owed,

    // Abandon, demotion and abort
    input  logic i_rewind,
    input  logic i_withdraw,
    input  logic i_demote,
    input  logic i_poison,
    output logic o_abandon_req,
    input  logic i_abandon_grant,

    // Results
    input  logic       i_retire,
    input  logic       i_retire_count,
    input  logic       i_retire_valid,
    input  logic       i_retire_pass,
    input  logic       i_close_job,
    output job_t       o_job,
    output ctx_state_e o_state,
    output seg_id_t    o_head_seg,
    output ticket_t    o_head_ticket,
    output logic       o_head_reserved,
    output logic       o_head_dispatched,

    // Releases, maintenance and abort records
    output logic        o_release_req,
    input  logic        i_release_grant,
    output logic        o_inval_req,
    input  logic        i_inval_grant,
    output logic        o_record_req,
    output job_status_e o_record_status,
    input  logic        i_record_grant,

    // Touches and warmth
    input  gen_t       i_gen,
    output logic       o_touch_req,
    input  logic       i_touch_grant,
    input  line_addr_t i_touch_base,
    input  logic       i_touch_done,
    input  logic       i_touch_full,
    input  gen_t       i_touch_gen,
    output logic       o_touch_open,
    output logic       o_warm,

    // Status
    output logic        o_slot_free,
    output logic        o_job_active,
    output logic        o_job_pending,
    output logic [15:0] o_overrun_count,
    output logic        o_job_end,
    output logic        o_err_timeout,
    output logic        o_err_poison,
    output logic        o_down,
    output logic        o_overrun
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  job_t                             job_r              [          2];
  job_t                             job_nxt            [          2];
  logic                             active_r;
  logic                             active_nxt;
  ctx_state_e                       state_r;
  ctx_state_e                       state_nxt;
  job_status_e                      status_r;
  job_status_e                      status_nxt;
  logic                             abandon_req_r;
  logic                             abandon_req_nxt;
  logic        [       FLUSH_W-1:0] drain_r;
  logic        [       FLUSH_W-1:0] drain_nxt;
  logic        [WATCHDOG_CNT_W-1:0] watchdog_r;
  logic        [WATCHDOG_CNT_W-1:0] watchdog_nxt;
  logic                             touch_req_r;
  logic                             touch_req_nxt;
  logic                             touch_open_r;
  logic                             touch_open_nxt;
  logic                             touch_live_r;
  logic                             touch_live_nxt;
  logic                             warm_r;
  logic                             warm_nxt;
  line_addr_t                       warm_base_r;
  line_addr_t                       warm_base_nxt;
  gen_t                             warm_gen_r;
  gen_t                             warm_gen_nxt;
  gen_t                             gen_seen_r;
  logic                             inval_req_r;
  logic                             inval_req_nxt;
  logic                             record_req_r;
  logic                             record_req_nxt;
  logic        [              15:0] overrun_count_r;
  logic        [              15:0] overrun_count_nxt;
  logic                             job_end_r;
  logic                             job_end_nxt;
  logic                             err_timeout_r;
  logic                             err_timeout_nxt;
  logic                             err_poison_r;
  logic                             err_poison_nxt;
  logic                             ready_r;
  logic                             ready_nxt;
  logic                             last_r;
  logic                             last_nxt;
  offer_t                           offer_r;
  offer_t                           offer_nxt;

  // Claim FIFO: pointers in flops, entries written at push and dispatch
  seg_id_t                          fifo_seg_r         [CLAIM_DEPTH];
  logic                             fifo_job_r         [CLAIM_DEPTH];
  logic                             fifo_reserved_r    [CLAIM_DEPTH];
  logic        [   CLAIM_PTR_W-1:0] head_r;
  logic        [   CLAIM_PTR_W-1:0] head_nxt;
  logic        [   CLAIM_PTR_W-1:0] dispatch_r;
  logic        [   CLAIM_PTR_W-1:0] dispatch_nxt;
  logic        [   CLAIM_PTR_W-1:0] tail_r;
  logic        [   CLAIM_PTR_W-1:0] tail_nxt;
  logic        [   CLAIM_CNT_W-1:0] count_r;
  logic        [   CLAIM_CNT_W-1:0] count_nxt;
  logic        [   CLAIM_CNT_W-1:0] dispatched_r;
  logic        [   CLAIM_CNT_W-1:0] dispatched_nxt;
  logic        [      PCOUNT_W-1:0] dispatch_index_r;
  logic        [      PCOUNT_W-1:0] dispatch_index_nxt;

  job_t                             active_job;
  logic                             pending_valid;
  logic        [      PCOUNT_W-1:0] pending_claimed;
  logic        [      PCOUNT_W-1:0] pending_pulses;
  logic        [        WDOG_W-1:0] pending_watchdog;
  logic                             up;
  logic                             running;
  logic                             active_claims;
  logic                             pending_claims;
  logic                             claim_slot;
  logic                             claim_want;
  logic                             push;
  logic                             watchdog_on;
  logic                             watchdog_expire;
  logic                             drained;
  logic                             release_more;
  logic                             cold_now;
  logic                             touch_ok;
  logic                             touch_warms;
  logic                             warm_now;
  logic                             touch_need;

  assign active_job = job_r[active_r];
  assign pending_valid = job_r[~active_r].valid;
  assign pending_claimed = job_r[~active_r].claimed;
  assign pending_pulses = job_r[~active_r].pulses;
  assign pending_watchdog = job_r[~active_r].watchdog;
  assign up = (state_r != CTX_DOWN_DRAIN) && (state_r != CTX_DOWN);
  assign running = (state_r == CTX_RUN) || (state_r == CTX_REWIND);
  assign drained = !abandon_req_r && (drain_r == '0);

  // ---------------------------------------------------------------------------
  // Claiming job
  // ---------------------------------------------------------------------------
  // The pending job claims once the active job holds its count or has stopped
  // claiming because it is being aborted.
  assign active_claims = active_job.valid && running && (active_job.claimed != active_job.pulses);
  assign pending_claims = pending_valid && (pending_claimed != pending_pulses) && !active_claims;
  assign claim_slot = active_claims ? active_r : ~active_r;
  assign claim_want = up && !i_site_down && (active_claims || pending_claims);
  assign o_claim = claim_want && (count_r != CLAIM_CNT_W'(CLAIM_DEPTH));
  assign push = i_commit && o_claim;

  // ---------------------------------------------------------------------------
  // Warmth
  // ---------------------------------------------------------------------------
  // The context goes cold in the cycle that shows a new generation, a poisoned
  // fill or its site going down. A touch warms it in the cycle after its done
  // strobe, only if nothing made it cold since the touch was granted.
  assign cold_now = (i_gen != gen_seen_r) || i_poison || i_site_down;
  assign touch_ok = i_touch_done && i_touch_full && touch_live_r && (i_touch_gen == i_gen);
  assign touch_warms = touch_ok && !cold_now;
  assign warm_now = (warm_r && !cold_now) || touch_warms;

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  // Only warm cycles count, so a job never times out waiting for its touch.
  assign watchdog_on = active_job.valid && running && (active_job.watchdog != '0);
  assign watchdog_expire = watchdog_on && warm_now && (watchdog_r == WATCHDOG_CNT_W'(1));

  assign release_more = (count_r != '0) && (fifo_job_r[head_r] == active_r);

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_comb begin
    job_nxt            = job_r;
    active_nxt         = active_r;
    state_nxt          = state_r;
    status_nxt         = status_r;
    abandon_req_nxt    = abandon_req_r;
    drain_nxt          = drain_r;
    watchdog_nxt       = watchdog_r;
    touch_open_nxt     = touch_open_r;
    touch_live_nxt     = touch_live_r && !cold_now;
    warm_nxt           = warm_now;
    warm_base_nxt      = warm_base_r;
    warm_gen_nxt       = warm_gen_r;
    inval_req_nxt      = inval_req_r;
    record_req_nxt     = record_req_r;
    overrun_count_nxt  = overrun_count_r;
    job_end_nxt        = 1'b0;
    err_timeout_nxt    = 1'b0;
    err_poison_nxt     = 1'b0;
    head_nxt           = head_r;
    dispatch_nxt       = dispatch_r;
    tail_nxt           = tail_r;
    count_nxt          = count_r;
    dispatched_nxt     = dispatched_r;
    dispatch_index_nxt = dispatch_index_r;

    // Watchdog count
    if (watchdog_on && warm_now && (watchdog_r != '0)) begin
      watchdog_nxt = watchdog_r - 1'b1;
    end

    // Touch grant covers the jobs waiting for one
    if (i_touch_grant) begin
      touch_open_nxt = 1'b1;
      touch_live_nxt = 1'b1;
      for (int j = 0; j < 2; j++) begin
        if (job_r[j].valid && job_r[j].touch_due) begin
          job_nxt[j].touch_sent = 1'b1;
        end
      end
    end

    // Touch answered
    if (i_touch_done) begin
      touch_open_nxt = 1'b0;
      for (int j = 0; j < 2; j++) begin
        job_nxt[j].touch_sent = 1'b0;
        if (touch_warms && job_r[j].touch_sent) begin
          job_nxt[j].touch_due = 1'b0;
        end
      end
    end
    if (touch_warms) begin
      warm_base_nxt = i_touch_base;
      warm_gen_nxt  = i_touch_gen;
    end

    // Window claim or overrun
    if (i_commit && claim_want) begin
      if (push) begin
        tail_nxt                    = tail_r + 1'b1;
        count_nxt                   = count_nxt + 1'b1;
        job_nxt[claim_slot].claimed = job_r[claim_slot].claimed + 1'b1;
      end else begin
        job_nxt[claim_slot].report.overruns       = sat_inc16(job_r[claim_slot].report.overruns);
        job_nxt[claim_slot].report.window_skipped = 1'b1;
        overrun_count_nxt                         = sat_inc16(overrun_count_r);
      end
    end

    // Dispatch
    if (i_dispatch) begin
      dispatch_nxt       = dispatch_r + 1'b1;
      dispatched_nxt     = dispatched_nxt + 1'b1;
      dispatch_index_nxt = dispatch_index_r + 1'b1;
    end

    // A withdrawn pulse is the newest one dispatched, so the dispatch pointer
    // steps back onto its claim and its record reservation stays with it. A
    // context that went down meanwhile has cleared its pointers already.
    if (i_withdraw && up) begin
      dispatch_nxt       = dispatch_nxt - 1'b1;
      dispatched_nxt     = dispatched_nxt - 1'b1;
      dispatch_index_nxt = dispatch_index_nxt - 1'b1;
    end

    // Result retires the head entry
    if (i_retire) begin
      head_nxt = head_r + 1'b1;
      count_nxt = count_nxt - 1'b1;
      dispatched_nxt = dispatched_nxt - 1'b1;
      if (i_retire_count) begin
        job_nxt[active_r].report.done = active_job.report.done + 1'b1;
        if (!i_retire_valid) begin
          job_nxt[active_r].report.invalid = active_job.report.invalid + 1'b1;
        end else if (i_retire_pass) begin
          job_nxt[active_r].report.passed = active_job.report.passed + 1'b1;
        end else begin
          job_nxt[active_r].report.failed = active_job.report.failed + 1'b1;
        end
      end
    end

    // Release of an aborted job's claim
    if (i_release_grant) begin
      head_nxt = head_r + 1'b1;
      count_nxt = count_nxt - 1'b1;
      dispatch_nxt = head_r + 1'b1;
    end

    // Demotion
    if (i_demote && active_job.valid && active_job.rt_live) begin
      job_nxt[active_r].rt_live    = 1'b0;
      job_nxt[active_r].report.rt_overrun = 1'b1;
    end

    // Abandon handshake and drain count
    if (i_abandon_grant) begin
      abandon_req_nxt = 1'b0;
      drain_nxt       = FLUSH_W'(FLUSH_WAIT);
    end else if (drain_r != '0) begin
      drain_nxt = drain_r - 1'b1;
    end

    if (i_inval_grant) begin
      inval_req_nxt = 1'b0;
    end
    if (i_record_grant) begin
      record_req_nxt = 1'b0;
    end

    // Job flow
    case (state_r)
      CTX_RUN: begin
        if (i_rewind && active_job.valid) begin
          state_nxt       = CTX_REWIND;
          abandon_req_nxt = 1'b1;
        end
      end
      CTX_REWIND: begin
        if (drained) begin
          state_nxt          = CTX_RUN;
          dispatch_nxt       = head_nxt;
          dispatched_nxt     = '0;
          dispatch_index_nxt = job_nxt[active_r].report.done;
        end
      end
      CTX_ABORT_DRAIN: begin
        if (drained) begin
          state_nxt = CTX_ABORT_RELEASE;
          dispatch_nxt = head_nxt;
          dispatched_nxt = '0;
        end
      end
      CTX_ABORT_RELEASE: begin
        if (!release_more) begin
          state_nxt      = CTX_ABORT_CLOSE;
          inval_req_nxt  = (status_r == JOB_POISONED);
          record_req_nxt = 1'b1;
        end
      end
      CTX_ABORT_CLOSE: begin
        if (!record_req_r) begin
          state_nxt = CTX_RUN;
        end
      end
      CTX_DOWN_DRAIN: begin
        if (drained) begin
          state_nxt = CTX_DOWN;
        end
      end
      CTX_DOWN: begin
        if (!i_site_down) begin
          state_nxt = CTX_RUN;
        end
      end
      default: state_nxt = CTX_RUN;
    endcase

    // Job completion, then promotion of the pending job
    if ((i_retire && i_close_job) || ((state_r == CTX_ABORT_CLOSE) && !record_req_r)) begin
      job_nxt[active_r].valid = 1'b0;
      job_end_nxt             = 1'b1;
      dispatch_index_nxt      = '0;
      if (pending_valid) begin
        active_nxt   = ~active_r;
        watchdog_nxt = {pending_watchdog, {(WATCHDOG_CNT_W - WDOG_W) {1'b0}}};
      end
    end

    // Abort on watchdog expiry or poisoned fill
    if ((watchdog_expire || i_poison) && active_job.valid && running && !(i_retire && i_close_job)) begin
      state_nxt       = CTX_ABORT_DRAIN;
      status_nxt      = watchdog_expire ? JOB_TIMEOUT : JOB_POISONED;
      abandon_req_nxt = 1'b1;
      drain_nxt       = '0;
      err_timeout_nxt = watchdog_expire;
      err_poison_nxt  = !watchdog_expire;
    end

    // Acceptance into the active slot if free, else the pending slot
    if (i_accept) begin
      if (!job_nxt[active_nxt].valid) begin
        job_nxt[active_nxt] = i_accept_job;
        watchdog_nxt        = {i_accept_job.watchdog, {(WATCHDOG_CNT_W - WDOG_W) {1'b0}}};
        dispatch_index_nxt  = '0;
      end else begin
        job_nxt[~active_nxt] = i_accept_job;
      end
    end

    // Site reset or halt drops everything without records or releases
    if (i_site_down && up) begin
      job_nxt[0].valid   = 1'b0;
      job_nxt[1].valid   = 1'b0;
      state_nxt          = CTX_DOWN_DRAIN;
      abandon_req_nxt    = 1'b1;
      drain_nxt          = '0;
      inval_req_nxt      = 1'b0;
      record_req_nxt     = 1'b0;
      job_end_nxt        = 1'b1;
      head_nxt           = '0;
      dispatch_nxt       = '0;
      tail_nxt           = '0;
      count_nxt          = '0;
      dispatched_nxt     = '0;
      dispatch_index_nxt = '0;
    end
    if (i_site_down && i_site_reset) begin
      overrun_count_nxt = '0;
    end

    // Ready stamp, once a job has a window, a warm context and its touch.
    // An aborting job keeps the stamp it has.
    for (int j = 0; j < 2; j++) begin
      if (job_nxt[j].valid && !job_nxt[j].ready && (job_nxt[j].claimed != '0) && warm_now &&
          !job_nxt[j].touch_due && ((1'(j) != active_r) || running)) begin
        job_nxt[j].ready              = 1'b1;
        job_nxt[j].report.ready_cycle = i_cycle;
      end
    end

    // Touch wanted by a cold context with an active job, or by a real-time
    // job accepted since the last touch. A pending invalidate goes first.
    touch_need = 1'b0;
    for (int j = 0; j < 2; j++) begin
      touch_need = touch_need ||
          (job_nxt[j].valid && job_nxt[j].touch_due && !job_nxt[j].touch_sent);
    end
    touch_need = touch_need || !warm_now;
    touch_req_nxt = touch_need && job_nxt[active_nxt].valid && !touch_open_nxt &&
                    !inval_req_nxt && !i_site_down &&
                    ((state_nxt == CTX_RUN) || (state_nxt == CTX_REWIND));

    // Dispatch view for the scheduler, from the next state
    ready_nxt = (state_nxt == CTX_RUN) && job_nxt[active_nxt].valid &&
                (dispatch_index_nxt != job_nxt[active_nxt].claimed) && warm_now &&
                !job_nxt[active_nxt].touch_due;
    last_nxt = (dispatch_index_nxt + 1'b1) == job_nxt[active_nxt].pulses;

    // Offer copy of the active job
    offer_nxt.rt = job_nxt[active_nxt].valid && job_nxt[active_nxt].rt_live;
    offer_nxt.pulse_records = job_nxt[active_nxt].pulse_records;
    offer_nxt.mode = job_nxt[active_nxt].mode;
    offer_nxt.span = job_nxt[active_nxt].span;
    offer_nxt.main_min = job_nxt[active_nxt].main_min;
    offer_nxt.side_max = job_nxt[active_nxt].side_max;
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < 2; j++) begin
        job_r[j].valid         <= 1'b0;
        job_r[j].pulse_records <= 1'b0;
        job_r[j].rt_live       <= 1'b0;
        job_r[j].mode          <= MODE_EXHAUSTIVE;
      end
      active_r         <= 1'b0;
      state_r          <= CTX_RUN;
      status_r         <= JOB_OK;
      abandon_req_r    <= 1'b0;
      drain_r          <= '0;
      watchdog_r       <= '0;
      touch_req_r      <= 1'b0;
      touch_open_r     <= 1'b0;
      touch_live_r     <= 1'b0;
      warm_r           <= 1'b0;
      gen_seen_r       <= '0;
      inval_req_r      <= 1'b0;
      record_req_r     <= 1'b0;
      overrun_count_r  <= '0;
      job_end_r        <= 1'b0;
      err_timeout_r    <= 1'b0;
      err_poison_r     <= 1'b0;
      ready_r          <= 1'b0;
      last_r           <= 1'b0;
      offer_r          <= '{mode: MODE_EXHAUSTIVE, default: '0};
      head_r           <= '0;
      dispatch_r       <= '0;
      tail_r           <= '0;
      count_r          <= '0;
      dispatched_r     <= '0;
      dispatch_index_r <= '0;
    end else begin
      job_r            <= job_nxt;
      active_r         <= active_nxt;
      state_r          <= state_nxt;
      status_r         <= status_nxt;
      abandon_req_r    <= abandon_req_nxt;
      drain_r          <= drain_nxt;
      watchdog_r       <= watchdog_nxt;
      touch_req_r      <= touch_req_nxt;
      touch_open_r     <= touch_open_nxt;
      touch_live_r     <= touch_live_nxt;
      warm_r           <= warm_nxt;
      gen_seen_r       <= i_gen;
      inval_req_r      <= inval_req_nxt;
      record_req_r     <= record_req_nxt;
      overrun_count_r  <= overrun_count_nxt;
      job_end_r        <= job_end_nxt;
      err_timeout_r    <= err_timeout_nxt;
      err_poison_r     <= err_poison_nxt;
      ready_r          <= ready_nxt;
      last_r           <= last_nxt;
      offer_r          <= offer_nxt;
      head_r           <= head_nxt;
      dispatch_r       <= dispatch_nxt;
      tail_r           <= tail_nxt;
      count_r          <= count_nxt;
      dispatched_r     <= dispatched_nxt;
      dispatch_index_r <= dispatch_index_nxt;
    end
  end

  // The base and generation are read only while the context is warm
  always_ff @(posedge i_clk) begin
    warm_base_r <= warm_base_nxt;
    warm_gen_r  <= warm_gen_nxt;
  end

  // Entries are read only between push and retire
  always_ff @(posedge i_clk) begin
    if (push) begin
      fifo_seg_r[tail_r] <= i_commit_seg;
      fifo_job_r[tail_r] <= claim_slot;
    end
  end

  // The reserved bits reach the credit request unqualified, so they are reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < CLAIM_DEPTH; e++) begin
        fifo_reserved_r[e] <= 1'b0;
      end
    end else begin
      if (push) begin
        fifo_reserved_r[tail_r] <= 1'b0;
      end
      if (i_dispatch && offer_r.pulse_records) begin
        fifo_reserved_r[dispatch_r] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    o_pulse           = '0;
    o_pulse.ticket    = ticket_t'(dispatch_r);
    o_pulse.ctx       = i_ctx;
    o_pulse.site      = ctx_site(i_ctx);
    o_pulse.seg       = fifo_seg_r[dispatch_r];
    o_pulse.mode      = offer_r.mode;
    o_pulse.rt        = 1'b0;
    o_pulse.span      = offer_r.span;
    o_pulse.main_min  = offer_r.main_min;
    o_pulse.side_max  = offer_r.side_max;
    o_pulse.tmpl_base = warm_base_r;
    o_pulse.gen       = warm_gen_r;
  end

  assign o_ready = ready_r;
  assign o_rt = offer_r.rt;
  assign o_last = last_r;
  assign o_need_credit = offer_r.pulse_records && !fifo_reserved_r[dispatch_r];
  assign o_pulse_records = offer_r.pulse_records;

  // Records owed by dispatched pulses, one per pulse record and one for the
  // job record once the last pulse is out
  always_comb begin
    o_records_owed = '0;
    if (active_job.pulse_records) begin
      o_records_owed = dispatched_r;
    end
    if ((dispatched_r != '0) && (dispatch_index_r == active_job.pulses)) begin
      o_records_owed = o_records_owed + 1'b1;
    end
  end

  assign o_job = active_job;
  assign o_state = state_r;
  assign o_head_seg = fifo_seg_r[head_r];
  assign o_head_ticket = ticket_t'(head_r);
  assign o_head_reserved = fifo_reserved_r[head_r];
  assign o_head_dispatched = (dispatched_r != '0);
  assign o_abandon_req = abandon_req_r;
  assign o_release_req = (state_r == CTX_ABORT_RELEASE) && release_more;
  assign o_inval_req = inval_req_r;
  assign o_touch_req = touch_req_r;
  assign o_touch_open = touch_open_r;
  assign o_warm = warm_r;
  assign o_record_req = record_req_r;
  assign o_record_status = status_r;
  assign o_slot_free = up && !(job_r[0].valid && job_r[1].valid);
  assign o_job_active = active_job.valid;
  assign o_job_pending = pending_valid;
  assign o_overrun_count = overrun_count_r;
  assign o_job_end = job_end_r;
  assign o_err_timeout = err_timeout_r;
  assign o_err_poison = err_poison_r;
  assign o_down = (state_r == CTX_DOWN);
  assign o_overrun = i_commit && claim_want && !push;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CLAIM_CNT_W'(CLAIM_DEPTH));

  a_dispatched_within_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dispatched_r <= count_r);

  a_dispatch_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dispatch |-> ready_r);

  a_withdraw_dispatched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_withdraw && up |-> (dispatched_r != '0) && !i_dispatch);

  a_retire_dispatched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> dispatched_r != '0);

  a_release_only_aborting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_release_grant |-> o_release_req && !i_retire);

  a_accept_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> o_slot_free);

  a_dispatch_index_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   active_job.valid |-> dispatch_index_r <= active_job.claimed);

  a_claims_bound_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_r[0].valid |-> job_r[0].claimed <= job_r[0].pulses);

  a_claims_bound_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_r[1].valid |-> job_r[1].claimed <= job_r[1].pulses);

  a_pending_has_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_valid |-> active_job.valid);

  a_abandon_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abandon_grant |-> abandon_req_r);

  a_record_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record_grant |-> record_req_r);

  a_inval_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inval_grant |-> inval_req_r);

  a_touch_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_touch_grant |-> touch_req_r && !touch_open_r);

  a_touch_grant_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_touch_grant |-> !i_poison && !i_site_down);

  a_touch_done_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_touch_done |-> touch_open_r);

  a_no_offer_cold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r |-> warm_r);

  a_no_offer_untouched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r |-> !active_job.touch_due);

  // Warm only after a full touch of the generation still current
  a_warm_full_touch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) warm_r && !$past(
      warm_r
  ) |-> $past(
      i_touch_done && i_touch_full && touch_live_r && (i_touch_gen == i_gen)
  ));

  a_offer_gen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ready_r |-> (o_pulse.gen == i_gen) || (i_gen != gen_seen_r));

  // The offer copy follows the active job slot
  a_offer_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (offer_r.rt == (active_job.valid && active_job.rt_live)) &&
                   (offer_r.pulse_records == active_job.pulse_records) &&
                   (offer_r.mode == active_job.mode));

  a_offer_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   active_job.valid |-> (offer_r.span == active_job.span) &&
                   (offer_r.main_min == active_job.main_min) &&
                   (offer_r.side_max == active_job.side_max));

  a_warm_current_gen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) warm_r |-> warm_gen_r == gen_seen_r);
`endif

endmodule
