// =============================================================================
// saw_ctx.sv : job table, window claims, records and watchdog
// =============================================================================

module saw_ctx
  import saw_pkg::*;
  import saw_ctx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Registers
    input  ctx_cfg_t                 i_ctx_cfg      [NUM_CTX],
    input  logic     [         31:0] i_cycle,
    input  logic                     i_global_enable,
    input  logic     [NUM_SITES-1:0] i_site_enable,
    input  logic     [NUM_SITES-1:0] i_site_rst,
    input  logic     [NUM_SITES-1:0] i_site_down,
    input  logic     [NUM_SITES-1:0] i_site_keep,
    output logic     [  NUM_CTX-1:0] o_job_active,
    output logic     [  NUM_CTX-1:0] o_job_pending,
    output logic     [OVERRUN_W-1:0] o_overrun_count[NUM_CTX],
    output logic     [NUM_SITES-1:0] o_err_timeout,
    output logic     [NUM_SITES-1:0] o_err_poison,
    output logic     [NUM_SITES-1:0] o_err_bad_desc,
    output logic     [NUM_SITES-1:0] o_claim_overrun,
    output logic     [NUM_SITES-1:0] o_site_quiet,

    // Descriptor and completion rings
    input  logic [NUM_SITES-1:0] i_desc_valid,
    output logic [NUM_SITES-1:0] o_desc_ready,
    input  logic [   DESC_W-1:0] i_desc       [NUM_SITES],
    output logic                 o_cpl_valid,
    input  logic                 i_cpl_ready,
    output cpl_t                 o_cpl,
    output logic [          1:0] o_cpl_reserve[NUM_SITES],
    input  logic [ CREDIT_W-1:0] i_cpl_credit [NUM_SITES],

    // Window buffer
    input  logic    i_commit_valid,
    input  commit_t i_commit,
    output logic    o_claim_valid,
    output claim_t  o_claim,
    output logic    o_release_valid,
    output seg_id_t o_release_seg,

    // Correlator and normalizer
    output logic                o_abandon_valid,
    output logic    [CTX_W-1:0] o_abandon_ctx,
    output logic                o_abandon_final,
    input  logic                i_withdrawn_valid,
    input  logic    [CTX_W-1:0] i_withdrawn_ctx,
    input  logic                i_res_valid,
    input  result_t             i_res,
    output logic                o_res_count,

    // Template cache
    output logic                      o_maint_valid,
    input  logic                      i_maint_ready,
    output tc_maint_t                 o_maint,
    input  logic                      i_poison_valid,
    input  logic      [  NUM_CTX-1:0] i_poison_ctx,
    input  logic      [NUM_SITES-1:0] i_site_inval_req,
    output logic      [NUM_SITES-1:0] o_site_inval_grant,
    output logic      [NUM_SITES-1:0] o_site_inval_done,

    // Touch completion
    input logic           i_touch_done_valid,
    input tc_touch_done_t i_touch_done,

    // Scheduler
    output logic   [NUM_CTX-1:0] o_sched_ready,
    output logic   [NUM_CTX-1:0] o_sched_rt,
    output logic   [NUM_CTX-1:0] o_sched_last,
    output pulse_t               o_sched_pulse  [NUM_CTX],
    output logic   [NUM_CTX-1:0] o_sched_job_end,
    input  logic                 i_pick_valid,
    input  logic   [  CTX_W-1:0] i_pick_ctx,
    input  logic                 i_offer_valid,
    input  logic   [  CTX_W-1:0] i_offer_ctx,
    input  logic                 i_demote_valid,
    input  logic   [  CTX_W-1:0] i_demote_ctx,
    input  logic                 i_rewind_valid,
    input  logic   [  CTX_W-1:0] i_rewind_ctx
);

  // ---------------------------------------------------------------------------
  // Context signals
  // ---------------------------------------------------------------------------
  logic        [    NUM_CTX-1:0] ctx_accept;
  logic        [    NUM_CTX-1:0] ctx_commit;
  logic        [    NUM_CTX-1:0] ctx_claim;
  logic        [    NUM_CTX-1:0] ctx_dispatch;
  logic        [    NUM_CTX-1:0] ctx_rewind;
  logic        [    NUM_CTX-1:0] ctx_withdraw;
  logic        [    NUM_CTX-1:0] ctx_demote;
  logic        [    NUM_CTX-1:0] ctx_poison;
  logic        [    NUM_CTX-1:0] ctx_abandon_req;
  logic        [    NUM_CTX-1:0] ctx_abandon_grant;
  logic        [    NUM_CTX-1:0] ctx_retire;
  logic        [    NUM_CTX-1:0] ctx_release_req;
  logic        [    NUM_CTX-1:0] ctx_release_grant;
  logic        [    NUM_CTX-1:0] ctx_inval_req;
  logic        [    NUM_CTX-1:0] ctx_inval_grant;
  logic        [    NUM_CTX-1:0] ctx_touch_req;
  logic        [    NUM_CTX-1:0] ctx_touch_grant;
  logic        [    NUM_CTX-1:0] ctx_touch_open;
  logic        [    NUM_CTX-1:0] ctx_touch_done;
  logic        [    NUM_CTX-1:0] ctx_warm;
  logic        [    NUM_CTX-1:0] ctx_record_req;
  logic        [    NUM_CTX-1:0] ctx_record_grant;
  job_status_e                   ctx_record_status   [  NUM_CTX];
  logic        [    NUM_CTX-1:0] ctx_ready;
  logic        [    NUM_CTX-1:0] ctx_rt;
  logic        [    NUM_CTX-1:0] ctx_last;
  logic        [    NUM_CTX-1:0] ctx_need_credit;
  logic        [CLAIM_CNT_W-1:0] ctx_records_owed    [  NUM_CTX];
  logic        [    NUM_CTX-1:0] ctx_record_room;
  logic        [    NUM_CTX-1:0] ctx_pulse_records;
  pulse_t                        ctx_pulse           [  NUM_CTX];
  job_t                          ctx_job             [  NUM_CTX];
  ctx_state_e                    ctx_state           [  NUM_CTX];
  seg_id_t                       ctx_head_seg        [  NUM_CTX];
  ticket_t                       ctx_head_ticket     [  NUM_CTX];
  logic        [    NUM_CTX-1:0] ctx_head_reserved;
  logic        [    NUM_CTX-1:0] ctx_head_dispatched;
  logic        [    NUM_CTX-1:0] ctx_slot_free;
  logic        [    NUM_CTX-1:0] ctx_job_end;
  logic        [    NUM_CTX-1:0] ctx_err_timeout;
  logic        [    NUM_CTX-1:0] ctx_err_poison;
  logic        [    NUM_CTX-1:0] ctx_down;
  logic        [    NUM_CTX-1:0] ctx_overrun;

  // ---------------------------------------------------------------------------
  // Site signals
  // ---------------------------------------------------------------------------
  logic        [  NUM_SITES-1:0] site_down;
  logic        [  NUM_SITES-1:0] site_reset;
  logic        [  NUM_SITES-1:0] site_enable;
  logic        [  NUM_SITES-1:0] offer_enable_r;
  logic        [  NUM_SITES-1:0] site_inval_req;
  logic        [  NUM_SITES-1:0] site_contexts_down;
  logic        [  NUM_SITES-1:0] site_quiet_r;
  logic        [  NUM_SITES-1:0] claim_overrun_r;
  logic        [  NUM_SITES-1:0] credit_ok;
  logic        [  NUM_SITES-1:0] good_take;
  logic        [  NUM_SITES-1:0] bad_req;
  logic        [  NUM_SITES-1:0] bad_grant;
  logic        [  NUM_SITES-1:0] site_spare_inc;
  logic        [  NUM_SITES-1:0] dispatch_draw;
  logic        [     SITE_W-1:0] release_site;
  lctx_field_t                   desc_lctx           [NUM_SITES];
  job_t                          desc_job            [NUM_SITES];
  logic        [  NUM_SITES-1:0] err_timeout_r;
  logic        [  NUM_SITES-1:0] err_poison_r;
  logic        [  NUM_SITES-1:0] err_bad_desc_r;

  // ---------------------------------------------------------------------------
  // Result path
  // ---------------------------------------------------------------------------
  logic        [      CTX_W-1:0] res_ctx;
  logic        [     SITE_W-1:0] res_site;
  job_report_t                   res_report;
  logic        [   PCOUNT_W-1:0] res_pulses;
  ctx_state_e                    res_state;
  logic                          res_match;
  logic                          res_normal;
  logic                          res_discard;
  logic                          res_close;
  logic                          res_release;
  logic                          res_count_r;
  lctx_field_t                   res_lctx;
  job_report_t                   res_report_done;
  rec_entry_t                    res_pulse_entry;
  rec_entry_t                    res_job_entry;

  // Releases, abandons and touches
  logic                          release_valid_r;
  seg_id_t                       release_seg_r;
  logic        [    NUM_CTX-1:0] release_grant_vec;
  logic        [    NUM_CTX-1:0] release_onehot;
  logic        [      CTX_W-1:0] release_grant_ctx;
  logic                          release_grant_valid;
  logic        [    NUM_CTX-1:0] abandon_req_masked;
  logic        [    NUM_CTX-1:0] abandon_grant_vec;
  logic        [      CTX_W-1:0] abandon_grant_ctx;
  logic                          abandon_grant_valid;
  logic                          abandon_valid_r;
  logic        [      CTX_W-1:0] abandon_ctx_r;
  logic        [    NUM_CTX-1:0] abandon_final_vec;
  logic                          abandon_final_r;
  line_addr_t                    touch_base          [NUM_SITES];
  logic                          touch_full;
  gen_t                          touch_gen;
  logic                          claim_valid_r;
  claim_t                        claim_r;

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    localparam int unsigned SITE = c / CTX_PER_SITE;

    saw_ctx_context u_context (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_ctx            (CTX_W'(c)),
        .i_cycle          (i_cycle),
        .i_site_down      (site_down[SITE]),
        .i_site_reset     (site_reset[SITE]),
        .i_accept         (ctx_accept[c]),
        .i_accept_job     (desc_job[SITE]),
        .i_commit         (ctx_commit[c]),
        .i_commit_seg     (i_commit.seg),
        .o_claim          (ctx_claim[c]),
        .i_dispatch       (ctx_dispatch[c]),
        .i_rewind         (ctx_rewind[c]),
        .i_withdraw       (ctx_withdraw[c]),
        .i_demote         (ctx_demote[c]),
        .i_poison         (ctx_poison[c]),
        .o_abandon_req    (ctx_abandon_req[c]),
        .i_abandon_grant  (ctx_abandon_grant[c]),
        .i_retire         (ctx_retire[c]),
        .i_retire_count   (res_normal),
        .i_retire_valid   (i_res.valid),
        .i_retire_pass    (i_res.pass),
        .i_close_job      (res_close),
        .o_release_req    (ctx_release_req[c]),
        .i_release_grant  (ctx_release_grant[c]),
        .o_inval_req      (ctx_inval_req[c]),
        .i_inval_grant    (ctx_inval_grant[c]),
        .o_record_req     (ctx_record_req[c]),
        .o_record_status  (ctx_record_status[c]),
        .i_record_grant   (ctx_record_grant[c]),
        .i_gen            (i_ctx_cfg[c].gen),
        .o_touch_req      (ctx_touch_req[c]),
        .i_touch_grant    (ctx_touch_grant[c]),
        .i_touch_base     (touch_base[SITE]),
        .i_touch_done     (ctx_touch_done[c]),
        .i_touch_full     (touch_full),
        .i_touch_gen      (touch_gen),
        .o_touch_open     (ctx_touch_open[c]),
        .o_warm           (ctx_warm[c]),
        .o_ready          (ctx_ready[c]),
        .o_rt             (ctx_rt[c]),
        .o_last           (ctx_last[c]),
        .o_need_credit    (ctx_need_credit[c]),
        .o_pulse_records  (ctx_pulse_records[c]),
        .o_records_owed   (ctx_records_owed[c]),
        .o_pulse          (ctx_pulse[c]),
        .o_job            (ctx_job[c]),
        .o_state          (ctx_state[c]),
        .o_head_seg       (ctx_head_seg[c]),
        .o_head_ticket    (ctx_head_ticket[c]),
        .o_head_reserved  (ctx_head_reserved[c]),
        .o_head_dispatched(ctx_head_dispatched[c]),
        .o_slot_free      (ctx_slot_free[c]),
        .o_job_active     (o_job_active[c]),
        .o_job_pending    (o_job_pending[c]),
        .o_overrun_count  (o_overrun_count[c]),
        .o_job_end        (ctx_job_end[c]),
        .o_err_timeout    (ctx_err_timeout[c]),
        .o_err_poison     (ctx_err_poison[c]),
        .o_down           (ctx_down[c]),
        .o_overrun        (ctx_overrun[c])
    );

    // Window claims of the committing site
    assign ctx_commit[c] = i_commit_valid && (i_commit.site == SITE_W'(SITE)) && !site_down[SITE];

    assign ctx_accept[c] = good_take[SITE] && (desc_lctx[SITE] == local_ctx(CTX_W'(c)));
    assign ctx_dispatch[c] = i_pick_valid && (i_pick_ctx == CTX_W'(c));
    assign ctx_rewind[c] = i_rewind_valid && (i_rewind_ctx == CTX_W'(c));
    assign ctx_withdraw[c] = i_withdrawn_valid && (i_withdrawn_ctx == CTX_W'(c));
    assign ctx_demote[c] = i_demote_valid && (i_demote_ctx == CTX_W'(c));
    assign ctx_poison[c] = i_poison_valid && i_poison_ctx[c];
    assign ctx_retire[c] = (res_normal || res_discard) && (res_ctx == CTX_W'(c));
    assign ctx_release_grant[c] = release_grant_vec[c];
    assign ctx_abandon_grant[c] = abandon_grant_vec[c];
    assign abandon_final_vec[c] = ctx_state[c] == CTX_ABORT_DRAIN;

    // The offer or the pick of this context must reach the correlator before
    // its abandon, or the abandon would miss the pulse.
    assign abandon_req_masked[c] = ctx_abandon_req[c] &&
        !(i_pick_valid && (i_pick_ctx == CTX_W'(c))) &&
        !(i_offer_valid && (i_offer_ctx == CTX_W'(c)));

    assign o_sched_ready[c] = ctx_ready[c] && offer_enable_r[SITE] &&
                              (!ctx_need_credit[c] || credit_ok[SITE]) && ctx_record_room[c];
    assign o_sched_rt[c] = ctx_rt[c];
    assign o_sched_last[c] = ctx_last[c];
    assign o_sched_pulse[c] = ctx_pulse[c];
    assign o_sched_job_end[c] = ctx_job_end[c];
  end

  // ---------------------------------------------------------------------------
  // Sites
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_SITES; s++) begin : g_site
    localparam int unsigned FIRST = s * CTX_PER_SITE;

    // The fault sequencer owns the site state. A site is quiet once every
    // context has left the datapath and dropped its claims.
    assign site_down[s] = i_site_down[s];
    assign site_reset[s] = i_site_rst[s] && !i_site_keep[s];
    assign site_contexts_down[s] = &ctx_down[FIRST+:CTX_PER_SITE];
    assign site_inval_req[s] = i_site_inval_req[s];
    assign site_enable[s] = i_global_enable && i_site_enable[s] && !i_site_rst[s] && !site_down[s];

    // The offers see the enables one cycle late, so no input of the unit
    // reaches the scheduler in the same cycle. The scheduler masks an
    // aborting site and the global enable itself, so only a cleared site
    // enable can still let one pulse through.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        offer_enable_r[s] <= 1'b0;
      end else begin
        offer_enable_r[s] <= site_enable[s];
      end
    end

    // Descriptor intake and ring reservations
    ctx_cfg_t site_cfg[CTX_PER_SITE];

    for (genvar k = 0; k < CTX_PER_SITE; k++) begin : g_cfg
      assign site_cfg[k] = i_ctx_cfg[FIRST+k];
    end

    assign dispatch_draw[s] = i_pick_valid && (ctx_site(
        i_pick_ctx
    ) == SITE_W'(s)) && ctx_need_credit[i_pick_ctx];
    assign site_spare_inc[s] = (res_discard && (res_site == SITE_W'(s)) && ctx_head_reserved[res_ctx]) ||
                               (release_grant_valid && release_site == SITE_W'(s) &&
                                ctx_head_reserved[release_grant_ctx]);

    saw_ctx_intake u_intake (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_cycle        (i_cycle),
        .i_site_down    (site_down[s]),
        .i_site_rst     (i_site_rst[s]),
        .i_desc_valid   (i_desc_valid[s]),
        .i_desc         (i_desc[s]),
        .i_ctx_cfg      (site_cfg),
        .i_slot_free    (ctx_slot_free[FIRST+:CTX_PER_SITE]),
        .i_bad_grant    (bad_grant[s]),
        .o_take         (good_take[s]),
        .o_bad_req      (bad_req[s]),
        .o_lctx         (desc_lctx[s]),
        .o_job          (desc_job[s]),
        .i_credit       (i_cpl_credit[s]),
        .i_dispatch_draw(dispatch_draw[s]),
        .i_spare_inc    (site_spare_inc[s]),
        .o_credit_ok    (credit_ok[s]),
        .o_reserve      (o_cpl_reserve[s])
    );

    assign o_desc_ready[s] = good_take[s] || bad_grant[s];
  end

  // ---------------------------------------------------------------------------
  // Window claim answer
  // ---------------------------------------------------------------------------
  claim_t claim_r_nxt;

  always_comb begin
    claim_t claim;
    claim.seg   = i_commit.seg;
    claim.count = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      claim.count = claim.count + REFCNT_W'(ctx_commit[c] && ctx_claim[c]);
    end
    claim_r_nxt = claim;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_valid_r <= 1'b0;
    end else begin
      claim_valid_r <= i_commit_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    claim_r <= claim_r_nxt;
  end

  assign o_claim_valid = claim_valid_r;
  assign o_claim = claim_r;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // A result retires the head claim of its context. Results of an aborting
  // job release their claim and write nothing, and results of a site that is
  // going down are dropped with its claims.
  assign res_ctx = i_res.ctx;
  assign res_site = ctx_site(i_res.ctx);
  assign res_report = ctx_job[res_ctx].report;
  assign res_pulses = ctx_job[res_ctx].pulses;
  assign res_state = ctx_state[res_ctx];
  assign res_match = i_res_valid && !site_down[res_site] && ctx_head_dispatched[res_ctx] &&
                     (ctx_head_ticket[res_ctx] == i_res.ticket);
  assign res_normal = res_match && ((res_state == CTX_RUN) || (res_state == CTX_REWIND));
  assign res_discard = res_match && (res_state == CTX_ABORT_DRAIN);
  assign res_close = res_normal && ((res_report.done + 1'b1) == res_pulses);
  assign res_release = res_normal || res_discard;

  // Results taken, reported to the statistics
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_count_r <= 1'b0;
    end else begin
      res_count_r <= res_normal;
    end
  end

  assign o_res_count = res_count_r;

  // Records of the result
  assign res_lctx = local_ctx(i_res.ctx);

  always_comb begin
    res_report_done      = res_report;
    res_report_done.done = res_report.done + 1'b1;
    if (!i_res.valid) begin
      res_report_done.invalid = res_report.invalid + 1'b1;
    end else if (i_res.pass) begin
      res_report_done.passed = res_report.passed + 1'b1;
    end else begin
      res_report_done.failed = res_report.failed + 1'b1;
    end
  end

  always_comb begin
    res_pulse_entry.job = 1'b0;
    res_pulse_entry.site = res_site;
    res_pulse_entry.data = pulse_record(
      res_lctx,
      res_report.tag,
      res_report.done,
      i_res.gen,
      i_res.valid,
      i_res.edge_hit,
      i_res.pass,
      i_res.mode,
      i_res.timestamp,
      i_res.rho,
      i_res.rho_side,
      i_res.rho2,
      i_res.lag,
      i_res.phase,
      i_res.seq[REC_SEQ_W-1:0]
    );
    res_job_entry.job = 1'b1;
    res_job_entry.site = res_site;
    res_job_entry.data = job_record(res_lctx, JOB_OK, res_report_done);
  end

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  saw_ctx_record u_record (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cycle        (i_cycle),
      .i_res_ctx      (res_ctx),
      .i_res_normal   (res_normal),
      .i_res_close    (res_close),
      .i_pulse_entry  (res_pulse_entry),
      .i_job_entry    (res_job_entry),
      .i_job          (ctx_job),
      .i_last         (ctx_last),
      .i_pulse_records(ctx_pulse_records),
      .i_records_owed (ctx_records_owed),
      .i_record_req   (ctx_record_req),
      .i_record_status(ctx_record_status),
      .o_record_grant (ctx_record_grant),
      .o_record_room  (ctx_record_room),
      .i_pick_valid   (i_pick_valid),
      .i_pick_ctx     (i_pick_ctx),
      .i_bad_req      (bad_req),
      .o_bad_grant    (bad_grant),
      .i_desc_lctx    (desc_lctx),
      .i_desc_job     (desc_job),
      .o_cpl_valid    (o_cpl_valid),
      .i_cpl_ready    (i_cpl_ready),
      .o_cpl          (o_cpl)
  );

  // ---------------------------------------------------------------------------
  // Claim releases
  // ---------------------------------------------------------------------------
  logic release_grant_valid_raw;

  saw_rr_arb #(
      .N(NUM_CTX)
  ) u_release_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ctx_release_req),
      .i_advance  (release_grant_valid),
      .o_grant    (release_onehot),
      .o_grant_idx(release_grant_ctx),
      .o_valid    (release_grant_valid_raw)
  );

  assign release_site = ctx_site(release_grant_ctx);
  assign release_grant_valid = release_grant_valid_raw && !res_release;

  assign release_grant_vec = release_grant_valid ? release_onehot : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
    end else begin
      release_valid_r <= res_release || release_grant_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    release_seg_r <= res_release ? ctx_head_seg[res_ctx] : ctx_head_seg[release_grant_ctx];
  end

  assign o_release_valid = release_valid_r;
  assign o_release_seg   = release_seg_r;

  // ---------------------------------------------------------------------------
  // Abandons
  // ---------------------------------------------------------------------------
  saw_rr_arb #(
      .N(NUM_CTX)
  ) u_abandon_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (abandon_req_masked),
      .i_advance  (abandon_grant_valid),
      .o_grant    (abandon_grant_vec),
      .o_grant_idx(abandon_grant_ctx),
      .o_valid    (abandon_grant_valid)
  );

  // An abandon granted in the job-abort drain is final, because the aborted
  // job never reruns its pulses. Rewinds and the drain of a site going down
  // are not.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abandon_valid_r <= 1'b0;
      abandon_ctx_r   <= '0;
      abandon_final_r <= 1'b0;
    end else begin
      abandon_valid_r <= abandon_grant_valid;
      abandon_ctx_r   <= abandon_grant_ctx;
      abandon_final_r <= abandon_grant_valid && ((abandon_grant_vec & abandon_final_vec) != '0);
    end
  end

  assign o_abandon_valid = abandon_valid_r;
  assign o_abandon_ctx   = abandon_ctx_r;
  assign o_abandon_final = abandon_final_r;

  // ---------------------------------------------------------------------------
  // Cache maintenance
  // ---------------------------------------------------------------------------
  saw_ctx_maint u_maint (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ctx_cfg         (i_ctx_cfg),
      .i_site_down       (site_down),
      .i_site_inval_req  (site_inval_req),
      .o_site_inval_grant(o_site_inval_grant),
      .o_site_inval_done (o_site_inval_done),
      .i_inval_req       (ctx_inval_req),
      .o_inval_grant     (ctx_inval_grant),
      .i_poison          (ctx_poison),
      .i_touch_req       (ctx_touch_req),
      .i_touch_open      (ctx_touch_open),
      .o_touch_grant     (ctx_touch_grant),
      .o_touch_base      (touch_base),
      .o_touch_done      (ctx_touch_done),
      .o_touch_full      (touch_full),
      .o_touch_gen       (touch_gen),
      .o_maint_valid     (o_maint_valid),
      .i_maint_ready     (i_maint_ready),
      .o_maint           (o_maint),
      .i_touch_done_valid(i_touch_done_valid),
      .i_touch_done      (i_touch_done)
  );

  // ---------------------------------------------------------------------------
  // Error causes
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_timeout_r   <= '0;
      err_poison_r    <= '0;
      err_bad_desc_r  <= '0;
      claim_overrun_r <= '0;
      site_quiet_r    <= '0;
    end else begin
      for (int s = 0; s < NUM_SITES; s++) begin
        err_timeout_r[s]   <= |ctx_err_timeout[s*CTX_PER_SITE+:CTX_PER_SITE];
        err_poison_r[s]    <= |ctx_err_poison[s*CTX_PER_SITE+:CTX_PER_SITE];
        err_bad_desc_r[s]  <= bad_grant[s];
        claim_overrun_r[s] <= |ctx_overrun[s*CTX_PER_SITE+:CTX_PER_SITE];
      end
      site_quiet_r <= site_contexts_down;
    end
  end

  assign o_err_timeout   = err_timeout_r;
  assign o_err_poison    = err_poison_r;
  assign o_err_bad_desc  = err_bad_desc_r;
  assign o_claim_overrun = claim_overrun_r;
  assign o_site_quiet    = site_quiet_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_res_valid && !site_down[res_site] && (res_state != CTX_DOWN_DRAIN)
                   && (res_state != CTX_DOWN) |-> res_match);

  a_result_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   res_match |-> i_res.seg == ctx_head_seg[res_ctx]);

  if (NUM_SITES < (1 << SITE_W)) begin : g_commit_range
    a_commit_site_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_commit_valid |-> i_commit.site < SITE_W'(NUM_SITES));
  end

  a_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pick_valid |-> o_sched_ready[i_pick_ctx]);

  a_abandon_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abandon_final |-> o_abandon_valid);

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_site_check
    a_no_dispatch_in_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_valid && ctx_site(
        i_pick_ctx
    ) == SITE_W'(s) |-> !i_site_rst[s]);
  end

  // Containment: only a site's own abort takes down its contexts, drops its
  // results and claims, and invalidates its lines.
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_contain_check
    a_down_own_site :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ctx_state[c] == CTX_DOWN_DRAIN |-> site_down[ctx_site(
        CTX_W'(c)
    )]);
  end

  a_result_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_res_valid && ctx_head_dispatched[res_ctx]
                   && (ctx_head_ticket[res_ctx] == i_res.ticket) && !res_match
                   |-> site_down[res_site]);

  a_commit_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_commit_valid && !site_down[i_commit.site]
                   |-> ctx_commit[int'(i_commit.site)*CTX_PER_SITE+:CTX_PER_SITE] == '1);

  // Warm before run
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_warm_check
    a_no_offer_cold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sched_ready[c] |-> ctx_warm[c]);
  end

`endif

endmodule
