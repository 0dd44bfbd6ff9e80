// =============================================================================
// saw_fv_tc_exclusive.sv : exclusive line ownership in the whole cache
// =============================================================================

module saw_fv_tc_exclusive
  import saw_pkg::*;
  import saw_tc_pkg::*;
#(
    parameter int unsigned SET_W = 3,
    parameter int unsigned TAG_W = 2
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_rd_valid,
    input slot_t                                 i_rd_slot,
    input logic                                  i_rd_epoch,
    input ctx_id_t                               i_rd_ctx,
    input logic         [  TAG_W-1:0]            i_rd_tag,
    input logic         [  SET_W-1:0]            i_rd_set,
    input logic                                  i_rd_half,
    input logic                                  i_run_valid,
    input slot_t                                 i_run_slot,
    input logic         [  SLOTS-1:0]            i_cancel,
    input logic                                  i_maint_valid,
    input tc_maint_op_e                          i_maint_op,
    input ctx_id_t                               i_maint_ctx,
    input site_id_t                              i_maint_site,
    input logic                                  i_swap_valid,
    input ctx_id_t                               i_swap_ctx,
    input logic         [  TAG_W-1:0]            i_swap_tag,
    input logic         [  SLOTS-1:0]            i_slot_valid,
    input logic         [  SLOTS-1:0][TAG_W-1:0] i_slot_tag,
    input logic         [NUM_CTX-1:0][TAG_W-1:0] i_base_tag,
    input gen_t                                  i_maint_gen,
    input gen_t         [NUM_CTX-1:0]            i_ctx_gen,
    input logic                                  i_arready,
    input logic                                  i_rvalid,
    input logic         [TC_ID_W-1:0]            i_rid,
    input axi_resp_e                             i_rresp
);

  localparam int unsigned SETS = 1 << SET_W;
  localparam int unsigned SKEW_W = CTX_W;
  localparam int unsigned TAG_SETS = SETS << SKEW_W;

  typedef logic [TAG_W-1:0] small_tag_t;
  typedef logic [$clog2(TAG_SETS)-1:0] tag_set_t;

  // Line addresses use a few tags in the low sets. A template starts at set 0
  // and covers TMPL_LINES consecutive sets. The context skew moves each copy
  // into the top index bits, so the cache uses SETS sets per context.
  function automatic line_addr_t line_of(input small_tag_t tag, input logic [SET_W-1:0] set);
    tc_line_t line;
    line.tag = tc_tag_t'(tag);
    line.set = tc_set_t'(set);
    return line_addr_t'(line);
  endfunction

  // Tag RAM rows are the sets in use, the low SET_W index bits under each
  // context skew
  function automatic tag_set_t tag_set(input tc_set_t set);
    return {set[TC_SET_W-1-:SKEW_W], set[SET_W-1:0]};
  endfunction

  function automatic tc_set_t cache_set(input tag_set_t row);
    return tc_set_t'({row[SET_W+:SKEW_W], {(TC_SET_W - SKEW_W - SET_W) {1'b0}}, row[SET_W-1:0]});
  endfunction

  function automatic logic set_used(input tc_set_t set);
    return set[TC_SET_W-SKEW_W-1:SET_W] == '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Context templates
  // ---------------------------------------------------------------------------
  small_tag_t               base_r        [NUM_CTX];
  ctx_cfg_t                 ctx_cfg       [NUM_CTX];
  line_addr_t               slot_base     [  SLOTS];
  line_addr_t               swap_old_base;
  logic       [NUM_CTX-1:0] swap_pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        base_r[c] <= i_base_tag[c];
      end
    end else if (i_swap_valid) begin
      base_r[i_swap_ctx] <= i_swap_tag;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_cfg[c]           = '0;
      ctx_cfg[c].tmpl_base = line_of(base_r[c], '0);
      ctx_cfg[c].gen       = i_ctx_gen[c];
    end
    for (int k = 0; k < SLOTS; k++) begin
      slot_base[k] = line_of(i_slot_tag[k], '0);
    end
    swap_old_base = line_of(base_r[i_swap_ctx], '0);
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  tc_req_t   rd;
  tc_maint_t maint;

  assign rd.slot    = i_rd_slot;
  assign rd.epoch   = i_rd_epoch;
  assign rd.ctx     = i_rd_ctx;
  assign rd.addr    = {line_of(i_rd_tag, i_rd_set), i_rd_half};
  assign maint.op   = i_maint_op;
  assign maint.ctx  = i_maint_ctx;
  assign maint.site = i_maint_site;
  assign maint.base = line_of(base_r[i_maint_ctx], '0);
  assign maint.gen  = i_maint_gen;

  `include "saw_fv_tc_exclusive_common.svh"

  // No purges
  always_comb begin
    if (i_rst_n && i_maint_valid) begin
      assume (i_maint_op != TCM_PURGE);
    end
  end

  // Tag RAM accesses stay in the sets in use
  always_comb begin
    if (i_rst_n && (u_tc.u_lookup.tag_en != '0)) begin
      a_tag_sets : assert (set_used(u_tc.u_lookup.tag_addr));
    end
  end

  // ---------------------------------------------------------------------------
  // Completed invalidates
  // ---------------------------------------------------------------------------
  // A site or context counts as invalidated from its flash until a read of it
  // enters the lookup or a touch of it is accepted again.
  logic [NUM_SITES-1:0] site_gone_r;
  logic [  NUM_CTX-1:0] ctx_gone_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      site_gone_r <= '0;
      ctx_gone_r  <= '0;
    end else begin
      for (int s = 0; s < NUM_SITES; s++) begin
        if (u_tc.flash && u_tc.flash_site_mode && (u_tc.flash_site == site_id_t'(s))) begin
          site_gone_r[s] <= 1'b1;
        end else if (((u_tc.op.kind == OP_READ) && (ctx_site(
                u_tc.op.ctx
            ) == site_id_t'(s))) || (touch_accept && (ctx_site(
                i_maint_ctx
            ) == site_id_t'(s)))) begin
          site_gone_r[s] <= 1'b0;
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (u_tc.flash && !u_tc.flash_site_mode && (u_tc.flash_ctx == ctx_id_t'(c))) begin
          ctx_gone_r[c] <= 1'b1;
        end else if (((u_tc.op.kind == OP_READ) && (u_tc.op.ctx == ctx_id_t'(c)))
                     || (touch_accept && (i_maint_ctx == ctx_id_t'(c)))) begin
          ctx_gone_r[c] <= 1'b0;
        end
      end
    end
  end

  function automatic logic gone(input ctx_id_t ctx);
    return ctx_gone_r[ctx] || site_gone_r[ctx_site(ctx)];
  endfunction

  // ---------------------------------------------------------------------------
  // Invariants for induction
  // ---------------------------------------------------------------------------
  // Every request of a context that is still live in the cache postdates its
  // last invalidate: queued reads, touches and operations in the lookup
  // pipeline that are not marked aborted.
  function automatic logic live_op(input tc_op_t op);
    return ((op.kind == OP_READ) || (op.kind == OP_REPLAY) || (op.kind == OP_TOUCH) ||
            (op.kind == OP_FETCH)) && !op.aborted;
  endfunction

  logic queue_ok;
  logic touch_ok;
  logic pipe_ok;
  logic addr_ok;
  logic range_ok;
  logic fill_ok;

  // A pending address phase names a register waiting for it, and the bursts
  // the harness sees open are those of the registers taking data, with the
  // same beat count
  always_comb begin
    fill_ok = !u_tc.u_mshr.ar_valid_r || (u_tc.u_mshr.state_r[u_tc.u_mshr.ar_idx_r] == MSHR_ADDR);
    for (int m = 0; m < TC_MSHRS; m++) begin
      fill_ok = fill_ok && (burst_open_r[m] == (u_tc.u_mshr.state_r[m] == MSHR_DATA));
      fill_ok = fill_ok && (!burst_open_r[m] || (burst_beat_r[m] == u_tc.u_mshr.beat_r[m]));
    end
  end

  // Every slot and stream number held in the cache names one of the slots
  function automatic logic slot_ok(input logic [1:0] slot);
    return 32'(slot) < TC_STREAMS;
  endfunction

  always_comb begin
    range_ok = slot_ok(u_tc.u_issue.u_replay_arb.last_r);
    for (int m = 0; m < TC_MSHRS; m++) begin
      range_ok = range_ok && slot_ok(u_tc.u_mshr.stream_r[m]);
    end
    range_ok = range_ok &&
        (!has_stream(u_tc.u_lookup.s1_r.kind) || slot_ok(u_tc.u_lookup.s1_r.stream));
    range_ok = range_ok &&
        (!has_stream(u_tc.u_lookup.s2_r.kind) || slot_ok(u_tc.u_lookup.s2_r.stream));
    range_ok = range_ok && (!u_tc.u_issue.u_skid.out_valid_r ||
                            slot_ok(u_tc.u_issue.u_skid.out_data_r[$bits(tc_req_t)-1-:2]));
    range_ok = range_ok && (!u_tc.u_issue.u_skid.skid_valid_r ||
                            slot_ok(u_tc.u_issue.u_skid.skid_data_r[$bits(tc_req_t)-1-:2]));
  end

  // Every line address held in the cache lies in the modelled sets, and
  // every template base starts a set group. Purge state 2 is PURGE_PROBE.
  function automatic logic line_ok(input line_addr_t line);
    return line[TC_SET_W-1:SET_W] == '0;
  endfunction

  function automatic logic base_ok(input line_addr_t line);
    return line[TC_SET_W-1:0] == '0;
  endfunction

  always_comb begin
    addr_ok = 1'b1;
    for (int m = 0; m < TC_MSHRS; m++) begin
      addr_ok = addr_ok && line_ok(u_tc.u_mshr.line_r[m]);
    end
    for (int e = 0; e < ORDER_DEPTH; e++) begin
      addr_ok = addr_ok && ((u_tc.g_order[0].u_order.state_r[e] == ENT_ERROR) ||
                            line_ok(line_addr_t'(u_tc.g_order[0].u_order.addr_r[e] >> 1)));
      addr_ok = addr_ok && ((u_tc.g_order[1].u_order.state_r[e] == ENT_ERROR) ||
                            line_ok(line_addr_t'(u_tc.g_order[1].u_order.addr_r[e] >> 1)));
      addr_ok = addr_ok && ((u_tc.g_order[2].u_order.state_r[e] == ENT_ERROR) ||
                            line_ok(line_addr_t'(u_tc.g_order[2].u_order.addr_r[e] >> 1)));
    end
    addr_ok = addr_ok &&
        (!needs_lookup(u_tc.u_lookup.s1_r.kind) || line_ok(line_addr_t'(u_tc.u_lookup.s1_r.line)));
    addr_ok = addr_ok &&
        (!needs_lookup(u_tc.u_lookup.s2_r.kind) || line_ok(line_addr_t'(u_tc.u_lookup.s2_r.line)));
    addr_ok = addr_ok && (!u_tc.u_issue.u_skid.out_valid_r || line_ok(
                          line_addr_t'(u_tc.u_issue.u_skid.out_data_r[$bits(beat_addr_t)-1:1])));
    addr_ok = addr_ok && (!u_tc.u_issue.u_skid.skid_valid_r || line_ok(
                          line_addr_t'(u_tc.u_issue.u_skid.skid_data_r[$bits(beat_addr_t)-1:1])));
    for (int t = 0; t < NUM_SITES; t++) begin
      addr_ok = addr_ok && base_ok(u_tc.u_maint.walk_base_r[t]) &&
          (u_tc.u_maint.walk_next_r[t] <= TOUCH_CNT_W'(TMPL_LINES)) &&
          (u_tc.u_maint.walk_line_r[t] ==
           u_tc.u_maint.walk_base_r[t] + line_addr_t'(u_tc.u_maint.walk_next_r[t]));
    end
    addr_ok = addr_ok && base_ok(u_tc.u_maint.maint_r.base);
    addr_ok = addr_ok && base_ok(u_tc.u_maint.purge_base_r) && base_ok(
        u_tc.u_maint.request_base_r) && (u_tc.u_maint.purge_next_r <= TOUCH_CNT_W'(TMPL_LINES)) &&
        ((u_tc.u_maint.purge_state_r != 2'd2) ||
         (u_tc.u_maint.purge_next_r < TOUCH_CNT_W'(TMPL_LINES)));
    for (int c = 0; c < NUM_CTX; c++) begin
      addr_ok = addr_ok && base_ok(u_tc.u_maint.old_base_r[c]);
    end
    for (int i = 0; i < RETRY_DEPTH; i++) begin
      if (i < int'(u_tc.u_maint.g_walk[0].u_retry.count_r)) begin
        addr_ok = addr_ok && line_ok(u_tc.u_maint.g_walk[0].u_retry.mem_r[
                                     2'(u_tc.u_maint.g_walk[0].u_retry.rd_ptr_r+2'(i))]);
      end
      if (i < int'(u_tc.u_maint.g_walk[1].u_retry.count_r)) begin
        addr_ok = addr_ok && line_ok(u_tc.u_maint.g_walk[1].u_retry.mem_r[
                                     2'(u_tc.u_maint.g_walk[1].u_retry.rd_ptr_r+2'(i))]);
      end
    end
  end

  always_comb begin
    queue_ok = 1'b1;
    for (int e = 0; e < ORDER_DEPTH; e++) begin
      if ((u_tc.g_order[0].u_order.state_r[e] != ENT_ERROR) && gone(
              u_tc.g_order[0].u_order.ctx_r[e]
          )) begin
        queue_ok = 1'b0;
      end
      if ((u_tc.g_order[1].u_order.state_r[e] != ENT_ERROR) && gone(
              u_tc.g_order[1].u_order.ctx_r[e]
          )) begin
        queue_ok = 1'b0;
      end
      if ((u_tc.g_order[2].u_order.state_r[e] != ENT_ERROR) && gone(
              u_tc.g_order[2].u_order.ctx_r[e]
          )) begin
        queue_ok = 1'b0;
      end
    end

    // Walk states 1 and 2 are WALK_HOLD and WALK_RUN
    touch_ok = 1'b1;
    for (int t = 0; t < NUM_SITES; t++) begin
      if (((u_tc.u_maint.walk_state_r[t] == 2'd1) || (u_tc.u_maint.walk_state_r[t] == 2'd2)) &&
          gone(
              u_tc.u_maint.walk_ctx_r[t]
          )) begin
        touch_ok = 1'b0;
      end
    end
    if (u_tc.u_maint.maint_valid_r && (u_tc.u_maint.maint_r.op == TCM_TOUCH) && gone(
            u_tc.u_maint.maint_r.ctx
        )) begin
      touch_ok = 1'b0;
    end

    pipe_ok = !(live_op(u_tc.u_lookup.s1_r) && gone(u_tc.u_lookup.s1_r.ctx)) &&
        !(live_op(u_tc.u_lookup.s2_r) && gone(u_tc.u_lookup.s2_r.ctx));
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic sets_ok;

  // Only the modelled sets hold lines
  always_comb begin
    sets_ok = 1'b1;
    for (int s = 0; s < TC_SETS; s++) begin
      if (!set_used(tc_set_t'(s)) && (u_tc.u_lookup.u_repl.valid_r[s] != '0)) begin
        sets_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      a_owner_site : assert (owner_ok && sets_ok);
      a_gone_queued : assert (queue_ok);
      a_gone_touch : assert (touch_ok);
      a_gone_pipeline : assert (pipe_ok);
      a_addr_range : assert (addr_ok);
      a_slot_range : assert (range_ok);
      a_fill_state : assert (fill_ok);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (i_rst_n && started_r) begin
      c_install : cover (u_tc.u_lookup.install);
      c_site_flash :
      cover (u_tc.flash && u_tc.flash_site_mode && (u_tc.u_lookup.u_repl.valid_r[0] != '0));
      c_merge : cover (u_tc.merge && u_tc.u_mshr.want_r[u_tc.merge_idx]);
      c_drop : cover (u_tc.u_lookup.o_retire && u_tc.retire_drop);
    end
  end

endmodule
