// =============================================================================
// saw_tc.sv : reference-template cache with Selfish-LRU replacement
// =============================================================================

module saw_tc
  import saw_pkg::*;
  import saw_tc_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_rd_valid,
    output logic                            o_rd_ready,
    input  tc_req_t                         i_rd,
    output logic                            o_rsp_valid,
    output tc_rsp_t                         o_rsp,
    input  logic                            i_run_valid,
    input  slot_t                           i_run_slot,
    input  logic           [     SLOTS-1:0] i_cancel,
    input  logic           [     SLOTS-1:0] i_slot_base_valid,
    input  line_addr_t                      i_slot_base       [  SLOTS],
    input  ctx_cfg_t                        i_ctx_cfg         [NUM_CTX],
    input  logic                            i_maint_valid,
    output logic                            o_maint_ready,
    input  tc_maint_t                       i_maint,
    input  logic                            i_swap_valid,
    input  logic           [     CTX_W-1:0] i_swap_ctx,
    input  line_addr_t                      i_swap_old_base,
    output logic           [   NUM_CTX-1:0] o_swap_pending,
    output logic                            o_poison_valid,
    output logic           [   NUM_CTX-1:0] o_poison_ctx,
    output logic           [ NUM_SITES-1:0] o_site_clean,
    output logic                            o_touch_done_valid,
    output tc_touch_done_t                  o_touch_done,
    output logic                            o_arvalid,
    input  logic                            i_arready,
    output logic           [   TC_ID_W-1:0] o_arid,
    output logic           [AXI_ADDR_W-1:0] o_araddr,
    output logic           [           7:0] o_arlen,
    output logic           [           2:0] o_arsize,
    output logic           [           1:0] o_arburst,
    input  logic                            i_rvalid,
    output logic                            o_rready,
    input  logic           [   TC_ID_W-1:0] i_rid,
    input  logic           [AXI_DATA_W-1:0] i_rdata,
    input  logic           [           1:0] i_rresp,
    input  logic                            i_rlast
);

  // Issue stage
  tc_op_t                                         op;
  install_phase_e                                 install_phase_r;
  line_addr_t                                     install_line_r;
  ctx_id_t                                        install_ctx_r;
  mshr_idx_t                                      install_mshr_r;

  // Order queues
  logic           [TC_STREAMS-1:0]                order_empty;
  logic           [TC_STREAMS-1:0][ORDER_IDX_W:0] order_count;
  logic           [TC_STREAMS-1:0]                order_epoch;
  logic           [TC_STREAMS-1:0]                issue_valid;
  logic           [TC_STREAMS-1:0]                issue_epoch;
  logic           [TC_STREAMS-1:0]                issue_error;
  ctx_id_t                                        issue_ctx        [TC_STREAMS];
  beat_addr_t                                     issue_addr       [TC_STREAMS];
  order_idx_t                                     issue_entry      [TC_STREAMS];
  logic           [TC_STREAMS-1:0]                issue_take;
  logic           [TC_STREAMS-1:0]                fetch_valid;
  ctx_id_t                                        fetch_ctx        [TC_STREAMS];
  beat_addr_t                                     fetch_addr       [TC_STREAMS];
  order_idx_t                                     fetch_slot_entry [TC_STREAMS];
  logic           [TC_STREAMS-1:0]                fetch_take;
  logic           [TC_STREAMS-1:0][          1:0] read_flight;

  // Decision stage
  logic                                           push;
  logic                                           push_epoch;
  stream_id_t                                     push_stream;
  ctx_id_t                                        push_ctx;
  beat_addr_t                                     push_addr;
  entry_state_e                                   push_state;
  mshr_idx_t                                      push_mshr;
  logic                                           rewind;
  stream_id_t                                     rewind_stream;
  order_idx_t                                     rewind_entry;
  entry_state_e                                   rewind_state;
  mshr_idx_t                                      rewind_mshr;
  logic                                           pop;
  stream_id_t                                     pop_stream;
  order_idx_t                                     pop_entry;
  logic                                           fetch;
  stream_id_t                                     fetch_stream;
  order_idx_t                                     fetch_entry;
  entry_state_e                                   fetch_state;
  mshr_idx_t                                      fetch_mshr;
  logic                                           resolve;
  mshr_idx_t                                      resolve_mshr;
  logic                                           resolve_error;

  // Miss registers
  line_addr_t                                     match_line;
  ctx_id_t                                        match_ctx;
  logic                                           match_valid;
  mshr_idx_t                                      match_idx;
  logic                                           free_valid;
  mshr_idx_t                                      free_idx;
  logic                                           alloc;
  logic                                           alloc_read;
  logic           [MSHR_CNT_W-1:0]                prefetch_held;
  logic           [MSHR_CNT_W-1:0]                touch_held;
  logic           [MSHR_CNT_W-1:0]                free_count;
  logic           [MSHR_CNT_W-1:0]                shared_held;
  logic                                           reads_waiting;
  logic                                           touch_room;
  logic           [TC_STREAMS-1:0]                alloc_hold;
  logic                                           run_held;
  logic                                           run_waits;
  logic                                           merge;
  mshr_idx_t                                      merge_idx;
  logic                                           resolve_valid;
  mshr_idx_t                                      resolve_idx;
  line_addr_t                                     resolve_line;
  ctx_id_t                                        resolve_ctx;
  logic                                           resolve_take;
  logic                                           retire;
  mshr_idx_t                                      retire_idx;
  ctx_mask_t                                      retire_bits;
  logic                                           retire_drop;
  logic                                           retire_err;
  logic           [ LINE_BITS-1:0]                retire_data;
  ctx_mask_t                                      bits_any;

  // Maintenance
  logic                                           flash;
  logic                                           flash_site_mode;
  ctx_id_t                                        flash_ctx;
  site_id_t                                       flash_site;
  ctx_mask_t                                      flash_mask;
  logic                                           mark;
  line_addr_t                                     mark_base;
  ctx_id_t                                        mark_ctx;
  logic                                           maint_op_valid;
  tc_op_t                                         maint_op;
  logic                                           maint_take;
  logic                                           touch_seen;
  ctx_id_t                                        touch_ctx;
  logic                                           touch_epoch;
  logic                                           touch_again;
  logic                                           touch_fresh_ok;
  ctx_mask_t                                      touch_kill;
  logic           [  TC_MSHRS-1:0]                drop;
  logic                                           touch_retry;
  line_addr_t                                     touch_retry_line;
  logic                                           touch_mshr;
  mshr_idx_t                                      touch_mshr_idx;
  logic                                           probe_seen;

  // Site status
  logic           [ NUM_SITES-1:0]                site_used;
  logic           [ NUM_SITES-1:0]                site_bits;
  logic           [ NUM_SITES-1:0]                site_clean_r;

  // ---------------------------------------------------------------------------
  // Order queues
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < TC_STREAMS; k++) begin : g_order
    saw_tc_order u_order (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_push            (push && (push_stream == stream_id_t'(k))),
        .i_push_ctx        (push_ctx),
        .i_push_addr       (push_addr),
        .i_push_epoch      (push_epoch),
        .i_push_state      (push_state),
        .i_push_mshr       (push_mshr),
        .o_empty           (order_empty[k]),
        .o_count           (order_count[k]),
        .o_issue_valid     (issue_valid[k]),
        .o_issue_error     (issue_error[k]),
        .o_issue_ctx       (issue_ctx[k]),
        .o_issue_addr      (issue_addr[k]),
        .o_issue_entry     (issue_entry[k]),
        .o_epoch           (order_epoch[k]),
        .o_issue_epoch     (issue_epoch[k]),
        .i_issue_take      (issue_take[k]),
        .i_pop             (pop && (pop_stream == stream_id_t'(k))),
        .i_pop_entry       (pop_entry),
        .i_rewind          (rewind && (rewind_stream == stream_id_t'(k))),
        .i_rewind_entry    (rewind_entry),
        .i_rewind_state    (rewind_state),
        .i_rewind_mshr     (rewind_mshr),
        .i_resolve         (resolve),
        .i_resolve_mshr    (resolve_mshr),
        .i_resolve_error   (resolve_error),
        .o_fetch_valid     (fetch_valid[k]),
        .o_fetch_ctx       (fetch_ctx[k]),
        .o_fetch_addr      (fetch_addr[k]),
        .o_fetch_entry     (fetch_slot_entry[k]),
        .i_fetch_take      (fetch_take[k]),
        .i_fetch_done      (fetch && (fetch_stream == stream_id_t'(k))),
        .i_fetch_done_entry(fetch_entry),
        .i_fetch_state     (fetch_state),
        .i_fetch_mshr      (fetch_mshr),
        .i_flash           (flash),
        .i_flash_mask      (flash_mask),
        .i_cancel          (i_cancel[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Read buffer and issue stage
  // ---------------------------------------------------------------------------
  saw_tc_issue u_issue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_valid     (i_rd_valid),
      .o_rd_ready     (o_rd_ready),
      .i_rd           (i_rd),
      .i_cancel       (i_cancel),
      .i_order_count  (order_count),
      .i_read_flight  (read_flight),
      .i_order_empty  (order_empty),
      .i_install_phase(install_phase_r),
      .i_install_line (install_line_r),
      .i_install_ctx  (install_ctx_r),
      .i_install_mshr (install_mshr_r),
      .i_resolve_valid(resolve_valid),
      .i_resolve_idx  (resolve_idx),
      .i_resolve_line (resolve_line),
      .i_resolve_ctx  (resolve_ctx),
      .o_resolve_take (resolve_take),
      .i_issue_valid  (issue_valid),
      .i_issue_error  (issue_error),
      .i_issue_ctx    (issue_ctx),
      .i_issue_addr   (issue_addr),
      .i_issue_entry  (issue_entry),
      .i_order_epoch  (order_epoch),
      .i_issue_epoch  (issue_epoch),
      .o_issue_take   (issue_take),
      .i_fetch_valid  (fetch_valid),
      .i_fetch_ctx    (fetch_ctx),
      .i_fetch_addr   (fetch_addr),
      .i_fetch_entry  (fetch_slot_entry),
      .o_fetch_take   (fetch_take),
      .i_alloc_hold   (alloc_hold),
      .i_free_valid   (free_valid),
      .i_run_valid    (i_run_valid),
      .i_run_slot     (i_run_slot),
      .i_maint_valid  (maint_op_valid),
      .i_maint_op     (maint_op),
      .o_maint_take   (maint_take),
      .o_op           (op)
  );

  // Install pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      install_phase_r <= INSTALL_IDLE;
      install_line_r  <= '0;
      install_ctx_r   <= '0;
      install_mshr_r  <= '0;
    end else begin
      case (install_phase_r)
        INSTALL_IDLE:   install_phase_r <= resolve_take ? INSTALL_UPPER : INSTALL_IDLE;
        INSTALL_UPPER:  install_phase_r <= INSTALL_BUBBLE;
        INSTALL_BUBBLE: install_phase_r <= INSTALL_IDLE;
        default:        install_phase_r <= INSTALL_IDLE;
      endcase
      if (resolve_take) begin
        install_line_r <= resolve_line;
        install_ctx_r  <= resolve_ctx;
        install_mshr_r <= resolve_idx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup pipeline
  // ---------------------------------------------------------------------------
  saw_tc_lookup u_lookup (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_op              (op),
      .o_read_flight     (read_flight),
      .i_flash           (flash),
      .i_flash_site_mode (flash_site_mode),
      .i_flash_ctx       (flash_ctx),
      .i_flash_site      (flash_site),
      .i_flash_mask      (flash_mask),
      .i_order_empty     (order_empty),
      .i_order_epoch     (order_epoch),
      .i_cancel          (i_cancel),
      .o_push            (push),
      .o_push_stream     (push_stream),
      .o_push_ctx        (push_ctx),
      .o_push_addr       (push_addr),
      .o_push_epoch      (push_epoch),
      .o_push_state      (push_state),
      .o_push_mshr       (push_mshr),
      .o_rewind          (rewind),
      .o_rewind_stream   (rewind_stream),
      .o_rewind_entry    (rewind_entry),
      .o_rewind_state    (rewind_state),
      .o_rewind_mshr     (rewind_mshr),
      .o_fetch           (fetch),
      .o_fetch_stream    (fetch_stream),
      .o_fetch_entry     (fetch_entry),
      .o_fetch_state     (fetch_state),
      .o_fetch_mshr      (fetch_mshr),
      .o_pop             (pop),
      .o_pop_stream      (pop_stream),
      .o_pop_entry       (pop_entry),
      .o_resolve         (resolve),
      .o_resolve_mshr    (resolve_mshr),
      .o_resolve_error   (resolve_error),
      .o_match_line      (match_line),
      .o_match_ctx       (match_ctx),
      .i_match_valid     (match_valid),
      .i_match_idx       (match_idx),
      .i_free_valid      (free_valid),
      .i_free_idx        (free_idx),
      .i_alloc_hold      (alloc_hold),
      .i_touch_room      (touch_room),
      .i_touch_fresh_ok  (touch_fresh_ok),
      .i_touch_kill      (touch_kill),
      .o_alloc           (alloc),
      .o_merge           (merge),
      .o_merge_idx       (merge_idx),
      .o_retire          (retire),
      .o_retire_idx      (retire_idx),
      .i_retire_bits     (retire_bits),
      .i_retire_drop     (retire_drop),
      .i_retire_err      (retire_err),
      .i_retire_data     (retire_data),
      .o_touch_seen      (touch_seen),
      .o_touch_ctx       (touch_ctx),
      .o_touch_epoch     (touch_epoch),
      .o_touch_again     (touch_again),
      .o_touch_retry     (touch_retry),
      .o_touch_retry_line(touch_retry_line),
      .o_touch_mshr      (touch_mshr),
      .o_touch_mshr_idx  (touch_mshr_idx),
      .o_probe_seen      (probe_seen),
      .o_poison_valid    (o_poison_valid),
      .o_poison_ctx      (o_poison_ctx),
      .o_rsp_valid       (o_rsp_valid),
      .o_rsp             (o_rsp),
      .o_site_used       (site_used)
  );

  // ---------------------------------------------------------------------------
  // Miss registers and fill master
  // ---------------------------------------------------------------------------
  saw_tc_mshr u_mshr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_match_line   (match_line),
      .i_match_ctx    (match_ctx),
      .o_match_valid  (match_valid),
      .o_match_idx    (match_idx),
      .o_free_valid   (free_valid),
      .o_free_idx     (free_idx),
      .o_free_count   (free_count),
      .i_alloc        (alloc),
      .i_alloc_read   (alloc_read),
      .i_alloc_stream (push_stream),
      .i_run_valid    (i_run_valid),
      .i_run_stream   (stream_id_t'(i_run_slot)),
      .o_prefetch_held(prefetch_held),
      .o_touch_held   (touch_held),
      .o_run_held     (run_held),
      .i_merge        (merge),
      .i_merge_idx    (merge_idx),
      .o_resolve_valid(resolve_valid),
      .o_resolve_idx  (resolve_idx),
      .o_resolve_line (resolve_line),
      .o_resolve_ctx  (resolve_ctx),
      .i_resolve_take (resolve_take),
      .i_retire       (retire),
      .i_retire_idx   (retire_idx),
      .o_retire_bits  (retire_bits),
      .o_retire_drop  (retire_drop),
      .o_retire_err   (retire_err),
      .o_retire_data  (retire_data),
      .i_clear        (flash),
      .i_clear_mask   (flash_mask),
      .i_mark         (mark),
      .i_mark_base    (mark_base),
      .i_mark_ctx     (mark_ctx),
      .i_drop         (drop),
      .o_bits_any     (bits_any),
      .o_arvalid      (o_arvalid),
      .i_arready      (i_arready),
      .o_arid         (o_arid),
      .o_araddr       (o_araddr),
      .o_arlen        (o_arlen),
      .o_arsize       (o_arsize),
      .o_arburst      (o_arburst),
      .i_rvalid       (i_rvalid),
      .o_rready       (o_rready),
      .i_rid          (i_rid),
      .i_rdata        (i_rdata),
      .i_rresp        (i_rresp),
      .i_rlast        (i_rlast)
  );

  // ---------------------------------------------------------------------------
  // Miss register shares of prefetches and touches
  // ---------------------------------------------------------------------------
  // Every slot but the running one reads ahead. While a pulse runs, a
  // prefetch or touch miss takes a register only while no read of the
  // running slot waits for a fill or a register, and never beyond the shares,
  // because a fill once started cannot be given back when the running pulse
  // misses next. A touch also waits for every read that may take a register.
  assign alloc_read  = alloc && !touch_mshr;
  assign run_waits   = i_run_valid && (run_held || !order_empty[i_run_slot]);
  assign shared_held = prefetch_held + touch_held;

  always_comb begin
    for (int k = 0; k < TC_STREAMS; k++) begin
      alloc_hold[k] = i_run_valid && (stream_id_t'(k) != stream_id_t'(i_run_slot)) &&
          (run_waits || (shared_held >= MSHR_CNT_W'(PREFETCH_MSHRS)));
    end
  end

  assign reads_waiting = |(fetch_valid & ~alloc_hold & ~i_cancel);
  assign touch_room = !reads_waiting && (!i_run_valid || (!run_waits &&
      (touch_held < MSHR_CNT_W'(TOUCH_MSHRS)) && (shared_held < MSHR_CNT_W'(PREFETCH_MSHRS))));

  // ---------------------------------------------------------------------------
  // Maintenance, touches and purges
  // ---------------------------------------------------------------------------
  saw_tc_maint u_maint (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_maint_valid     (i_maint_valid),
      .o_maint_ready     (o_maint_ready),
      .i_maint           (i_maint),
      .i_swap_valid      (i_swap_valid),
      .i_swap_ctx        (i_swap_ctx),
      .i_swap_old_base   (i_swap_old_base),
      .o_swap_pending    (o_swap_pending),
      .i_slot_base_valid (i_slot_base_valid),
      .i_slot_base       (i_slot_base),
      .i_ctx_cfg         (i_ctx_cfg),
      .o_flash           (flash),
      .o_flash_site_mode (flash_site_mode),
      .o_flash_ctx       (flash_ctx),
      .o_flash_site      (flash_site),
      .o_flash_mask      (flash_mask),
      .o_mark            (mark),
      .o_mark_base       (mark_base),
      .o_mark_ctx        (mark_ctx),
      .o_op_valid        (maint_op_valid),
      .o_op              (maint_op),
      .i_op_take         (maint_take),
      .i_touch_seen      (touch_seen),
      .i_touch_ctx       (touch_ctx),
      .i_touch_epoch     (touch_epoch),
      .i_touch_again     (touch_again),
      .i_touch_retry     (touch_retry),
      .i_touch_retry_line(touch_retry_line),
      .i_touch_mshr      (touch_mshr),
      .i_touch_mshr_idx  (touch_mshr_idx),
      .i_touch_room      (touch_room && (free_count != '0)),
      .o_touch_fresh_ok  (touch_fresh_ok),
      .o_touch_kill      (touch_kill),
      .o_drop            (drop),
      .o_touch_done_valid(o_touch_done_valid),
      .o_touch_done      (o_touch_done),
      .i_probe_seen      (probe_seen),
      .i_retire          (retire),
      .i_retire_idx      (retire_idx),
      .i_retire_bits     (retire_bits),
      .i_retire_drop     (retire_drop),
      .i_retire_err      (retire_err)
  );

  // ---------------------------------------------------------------------------
  // Site status
  // ---------------------------------------------------------------------------
  always_comb begin
    site_bits = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (bits_any[c]) begin
        site_bits[ctx_site(ctx_id_t'(c))] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      site_clean_r <= '0;
    end else begin
      site_clean_r <= ~(site_used | site_bits);
    end
  end

  assign o_site_clean = site_clean_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A site counts as flushed from its invalidate until a request of one of
  // its contexts enters the pipeline again.
  logic [NUM_SITES-1:0] flushed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flushed_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SITES; s++) begin
        if (flash && flash_site_mode && (flash_site == site_id_t'(s))) begin
          flushed_r[s] <= 1'b1;
        end else if (((op.kind == OP_READ) || (op.kind == OP_TOUCH)) && (ctx_site(
                op.ctx
            ) == site_id_t'(s))) begin
          flushed_r[s] <= 1'b0;
        end
      end
    end
  end

  // Reads owed per slot and epoch. A cancel writes off what its slot still
  // owes. Only a beat already past the decision stage may answer a
  // written-off read, in the cycle after the cancel, and every read is
  // answered at most once under the tag it was issued with.
  int unsigned owed_r      [SLOTS][2];
  int unsigned written_r   [SLOTS][2];
  logic        rsp_owed;
  logic        rsp_written;

  assign rsp_owed    = o_rsp_valid && (owed_r[o_rsp.slot][o_rsp.epoch] != 0);
  assign rsp_written = o_rsp_valid && (written_r[o_rsp.slot][o_rsp.epoch] != 0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < SLOTS; k++) begin
        owed_r[k]    <= '{0, 0};
        written_r[k] <= '{0, 0};
      end
    end else begin
      for (int k = 0; k < SLOTS; k++) begin
        for (int e = 0; e < 2; e++) begin
          int unsigned owed;
          owed = owed_r[k][e];
          if (i_rd_valid && o_rd_ready && (i_rd.slot == slot_t'(k)) && (i_rd.epoch == 1'(e))) begin
            owed++;
          end
          if (o_rsp_valid && (o_rsp.slot == slot_t'(k)) && (o_rsp.epoch == 1'(e)) &&
              (written_r[k][e] == 0) && (owed != 0)) begin
            owed--;
          end
          owed_r[k][e]    <= i_cancel[k] ? 0 : owed;
          written_r[k][e] <= i_cancel[k] ? owed : 0;
        end
      end
    end
  end

  a_rsp_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> rsp_written || rsp_owed);

  a_prefetch_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   alloc && alloc_read && i_run_valid && push_stream != stream_id_t'(i_run_slot)
                   |-> shared_held < MSHR_CNT_W'(PREFETCH_MSHRS) && !run_waits);

  a_touch_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   alloc && touch_mshr && i_run_valid
                   |-> touch_held < MSHR_CNT_W'(TOUCH_MSHRS) &&
                   shared_held < MSHR_CNT_W'(PREFETCH_MSHRS) && !run_waits);

  a_touch_behind_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc && touch_mshr |-> touch_room);

  // Touches hold at most their share in every cycle of a pulse, once the
  // registers they took with the correlator empty have freed
  logic idle_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_taken_r <= 1'b0;
    end else if (!i_run_valid) begin
      idle_taken_r <= 32'(touch_held) + 32'(alloc && touch_mshr) > TOUCH_MSHRS;
    end else if (touch_held <= MSHR_CNT_W'(TOUCH_MSHRS)) begin
      idle_taken_r <= 1'b0;
    end
  end

  a_run_shares :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_run_valid && !idle_taken_r |-> touch_held <= MSHR_CNT_W'(TOUCH_MSHRS));

  a_maint_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_maint_valid && !o_maint_ready |=> $stable(
      i_maint
  ) && i_maint_valid);

  a_flushed_site_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   flushed_r != '0 |-> ((site_used | site_bits) & flushed_r) == '0);

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> ##1 !o_rd_ready && !o_maint_ready
                                                 && !o_arvalid && !o_rsp_valid && !o_rready);

  // A site invalidate reaches the lines and miss bits of that site only
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_flash_check
    site_id_t owner;
    assign owner = ctx_site(CTX_W'(c));

    a_flash_own_site :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     flash && flash_site_mode && flash_mask[c] |-> owner == flash_site);
  end
`endif

endmodule
