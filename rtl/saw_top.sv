// =============================================================================
// saw_top.sv : Sawyer-UWB transmit modulation accuracy analyzer
// =============================================================================

module saw_top
  import saw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Capture streams
    input  logic [NUM_PORTS-1:0]              i_cap_tvalid,
    output logic [NUM_PORTS-1:0]              o_cap_tready,
    input  logic [NUM_PORTS-1:0][TDATA_W-1:0] i_cap_tdata,

    // Register slave
    input  logic                     i_axil_awvalid,
    output logic                     o_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                     i_axil_wvalid,
    output logic                     o_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] i_axil_wstrb,
    output logic                     o_axil_bvalid,
    input  logic                     i_axil_bready,
    output logic [              1:0] o_axil_bresp,
    input  logic                     i_axil_arvalid,
    output logic                     o_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_araddr,
    output logic                     o_axil_rvalid,
    input  logic                     i_axil_rready,
    output logic [  AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [              1:0] o_axil_rresp,

    // Ring master
    output logic                  o_mq_awvalid,
    input  logic                  i_mq_awready,
    output logic [   QM_ID_W-1:0] o_mq_awid,
    output logic [AXI_ADDR_W-1:0] o_mq_awaddr,
    output logic [           7:0] o_mq_awlen,
    output logic [           2:0] o_mq_awsize,
    output logic [           1:0] o_mq_awburst,
    output logic                  o_mq_wvalid,
    input  logic                  i_mq_wready,
    output logic [AXI_DATA_W-1:0] o_mq_wdata,
    output logic [AXI_STRB_W-1:0] o_mq_wstrb,
    output logic                  o_mq_wlast,
    input  logic                  i_mq_bvalid,
    output logic                  o_mq_bready,
    input  logic [   QM_ID_W-1:0] i_mq_bid,
    input  logic [           1:0] i_mq_bresp,
    output logic                  o_mq_arvalid,
    input  logic                  i_mq_arready,
    output logic [   QM_ID_W-1:0] o_mq_arid,
    output logic [AXI_ADDR_W-1:0] o_mq_araddr,
    output logic [           7:0] o_mq_arlen,
    output logic [           2:0] o_mq_arsize,
    output logic [           1:0] o_mq_arburst,
    input  logic                  i_mq_rvalid,
    output logic                  o_mq_rready,
    input  logic [   QM_ID_W-1:0] i_mq_rid,
    input  logic [AXI_DATA_W-1:0] i_mq_rdata,
    input  logic [           1:0] i_mq_rresp,
    input  logic                  i_mq_rlast,

    // Template master
    output logic                  o_mt_arvalid,
    input  logic                  i_mt_arready,
    output logic [   TC_ID_W-1:0] o_mt_arid,
    output logic [AXI_ADDR_W-1:0] o_mt_araddr,
    output logic [           7:0] o_mt_arlen,
    output logic [           2:0] o_mt_arsize,
    output logic [           1:0] o_mt_arburst,
    input  logic                  i_mt_rvalid,
    output logic                  o_mt_rready,
    input  logic [   TC_ID_W-1:0] i_mt_rid,
    input  logic [AXI_DATA_W-1:0] i_mt_rdata,
    input  logic [           1:0] i_mt_rresp,
    input  logic                  i_mt_rlast,

    // Interrupts
    output logic [NUM_SITES-1:0] o_irq
);

  // ===========================================================================
  // Interconnect
  // ===========================================================================
  localparam int unsigned NUM_SLOTS = XCOR_SLOTS;
  localparam int unsigned RING_W = 16;

  // Registers
  logic                             global_enable;
  // The job table stamps records with the low half of the cycle counter
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [           63:0] cycle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [   WEIGHT_W-1:0] weight             [NUM_SITES];
  logic           [  SEG_CNT_W-1:0] reserve            [NUM_SITES];
  logic           [  SEG_CNT_W-1:0] quota              [NUM_SITES];
  logic           [  SEG_CNT_W-1:0] seg_free;
  logic           [  SEG_CNT_W-1:0] seg_used           [NUM_SITES];
  cap_cfg_t                         cap_cfg            [NUM_PORTS];
  cap_cnt_t                         cap_cnt            [NUM_PORTS];
  ctx_cfg_t                         ctx_cfg            [  NUM_CTX];
  logic                             swap_valid;
  logic           [      CTX_W-1:0] swap_ctx;
  line_addr_t                       swap_old_base;
  logic           [    NUM_CTX-1:0] swap_pending;
  logic           [    NUM_CTX-1:0] job_active;
  logic           [    NUM_CTX-1:0] job_pending;
  logic           [  OVERRUN_W-1:0] overrun_count      [  NUM_CTX];
  logic           [  NUM_SITES-1:0] site_enable;
  logic           [  NUM_SITES-1:0] reset_req;
  logic           [  NUM_SITES-1:0] restart_req;
  addr_t                            dq_base            [NUM_SITES];
  logic           [     RING_W-1:0] dq_size            [NUM_SITES];
  logic           [     RING_W-1:0] dq_prod            [NUM_SITES];
  logic           [     RING_W-1:0] dq_cons            [NUM_SITES];
  addr_t                            cq_base            [NUM_SITES];
  logic           [     RING_W-1:0] cq_size            [NUM_SITES];
  logic           [     RING_W-1:0] cq_cons            [NUM_SITES];
  logic           [     RING_W-1:0] cq_prod            [NUM_SITES];
  logic           [  NUM_SITES-1:0] cpl_posted;

  // Capture and window buffer
  logic           [  NUM_PORTS-1:0] alloc_req;
  logic           [  NUM_PORTS-1:0] alloc_ack;
  logic           [  NUM_PORTS-1:0] alloc_ok;
  seg_id_t                          alloc_seg          [NUM_PORTS];
  logic           [  NUM_PORTS-1:0] wr_valid;
  logic           [  NUM_PORTS-1:0] wr_ready;
  seg_wr_t                          wr                 [NUM_PORTS];
  logic                             commit_valid;
  commit_t                          commit;
  logic                             claim_valid;
  claim_t                           claim;
  logic                             release_valid;
  seg_id_t                          release_seg;
  logic                             ld_valid;
  seg_rd_t                          ld;
  logic                             ld_data_valid;
  row_t                             ld_data;
  logic           [  NUM_SITES-1:0] site_flush;
  logic           [  NUM_SITES-1:0] site_flushed;

  // Dispatch and correlator events
  logic                             disp_valid;
  logic                             disp_ready;
  pulse_t                           disp;
  logic                             abandon_valid;
  logic           [      CTX_W-1:0] abandon_ctx;
  logic                             abandon_final;
  logic                             occ_valid;
  logic           [      CTX_W-1:0] occ_ctx;
  logic                             start_valid;
  logic           [      CTX_W-1:0] start_ctx;
  logic                             end_valid;
  logic           [      CTX_W-1:0] end_ctx;
  logic                             boundary;
  // Slot state is observed by the assertions below only
  logic           [  NUM_SLOTS-1:0] slot_busy;
  logic                             withdraw_valid;
  logic           [      CTX_W-1:0] withdraw_ctx;
  logic                             withdrawn_valid;
  logic           [      CTX_W-1:0] withdrawn_ctx;
  mode_e                            withdrawn_mode;

  // Scheduler and job table
  logic           [    NUM_CTX-1:0] sched_ready;
  logic           [    NUM_CTX-1:0] sched_rt;
  logic           [    NUM_CTX-1:0] sched_last;
  pulse_t                           sched_pulse        [  NUM_CTX];
  logic           [    NUM_CTX-1:0] sched_job_end;
  logic                             pick_valid;
  logic           [      CTX_W-1:0] pick_ctx;
  logic                             offer_valid;
  logic           [      CTX_W-1:0] offer_ctx;
  logic                             demote_valid;
  logic           [      CTX_W-1:0] demote_ctx;
  logic                             rewind_valid;
  logic           [      CTX_W-1:0] rewind_ctx;

  // Correlator and reference presenter
  logic           [      CTX_W-1:0] frac_slot_ctx      [NUM_SLOTS];
  logic           [  NUM_SLOTS-1:0] frac_slot_release;
  logic                             frac_target_valid;
  logic                             frac_target_urgent;
  slot_t                            frac_target_slot;
  logic           [    PHASE_W-1:0] frac_target_phase;
  logic                             frac_switch_valid;
  slot_t                            frac_switch_slot;
  logic           [    PHASE_W-1:0] frac_switch_phase;
  logic                             frac_stop;
  logic                             frac_advance;
  logic                             frac_issue_valid;
  logic                             frac_issue_final;
  logic           [     WROW_W-1:0] frac_beat_index;
  logic                             frac_beat_full;
  beat_t                            frac_beat;
  logic                             frac_switch_ready;
  logic           [  NUM_SLOTS-1:0] slot_base_valid;
  line_addr_t                       slot_base          [NUM_SLOTS];
  // Fill errors poison their jobs through the cache, so the presenter's own
  // error report is only read by the assertions below.
  logic                             frac_err_valid;
  slot_t                            frac_err_slot;
  logic                             frac_run_valid;
  slot_t                            frac_run_slot;
  logic           [  NUM_SLOTS-1:0] frac_cancel;

  // Normalizer
  logic                             begin_valid;
  norm_begin_t                      begin_token;
  logic                             win_valid;
  norm_win_t                        win_token;
  logic                             ref_valid;
  norm_ref_t                        ref_token;
  logic                             group_valid;
  norm_group_t                      group_token;
  logic                             norm_abandon_valid;
  slot_t                            norm_abandon_slot;
  logic                             lc_valid;
  slot_t                            lc_slot;
  lag_t                             lc;
  logic                             res_valid;
  result_t                          res;
  logic                             stat_res_valid;
  result_t                          stat_res;
  logic                             stat_res_count;
  logic                             stat_rd_valid;
  logic           [      CTX_W-1:0] stat_rd_ctx;
  logic           [STAT_WORD_W-1:0] stat_rd_word;
  logic           [AXIL_DATA_W-1:0] stat_rd_data;
  logic           [  NUM_SITES-1:0] stat_clear;

  // Template cache
  logic                             tc_rd_valid;
  logic                             tc_rd_ready;
  tc_req_t                          tc_rd;
  logic                             tc_rsp_valid;
  tc_rsp_t                          tc_rsp;
  logic                             maint_valid;
  logic                             maint_ready;
  tc_maint_t                        maint;
  logic                             poison_valid;
  logic           [    NUM_CTX-1:0] poison_ctx;
  logic           [  NUM_SITES-1:0] tc_site_clean;
  logic                             touch_done_valid;
  tc_touch_done_t                   touch_done;

  // Rings
  logic           [  NUM_SITES-1:0] desc_valid;
  logic           [  NUM_SITES-1:0] desc_ready;
  logic           [      REC_W-1:0] desc               [NUM_SITES];
  logic                             cpl_valid;
  logic                             cpl_ready;
  cpl_t                             cpl;
  logic           [            1:0] cpl_reserve        [NUM_SITES];
  logic           [     RING_W-1:0] cpl_credit         [NUM_SITES];
  logic                             site_err_valid;
  logic           [     SITE_W-1:0] site_err_site;
  logic           [ RING_ERR_W-1:0] site_err_code;
  logic           [  NUM_SITES-1:0] ctx_site_quiet;
  logic           [  NUM_SITES-1:0] q_site_quiet;
  logic           [  NUM_SITES-1:0] err_timeout;
  logic           [  NUM_SITES-1:0] err_poison;
  logic           [  NUM_SITES-1:0] err_bad_desc;
  logic           [  NUM_SITES-1:0] claim_overrun;

  // Site containment
  logic           [  NUM_SITES-1:0] site_abort;
  logic           [  NUM_SITES-1:0] site_down;
  logic           [  NUM_SITES-1:0] site_keep;
  logic           [  NUM_SITES-1:0] site_halted;
  logic           [  NUM_SITES-1:0] site_halt;
  logic           [  NUM_SITES-1:0] site_restore;
  logic           [  NUM_SITES-1:0] site_inval_req;
  logic           [  NUM_SITES-1:0] site_inval_grant;
  logic           [  NUM_SITES-1:0] site_inval_done;
  logic           [  NUM_PORTS-1:0] seg_refused;
  logic           [    CAUSE_W-1:0] err_set            [NUM_SITES];

  // ===========================================================================
  // Capture ports
  // ===========================================================================
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_cap
    saw_cap #(
        .PORT(port)
    ) u_cap (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_tvalid   (i_cap_tvalid[port]),
        .o_tready   (o_cap_tready[port]),
        .i_tdata    (i_cap_tdata[port]),
        .i_cfg      (cap_cfg[port]),
        .i_site_rst (site_abort[port]),
        .i_site_keep(site_keep[port]),
        .o_alloc_req(alloc_req[port]),
        .i_alloc_ack(alloc_ack[port]),
        .i_alloc_ok (alloc_ok[port]),
        .i_alloc_seg(alloc_seg[port]),
        .o_wr_valid (wr_valid[port]),
        .i_wr_ready (wr_ready[port]),
        .o_wr       (wr[port]),
        .o_cnt      (cap_cnt[port])
    );
  end

  // ===========================================================================
  // Window buffer
  // ===========================================================================
  saw_seg u_seg (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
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
      .o_free_count   (seg_free),
      .o_site_used    (seg_used)
  );

  // ===========================================================================
  // Correlator
  // ===========================================================================
  saw_xcor u_xcor (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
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
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_slot_ctx     (frac_slot_ctx),
      .i_slot_base    (slot_base),
      .i_slot_release (frac_slot_release),
      .i_target_valid (frac_target_valid),
      .i_target_urgent(frac_target_urgent),
      .i_target_slot  (frac_target_slot),
      .i_target_phase (frac_target_phase),
      .i_switch_valid (frac_switch_valid),
      .i_switch_slot  (frac_switch_slot),
      .i_switch_phase (frac_switch_phase),
      .i_stop         (frac_stop),
      .i_advance      (frac_advance),
      .i_issue_valid  (frac_issue_valid),
      .i_issue_final  (frac_issue_final),
      .i_beat_index   (frac_beat_index),
      .o_beat_full    (frac_beat_full),
      .o_beat         (frac_beat),
      .o_switch_ready (frac_switch_ready),
      .o_err_valid    (frac_err_valid),
      .o_err_slot     (frac_err_slot),
      .o_run_valid    (frac_run_valid),
      .o_run_slot     (frac_run_slot),
      .o_cancel       (frac_cancel),
      .o_rd_valid     (tc_rd_valid),
      .i_rd_ready     (tc_rd_ready),
      .o_rd           (tc_rd),
      .i_rsp_valid    (tc_rsp_valid),
      .i_rsp          (tc_rsp)
  );

  // ===========================================================================
  // Normalizer
  // ===========================================================================
  saw_norm u_norm (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_begin_valid  (begin_valid),
      .i_begin        (begin_token),
      .i_win_valid    (win_valid),
      .i_win          (win_token),
      .i_ref_valid    (ref_valid),
      .i_ref          (ref_token),
      .i_group_valid  (group_valid),
      .i_group        (group_token),
      .i_abandon_valid(norm_abandon_valid),
      .i_abandon_slot (norm_abandon_slot),
      .o_lc_valid     (lc_valid),
      .o_lc_slot      (lc_slot),
      .o_lc           (lc),
      .o_res_valid    (res_valid),
      .o_res          (res)
  );

  // ===========================================================================
  // Statistics
  // ===========================================================================
  saw_stat u_stat (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_res_valid (res_valid),
      .i_res       (res),
      .o_res_valid (stat_res_valid),
      .o_res       (stat_res),
      .i_res_count (stat_res_count),
      .i_rd_valid  (stat_rd_valid),
      .i_rd_ctx    (stat_rd_ctx),
      .i_rd_word   (stat_rd_word),
      .o_rd_data   (stat_rd_data),
      .i_site_clear(stat_clear)
  );

  // ===========================================================================
  // Template cache
  // ===========================================================================
  saw_tc u_tc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rd_valid        (tc_rd_valid),
      .o_rd_ready        (tc_rd_ready),
      .i_rd              (tc_rd),
      .o_rsp_valid       (tc_rsp_valid),
      .o_rsp             (tc_rsp),
      .i_run_valid       (frac_run_valid),
      .i_run_slot        (frac_run_slot),
      .i_cancel          (frac_cancel),
      .i_slot_base_valid (slot_base_valid),
      .i_slot_base       (slot_base),
      .i_ctx_cfg         (ctx_cfg),
      .i_maint_valid     (maint_valid),
      .o_maint_ready     (maint_ready),
      .i_maint           (maint),
      .i_swap_valid      (swap_valid),
      .i_swap_ctx        (swap_ctx),
      .i_swap_old_base   (swap_old_base),
      .o_swap_pending    (swap_pending),
      .o_poison_valid    (poison_valid),
      .o_poison_ctx      (poison_ctx),
      .o_site_clean      (tc_site_clean),
      .o_touch_done_valid(touch_done_valid),
      .o_touch_done      (touch_done),
      .o_arvalid         (o_mt_arvalid),
      .i_arready         (i_mt_arready),
      .o_arid            (o_mt_arid),
      .o_araddr          (o_mt_araddr),
      .o_arlen           (o_mt_arlen),
      .o_arsize          (o_mt_arsize),
      .o_arburst         (o_mt_arburst),
      .i_rvalid          (i_mt_rvalid),
      .o_rready          (o_mt_rready),
      .i_rid             (i_mt_rid),
      .i_rdata           (i_mt_rdata),
      .i_rresp           (i_mt_rresp),
      .i_rlast           (i_mt_rlast)
  );

  // ===========================================================================
  // Job table and scheduler
  // ===========================================================================
  saw_ctx u_ctx (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ctx_cfg         (ctx_cfg),
      .i_cycle           (cycle[31:0]),
      .i_global_enable   (global_enable),
      .i_site_enable     (site_enable),
      .i_site_rst        (site_abort),
      .i_site_down       (site_down),
      .i_site_keep       (site_keep),
      .o_job_active      (job_active),
      .o_job_pending     (job_pending),
      .o_overrun_count   (overrun_count),
      .o_err_timeout     (err_timeout),
      .o_err_poison      (err_poison),
      .o_err_bad_desc    (err_bad_desc),
      .o_claim_overrun   (claim_overrun),
      .o_site_quiet      (ctx_site_quiet),
      .i_desc_valid      (desc_valid),
      .o_desc_ready      (desc_ready),
      .i_desc            (desc),
      .o_cpl_valid       (cpl_valid),
      .i_cpl_ready       (cpl_ready),
      .o_cpl             (cpl),
      .o_cpl_reserve     (cpl_reserve),
      .i_cpl_credit      (cpl_credit),
      .i_commit_valid    (commit_valid),
      .i_commit          (commit),
      .o_claim_valid     (claim_valid),
      .o_claim           (claim),
      .o_release_valid   (release_valid),
      .o_release_seg     (release_seg),
      .o_abandon_valid   (abandon_valid),
      .o_abandon_ctx     (abandon_ctx),
      .o_abandon_final   (abandon_final),
      .i_withdrawn_valid (withdrawn_valid),
      .i_withdrawn_ctx   (withdrawn_ctx),
      .i_res_valid       (stat_res_valid),
      .i_res             (stat_res),
      .o_res_count       (stat_res_count),
      .o_maint_valid     (maint_valid),
      .i_maint_ready     (maint_ready),
      .o_maint           (maint),
      .i_poison_valid    (poison_valid),
      .i_poison_ctx      (poison_ctx),
      .i_touch_done_valid(touch_done_valid),
      .i_touch_done      (touch_done),
      .i_site_inval_req  (site_inval_req),
      .o_site_inval_grant(site_inval_grant),
      .o_site_inval_done (site_inval_done),
      .o_sched_ready     (sched_ready),
      .o_sched_rt        (sched_rt),
      .o_sched_last      (sched_last),
      .o_sched_pulse     (sched_pulse),
      .o_sched_job_end   (sched_job_end),
      .i_pick_valid      (pick_valid),
      .i_pick_ctx        (pick_ctx),
      .i_offer_valid     (offer_valid),
      .i_offer_ctx       (offer_ctx),
      .i_demote_valid    (demote_valid),
      .i_demote_ctx      (demote_ctx),
      .i_rewind_valid    (rewind_valid),
      .i_rewind_ctx      (rewind_ctx)
  );

  saw_sched u_sched (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_global_enable  (global_enable),
      .i_weight         (weight),
      .i_site_rst       (site_abort),
      .i_ready          (sched_ready),
      .i_rt             (sched_rt),
      .i_last           (sched_last),
      .i_pulse          (sched_pulse),
      .i_job_end        (sched_job_end),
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

  // ===========================================================================
  // Rings
  // ===========================================================================
  saw_q u_q (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_mq_awvalid    (o_mq_awvalid),
      .i_mq_awready    (i_mq_awready),
      .o_mq_awid       (o_mq_awid),
      .o_mq_awaddr     (o_mq_awaddr),
      .o_mq_awlen      (o_mq_awlen),
      .o_mq_awsize     (o_mq_awsize),
      .o_mq_awburst    (o_mq_awburst),
      .o_mq_wvalid     (o_mq_wvalid),
      .i_mq_wready     (i_mq_wready),
      .o_mq_wdata      (o_mq_wdata),
      .o_mq_wstrb      (o_mq_wstrb),
      .o_mq_wlast      (o_mq_wlast),
      .i_mq_bvalid     (i_mq_bvalid),
      .o_mq_bready     (o_mq_bready),
      .i_mq_bid        (i_mq_bid),
      .i_mq_bresp      (i_mq_bresp),
      .o_mq_arvalid    (o_mq_arvalid),
      .i_mq_arready    (i_mq_arready),
      .o_mq_arid       (o_mq_arid),
      .o_mq_araddr     (o_mq_araddr),
      .o_mq_arlen      (o_mq_arlen),
      .o_mq_arsize     (o_mq_arsize),
      .o_mq_arburst    (o_mq_arburst),
      .i_mq_rvalid     (i_mq_rvalid),
      .o_mq_rready     (o_mq_rready),
      .i_mq_rid        (i_mq_rid),
      .i_mq_rdata      (i_mq_rdata),
      .i_mq_rresp      (i_mq_rresp),
      .i_mq_rlast      (i_mq_rlast),
      .i_dq_base       (dq_base),
      .i_dq_size       (dq_size),
      .i_dq_prod       (dq_prod),
      .o_dq_cons       (dq_cons),
      .i_cq_base       (cq_base),
      .i_cq_size       (cq_size),
      .i_cq_cons       (cq_cons),
      .o_cq_prod       (cq_prod),
      .o_cpl_posted    (cpl_posted),
      .i_site_enable   (site_enable),
      .i_site_rst      (site_abort),
      .i_site_keep     (site_keep),
      .o_site_quiet    (q_site_quiet),
      .o_desc_valid    (desc_valid),
      .i_desc_ready    (desc_ready),
      .o_desc          (desc),
      .i_cpl_valid     (cpl_valid),
      .o_cpl_ready     (cpl_ready),
      .i_cpl           (cpl),
      .i_cpl_reserve   (cpl_reserve),
      .o_cpl_credit    (cpl_credit),
      .o_site_err_valid(site_err_valid),
      .o_site_err_site (site_err_site),
      .o_site_err_code (site_err_code)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================
  saw_regs u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_axil_awvalid (i_axil_awvalid),
      .o_axil_awready (o_axil_awready),
      .i_axil_awaddr  (i_axil_awaddr),
      .i_axil_wvalid  (i_axil_wvalid),
      .o_axil_wready  (o_axil_wready),
      .i_axil_wdata   (i_axil_wdata),
      .i_axil_wstrb   (i_axil_wstrb),
      .o_axil_bvalid  (o_axil_bvalid),
      .i_axil_bready  (i_axil_bready),
      .o_axil_bresp   (o_axil_bresp),
      .i_axil_arvalid (i_axil_arvalid),
      .o_axil_arready (o_axil_arready),
      .i_axil_araddr  (i_axil_araddr),
      .o_axil_rvalid  (o_axil_rvalid),
      .i_axil_rready  (i_axil_rready),
      .o_axil_rdata   (o_axil_rdata),
      .o_axil_rresp   (o_axil_rresp),
      .o_global_enable(global_enable),
      .o_cycle        (cycle),
      .o_weight       (weight),
      .o_reserve      (reserve),
      .o_quota        (quota),
      .i_seg_free     (seg_free),
      .i_seg_used     (seg_used),
      .o_cap_cfg      (cap_cfg),
      .i_cap_cnt      (cap_cnt),
      .o_ctx_cfg      (ctx_cfg),
      .o_swap_valid   (swap_valid),
      .o_swap_ctx     (swap_ctx),
      .o_swap_old_base(swap_old_base),
      .i_swap_pending (swap_pending),
      .i_ctx_active   (job_active),
      .i_ctx_pending  (job_pending),
      .i_ctx_overrun  (overrun_count),
      .o_site_enable  (site_enable),
      .o_reset_req    (reset_req),
      .o_restart_req  (restart_req),
      .i_site_abort   (site_abort),
      .i_site_halted  (site_halted),
      .i_site_halt    (site_halt),
      .i_site_restore (site_restore),
      .i_err_set      (err_set),
      .o_dq_base      (dq_base),
      .o_dq_size      (dq_size),
      .o_dq_prod      (dq_prod),
      .i_dq_cons      (dq_cons),
      .o_cq_base      (cq_base),
      .o_cq_size      (cq_size),
      .o_cq_cons      (cq_cons),
      .i_cq_prod      (cq_prod),
      .i_cpl_posted   (cpl_posted),
      .o_irq          (o_irq),
      .o_stat_rd_valid(stat_rd_valid),
      .o_stat_rd_ctx  (stat_rd_ctx),
      .o_stat_rd_word (stat_rd_word),
      .i_stat_rd_data (stat_rd_data)
  );

  // ===========================================================================
  // Site containment
  // ===========================================================================
  assign seg_refused = alloc_ack & ~alloc_ok;

  saw_fault u_fault (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_reset_req     (reset_req),
      .i_restart_req   (restart_req),
      .i_err_timeout   (err_timeout),
      .i_err_poison    (err_poison),
      .i_err_bad_desc  (err_bad_desc),
      .i_ring_err_valid(site_err_valid),
      .i_ring_err_site (site_err_site),
      .i_ring_err_code (site_err_code),
      .i_seg_refused   (seg_refused),
      .i_claim_overrun (claim_overrun),
      .i_ctx_quiet     (ctx_site_quiet),
      .i_seg_flushed   (site_flushed),
      .i_tc_clean      (tc_site_clean),
      .i_q_quiet       (q_site_quiet),
      .o_site_abort    (site_abort),
      .o_site_down     (site_down),
      .o_site_keep     (site_keep),
      .o_seg_flush     (site_flush),
      .o_tc_inval_req  (site_inval_req),
      .i_tc_inval_grant(site_inval_grant),
      .i_tc_inval_done (site_inval_done),
      .o_stat_clear    (stat_clear),
      .o_halted        (site_halted),
      .o_halt          (site_halt),
      .o_restore       (site_restore),
      .o_err_set       (err_set)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_start_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_valid |-> occ_valid);

  a_events_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {boundary, slot_busy, frac_err_valid}
  ));

  a_ref_err_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   frac_err_valid |-> int'(frac_err_slot) < NUM_SLOTS);

  // A context is cold from its swap on, so no pulse of it is picked while the
  // purge of its old base waits for users. A pick in the cycle of the swap
  // strobe is still a user of the old base in time for the purge.
  a_no_pick_while_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid |-> !swap_pending[pick_ctx]);
`endif

endmodule
