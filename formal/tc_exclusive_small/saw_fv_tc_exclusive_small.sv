// =============================================================================
// saw_fv_tc_exclusive_small.sv : exclusive line ownership, reduced cache
// =============================================================================

module saw_fv_tc_exclusive_small
  import saw_pkg::*;
  import saw_tc_pkg::*;
#(
    parameter bit INVARIANTS = 1'b0
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_rd_valid,
    input tc_req_t                    i_rd,
    input logic                       i_run_valid,
    input slot_t                      i_run_slot,
    input logic         [  SLOTS-1:0] i_cancel,
    input logic                       i_maint_valid,
    input tc_maint_op_e               i_maint_op,
    input ctx_id_t                    i_maint_ctx,
    input site_id_t                   i_maint_site,
    input line_addr_t                 i_maint_base,
    input gen_t                       i_maint_gen,
    input gen_t         [NUM_CTX-1:0] i_ctx_gen,
    input logic                       i_swap_valid,
    input ctx_id_t                    i_swap_ctx,
    input line_addr_t                 i_swap_old_base,
    input logic         [  SLOTS-1:0] i_slot_valid,
    input line_addr_t   [  SLOTS-1:0] i_slot_base,
    input logic                       i_arready,
    input logic                       i_rvalid,
    input logic         [TC_ID_W-1:0] i_rid,
    input axi_resp_e                  i_rresp
);

  localparam int unsigned TAG_SETS = TC_SETS;

  typedef logic [ORDER_IDX_W:0] ptr_t;
  typedef tc_set_t tag_set_t;

  // Tag RAM rows are the cache sets
  function automatic tag_set_t tag_set(input tc_set_t set);
    return set;
  endfunction

  function automatic tc_set_t cache_set(input tag_set_t row);
    return row;
  endfunction

  // ---------------------------------------------------------------------------
  // Context configuration
  // ---------------------------------------------------------------------------
  // Template bases and generations are free in every cycle, so touches of
  // any base and of stale generations are included.
  ctx_cfg_t                 ctx_cfg       [NUM_CTX];
  line_addr_t               slot_base     [  SLOTS];
  line_addr_t               swap_old_base;
  logic       [NUM_CTX-1:0] swap_pending;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_cfg[c]     = '0;
      ctx_cfg[c].gen = i_ctx_gen[c];
    end
    for (int k = 0; k < SLOTS; k++) begin
      slot_base[k] = i_slot_base[k];
    end
    swap_old_base = i_swap_old_base;
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  tc_req_t   rd;
  tc_maint_t maint;

  assign rd         = i_rd;
  assign maint.op   = i_maint_op;
  assign maint.ctx  = i_maint_ctx;
  assign maint.site = i_maint_site;
  assign maint.base = i_maint_base;
  assign maint.gen  = i_maint_gen;

  `include "saw_fv_tc_exclusive_common.svh"

  // ---------------------------------------------------------------------------
  // Completed invalidates
  // ---------------------------------------------------------------------------
  // Every context of an invalidated site, or an invalidated context, counts
  // as invalidated from the flash until a read of that context enters the
  // lookup or a touch of it is accepted again.
  logic [NUM_CTX-1:0] gone_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gone_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (u_tc.flash && (u_tc.flash_site_mode ? (ctx_site(
                ctx_id_t'(c)
            ) == u_tc.flash_site) : (u_tc.flash_ctx == ctx_id_t'(c)))) begin
          gone_r[c] <= 1'b1;
        end else if (((u_tc.op.kind == OP_READ) && (u_tc.op.ctx == ctx_id_t'(c)))
                     || (touch_accept && (i_maint_ctx == ctx_id_t'(c)))) begin
          gone_r[c] <= 1'b0;
        end
      end
    end
  end

  function automatic logic gone(input ctx_id_t ctx);
    return gone_r[ctx];
  endfunction

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (i_rst_n && started_r) begin
      a_owner_tag : assert (owner_ok);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for induction
  // ---------------------------------------------------------------------------
  if (INVARIANTS) begin : g_invariants
    logic                  code_ok;
    logic                  install_ok;
    logic                  tag_ok;
    logic                  range_ok;
    logic                  fill_ok;
    logic                  touch_ok;
    logic                  pipe_ok;
    logic [TC_STREAMS-1:0] queue_ok;
    logic [TC_STREAMS-1:0] pointer_ok;

    function automatic logic live_op(input tc_op_t op);
      return ((op.kind == OP_READ) || (op.kind == OP_REPLAY) || (op.kind == OP_TOUCH) ||
              (op.kind == OP_FETCH)) && !op.aborted;
    endfunction

    function automatic logic in_order(input tc_op_t op, input int unsigned stream,
                                      input logic epoch);
      return ((op.kind == OP_REPLAY) || (op.kind == OP_ERROR)) &&
          (op.stream == stream_id_t'(stream)) && (op.epoch == epoch);
    endfunction

    // Legal encodings and slot numbers
    always_comb begin
      code_ok = (u_tc.install_phase_r != 2'd3) && (u_tc.u_lookup.s1_r.kind <= OP_FETCH) &&
          (u_tc.u_lookup.s2_r.kind <= OP_FETCH);
      for (int m = 0; m < TC_MSHRS; m++) begin
        code_ok = code_ok && (u_tc.u_mshr.state_r[m] <= MSHR_RESOLVE);
      end
      range_ok = (32'(u_tc.u_issue.u_replay_arb.last_r) < TC_STREAMS) &&
          (32'(u_tc.u_lookup.s1_r.stream) < TC_STREAMS) &&
          (32'(u_tc.u_lookup.s2_r.stream) < TC_STREAMS) &&
          (32'(u_tc.u_lookup.s3_r.stream) < TC_STREAMS);
      for (int m = 0; m < TC_MSHRS; m++) begin
        range_ok = range_ok && (32'(u_tc.u_mshr.stream_r[m]) < TC_STREAMS);
      end
      range_ok = range_ok && (!u_tc.u_issue.u_skid.out_valid_r ||
                              (32'(u_tc.u_issue.u_skid.out_data_r[$bits(tc_req_t)-1-:2]) <
          TC_STREAMS));
      range_ok = range_ok && (!u_tc.u_issue.u_skid.skid_valid_r ||
                              (32'(u_tc.u_issue.u_skid.skid_data_r[$bits(tc_req_t)-1-:2]) <
          TC_STREAMS));
    end

    // Install pair and bubble against their miss register
    always_comb begin
      tc_op_t s1;
      tc_op_t s2;
      s1 = u_tc.u_lookup.s1_r;
      s2 = u_tc.u_lookup.s2_r;
      install_ok = ((u_tc.install_phase_r == 2'd1) == (s1.kind == OP_INSTALL)) &&
          ((u_tc.install_phase_r == 2'd2) == (s2.kind == OP_INSTALL)) &&
          ((s1.kind == OP_INSTALL_HI) == (s2.kind == OP_INSTALL));
      if (s1.kind == OP_INSTALL) begin
        install_ok = install_ok && (line_addr_t'(s1.line) == u_tc.install_line_r) &&
            (s1.ctx == u_tc.install_ctx_r) && (s1.mshr == u_tc.install_mshr_r) &&
            (u_tc.u_mshr.state_r[s1.mshr] == MSHR_RESOLVE) &&
            (u_tc.u_mshr.line_r[s1.mshr] == line_addr_t'(s1.line)) &&
            (u_tc.u_mshr.ctx_r[s1.mshr] == s1.ctx);
      end
      if (s2.kind == OP_INSTALL) begin
        install_ok = install_ok && (u_tc.u_mshr.state_r[s2.mshr] == MSHR_RESOLVE) &&
            (u_tc.u_mshr.line_r[s2.mshr] == line_addr_t'(s2.line)) &&
            (u_tc.u_mshr.ctx_r[s2.mshr] == s2.ctx);
      end
      for (int m = 0; m < TC_MSHRS; m++) begin
        if (u_tc.u_mshr.state_r[m] == MSHR_RESOLVE) begin
          install_ok = install_ok && (((s1.kind == OP_INSTALL) && (s1.mshr == mshr_idx_t'(m))) ||
                                      ((s2.kind == OP_INSTALL) && (s2.mshr == mshr_idx_t'(m))));
        end
      end
    end

    // Lookup tag read data and match bits against the tag memory
    always_comb begin
      tc_op_t s1;
      tc_op_t s2;
      s1 = u_tc.u_lookup.s1_r;
      s2 = u_tc.u_lookup.s2_r;
      tag_ok = 1'b1;
      if (needs_lookup(s1.kind)) begin
        tag_ok = tag_ok && (u_tc.u_lookup.s1_set_r == set_of(s1.line.set, s1.ctx));
        for (int w = 0; w < TC_WAYS; w++) begin
          tag_ok = tag_ok && (tag_read_r[w] == tag_mem_r[w][u_tc.u_lookup.s1_set_r]);
        end
      end
      if (needs_lookup(s2.kind)) begin
        tag_ok = tag_ok && (u_tc.u_lookup.s2_set_r == set_of(s2.line.set, s2.ctx));
        for (int w = 0; w < TC_WAYS; w++) begin
          tag_ok = tag_ok && (u_tc.u_lookup.s2_match_r[w] ==
                              (tag_mem_r[w][u_tc.u_lookup.s2_set_r] == tag_entry_t
'{ctx: s2.ctx, tag: s2.line.tag}
          ));
        end
      end
    end

    // Address phase, open bursts and beat counts
    always_comb begin
      fill_ok = !u_tc.u_mshr.ar_valid_r || (u_tc.u_mshr.state_r[u_tc.u_mshr.ar_idx_r] == MSHR_ADDR);
      for (int m = 0; m < TC_MSHRS; m++) begin
        fill_ok = fill_ok && (burst_open_r[m] == (u_tc.u_mshr.state_r[m] == MSHR_DATA));
        fill_ok = fill_ok && (!burst_open_r[m] || (burst_beat_r[m] == u_tc.u_mshr.beat_r[m]));
        fill_ok = fill_ok && ((u_tc.u_mshr.state_r[m] != MSHR_ADDR) || (u_tc.u_mshr.beat_r[m] == '0));
      end
    end

    // No walk that runs or waits for its purge, no touch in the holding
    // register and no live operation in the lookup belongs to an invalidated
    // context. Walk states 1 and 2 are WALK_HOLD and WALK_RUN.
    always_comb begin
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

    // Order queues. The issued entries are exactly the replays of the current
    // epoch in the lookup and the entry popping behind them, in that order.
    for (genvar k = 0; k < TC_STREAMS; k++) begin : g_queue
      ptr_t         head;
      ptr_t         issue;
      ptr_t         tail;
      logic         epoch;
      ptr_t         popping;
      ptr_t         in_s2;
      ptr_t         in_s1;
      ptr_t         reads;
      entry_state_e state   [ORDER_DEPTH];
      ctx_id_t      ctx     [ORDER_DEPTH];

      assign head = u_tc.g_order[k].u_order.head_r;
      assign issue = u_tc.g_order[k].u_order.issue_r;
      assign tail = u_tc.g_order[k].u_order.tail_r;
      assign epoch = u_tc.g_order[k].u_order.epoch_r;
      assign state = u_tc.g_order[k].u_order.state_r;
      assign ctx = u_tc.g_order[k].u_order.ctx_r;

      assign popping = ptr_t'(u_tc.u_lookup.s3_pop_r && (u_tc.u_lookup.s3_r.stream == stream_id_t'(k)));
      assign in_s2 = ptr_t'(in_order(u_tc.u_lookup.s2_r, k, epoch) && !u_tc.u_lookup.cancel1_r);
      assign in_s1 = ptr_t'(in_order(u_tc.u_lookup.s1_r, k, epoch));
      assign reads = ptr_t'((u_tc.u_lookup.s1_r.kind == OP_READ) &&
                            (u_tc.u_lookup.s1_r.stream == stream_id_t'(k))) +
          ptr_t'((u_tc.u_lookup.s2_r.kind == OP_READ) &&
                 (u_tc.u_lookup.s2_r.stream == stream_id_t'(k)));

      always_comb begin
        ptr_t issued;
        ptr_t queued;
        issued = issue - head;
        queued = tail - head;
        pointer_ok[k] = (issued <= queued) && (32'(queued) + 32'(reads) <= ORDER_DEPTH) &&
            (32'(issued) == 32'(popping) + 32'(in_s2) + 32'(in_s1));
        if (popping != '0) begin
          pointer_ok[k] = pointer_ok[k] && (u_tc.u_lookup.s3_entry_r == head[ORDER_IDX_W-1:0]);
        end
        if (in_s2 != '0) begin
          pointer_ok[k] = pointer_ok[k] &&
              (u_tc.u_lookup.s2_r.entry == order_idx_t'(head + popping)) &&
              (u_tc.u_lookup.s2_r.ctx == ctx[u_tc.u_lookup.s2_r.entry]);
        end
        if (in_s1 != '0) begin
          pointer_ok[k] = pointer_ok[k] &&
              (u_tc.u_lookup.s1_r.entry == order_idx_t'(head + popping + in_s2)) &&
              (u_tc.u_lookup.s1_r.ctx == ctx[u_tc.u_lookup.s1_r.entry]);
        end
        queue_ok[k] = 1'b1;
        for (int e = 0; e < ORDER_DEPTH; e++) begin
          if ((state[e] != ENT_ERROR) && gone(ctx[e])) begin
            queue_ok[k] = 1'b0;
          end
        end
      end
    end

    always_comb begin
      if (i_rst_n && started_r) begin
        a_codes : assert (code_ok);
        a_slot_range : assert (range_ok);
        a_install_seq : assert (install_ok);
        a_tag_read : assert (tag_ok);
        a_fill_state : assert (fill_ok);
        a_gone_touch : assert (touch_ok);
        a_gone_pipeline : assert (pipe_ok);
        a_gone_queued : assert (queue_ok == '1);
        a_order_pointers : assert (pointer_ok == '1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  logic [NUM_SITES-1:0] site_flashed_r;
  logic [  TC_WAYS-1:0] shared_ways;

  // Ways of the decision stage's set that hold a line of another context
  always_comb begin
    for (int w = 0; w < TC_WAYS; w++) begin
      shared_ways[w] = u_tc.u_lookup.valid_row[w] &&
          (u_tc.u_lookup.u_repl.owner_row[w] != u_tc.u_lookup.s2_r.ctx);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      site_flashed_r <= '0;
    end else if (u_tc.flash && u_tc.flash_site_mode) begin
      site_flashed_r[u_tc.flash_site] <= 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      c_install : cover (u_tc.u_lookup.install);
      c_site_flash :
      cover (u_tc.flash && u_tc.flash_site_mode && (u_tc.site_used[u_tc.flash_site]));
      c_refill : cover (u_tc.u_lookup.install && site_flashed_r[ctx_site(u_tc.u_lookup.s2_r.ctx)]);
      c_merge : cover (u_tc.merge && u_tc.u_mshr.want_r[u_tc.merge_idx]);
      c_merge_cleared : cover (u_tc.merge && !u_tc.u_mshr.want_r[u_tc.merge_idx]);
      c_touch_install :
      cover (u_tc.u_lookup.install && !u_tc.u_mshr.read_r[u_tc.u_lookup.s2_r.mshr]);
      c_touch_done : cover (touch_done_valid);
      c_drop : cover (u_tc.u_lookup.o_retire && u_tc.retire_drop);
      c_shared_set : cover (u_tc.u_lookup.install && (shared_ways != '0));
    end
  end

endmodule
