// =============================================================================
// saw_tc_issue.sv : read buffer and lookup issue stage
// =============================================================================

module saw_tc_issue
  import saw_pkg::*;
  import saw_tc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Read requests
    input  logic                                    i_rd_valid,
    output logic                                    o_rd_ready,
    input  tc_req_t                                 i_rd,
    input  logic    [     SLOTS-1:0]                i_cancel,
    input  logic    [TC_STREAMS-1:0][ORDER_IDX_W:0] i_order_count,
    input  logic    [TC_STREAMS-1:0][          1:0] i_read_flight,
    input  logic    [TC_STREAMS-1:0]                i_order_empty,

    // Install pair
    input  install_phase_e i_install_phase,
    input  line_addr_t     i_install_line,
    input  ctx_id_t        i_install_ctx,
    input  mshr_idx_t      i_install_mshr,
    input  logic           i_resolve_valid,
    input  mshr_idx_t      i_resolve_idx,
    input  line_addr_t     i_resolve_line,
    input  ctx_id_t        i_resolve_ctx,
    output logic           o_resolve_take,

    // Order queues
    input  logic       [TC_STREAMS-1:0] i_issue_valid,
    input  logic       [TC_STREAMS-1:0] i_issue_error,
    input  ctx_id_t                     i_issue_ctx  [TC_STREAMS],
    input  beat_addr_t                  i_issue_addr [TC_STREAMS],
    input  order_idx_t                  i_issue_entry[TC_STREAMS],
    input  logic       [TC_STREAMS-1:0] i_order_epoch,
    input  logic       [TC_STREAMS-1:0] i_issue_epoch,
    output logic       [TC_STREAMS-1:0] o_issue_take,
    input  logic       [TC_STREAMS-1:0] i_fetch_valid,
    input  ctx_id_t                     i_fetch_ctx  [TC_STREAMS],
    input  beat_addr_t                  i_fetch_addr [TC_STREAMS],
    input  order_idx_t                  i_fetch_entry[TC_STREAMS],
    output logic       [TC_STREAMS-1:0] o_fetch_take,

    // Miss registers
    input logic  [TC_STREAMS-1:0] i_alloc_hold,
    input logic                   i_free_valid,
    input logic                   i_run_valid,
    input slot_t                  i_run_slot,

    // Maintenance
    input  logic   i_maint_valid,
    input  tc_op_t i_maint_op,
    output logic   o_maint_take,

    // Lookup
    output tc_op_t o_op
);

  // Input buffer
  logic                                     run_r;
  logic                                     skid_ready;
  logic                                     req_valid;
  tc_req_t                                  req;
  logic                                     req_credit;
  logic                                     read_ok;
  logic                                     read_issue;
  logic                                     read_take;
  logic                                     rd_accept;
  logic                                     stale_take;
  logic       [             SLOTS-1:0][1:0] held_r;
  logic       [             SLOTS-1:0][1:0] stale_r;

  // Replays and fetches
  logic       [        TC_STREAMS-1:0]      replay_valid;
  logic       [        TC_STREAMS-1:0]      replay_grant;
  logic       [$clog2(TC_STREAMS)-1:0]      replay_idx;
  logic                                     replay_any;
  logic       [        TC_STREAMS-1:0]      fetch_ok;
  logic                                     fetch_any;
  stream_id_t                               fetch_pick;

  // Operation pick
  tc_op_t                                   op;
  logic                                     resolve_take;
  logic       [        TC_STREAMS-1:0]      issue_take;
  logic       [        TC_STREAMS-1:0]      fetch_take;
  logic                                     maint_take;
  logic                                     prefer_maint_r;
  logic                                     pick_probe;
  logic                                     pick_touch;
  logic                                     probe_turn;
  logic                                     run_replay;
  logic                                     read_slot;
  stream_id_t                               replay_pick;
  tc_op_t                                   replay_op;
  tc_op_t                                   read_op;
  logic                                     read_first;
  logic                                     probe_first;

  // ---------------------------------------------------------------------------
  // Read request buffer
  // ---------------------------------------------------------------------------
  // Requests are refused during reset and in the cycle after it, when run_r
  // has not yet risen.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  saw_skid #(
      .WIDTH($bits(tc_req_t))
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rd_valid && run_r),
      .o_ready(skid_ready),
      .i_data (i_rd),
      .o_valid(req_valid),
      .i_ready(read_take),
      .o_data (req)
  );

  assign o_rd_ready = skid_ready && run_r;

  // A read may leave the buffer only when its stream queue has room for it
  // and for every read of that stream still ahead of the decision stage.
  assign req_credit = i_order_count[req.slot] +
      (ORDER_IDX_W + 1)'(i_read_flight[req.slot]) < (ORDER_IDX_W + 1)'(ORDER_DEPTH);
  assign read_ok = req_valid && req_credit && !stale_take && !i_cancel[req.slot];

  // ---------------------------------------------------------------------------
  // Cancelled reads in the input buffer
  // ---------------------------------------------------------------------------
  // A cancel of a slot writes off every read of that slot held in the buffer
  // or offered at the port, because the presenter issues no read of a
  // released slot before the cancel arrives. They leave the buffer first and
  // are dropped without a lookup.
  assign rd_accept = i_rd_valid && o_rd_ready;
  assign stale_take = req_valid && (stale_r[req.slot] != '0) && !i_cancel[req.slot];
  assign read_take = read_issue || stale_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r  <= '0;
      stale_r <= '0;
    end else begin
      for (int k = 0; k < SLOTS; k++) begin
        logic [1:0] held_nxt;
        held_nxt = held_r[k] + 2'(rd_accept && (i_rd.slot == slot_t'(k))) -
            2'(read_take && (req.slot == slot_t'(k)));
        held_r[k] <= held_nxt;
        if (i_cancel[k]) begin
          stale_r[k] <= held_nxt + 2'(i_rd_valid && !o_rd_ready && (i_rd.slot == slot_t'(k)));
        end else if (stale_take && (req.slot == slot_t'(k))) begin
          stale_r[k] <= stale_r[k] - 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Replays and fetches
  // ---------------------------------------------------------------------------
  assign replay_valid = i_issue_valid & ~i_cancel;

  saw_rr_arb #(
      .N(TC_STREAMS)
  ) u_replay_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (replay_valid),
      .i_advance  (|(issue_take & replay_grant)),
      .o_grant    (replay_grant),
      .o_grant_idx(replay_idx),
      .o_valid    (replay_any)
  );

  // A fetch is offered only while a register is free to its stream, so a
  // held prefetch does not fill the pipeline with lookups that must fail.
  // The running slot goes first.
  always_comb begin
    fetch_ok   = i_fetch_valid & ~i_cancel & ~i_alloc_hold & {TC_STREAMS{i_free_valid}};
    fetch_any  = |fetch_ok;
    fetch_pick = '0;
    for (int k = TC_STREAMS - 1; k >= 0; k--) begin
      if (fetch_ok[k]) begin
        fetch_pick = stream_id_t'(k);
      end
    end
    if (i_run_valid && fetch_ok[i_run_slot]) begin
      fetch_pick = stream_id_t'(i_run_slot);
    end
  end

  // ---------------------------------------------------------------------------
  // Operation pick
  // ---------------------------------------------------------------------------
  // Priority: the install pair and its empty slot, a replay of the running
  // slot, a new read while neither the running slot nor its own slot has a
  // read queued, a completed fill, other replays, register fetches, then new
  // reads and purge probes in turn, and touch lines only in a cycle that
  // offers neither.
  assign probe_turn = i_maint_valid && (i_maint_op.kind == OP_PROBE) && prefer_maint_r;
  assign pick_probe = i_maint_valid && (i_maint_op.kind == OP_PROBE) &&
      (!read_ok || prefer_maint_r);
  assign pick_touch = i_maint_valid && (i_maint_op.kind == OP_TOUCH) && !read_ok;

  // A read of another slot is let through with the running slot's reads
  // when its own slot has nothing queued, because it sits at the head of the
  // one read buffer and would hold the running slot's reads behind it. An
  // install starts only in a cycle without such a read, so a running pulse
  // that reads every cycle leaves completed fills waiting in their registers.
  // Purge probes keep their turns with these reads.
  assign run_replay = i_run_valid && replay_valid[i_run_slot];
  assign read_slot = read_ok && i_run_valid && i_order_empty[i_run_slot] && i_order_empty[req.slot];
  assign read_first = read_slot && !probe_turn;
  assign probe_first = read_slot && probe_turn;

  // Replay and read operations
  assign replay_pick = run_replay ? stream_id_t'(i_run_slot) : stream_id_t'(replay_idx);

  always_comb begin
    replay_op             = '0;
    replay_op.kind        = i_issue_error[replay_pick] ? OP_ERROR : OP_REPLAY;
    replay_op.stream      = replay_pick;
    replay_op.ctx         = i_issue_ctx[replay_pick];
    replay_op.line        = tc_line_t'(i_issue_addr[replay_pick][$bits(beat_addr_t)-1:1]);
    replay_op.half        = i_issue_addr[replay_pick][0];
    replay_op.entry       = i_issue_entry[replay_pick];
    replay_op.epoch       = i_order_epoch[replay_pick];
    replay_op.pulse_epoch = i_issue_epoch[replay_pick];

    read_op               = '0;
    read_op.kind          = OP_READ;
    read_op.stream        = stream_id_t'(req.slot);
    read_op.ctx           = req.ctx;
    read_op.line          = tc_line_t'(req.addr[$bits(beat_addr_t)-1:1]);
    read_op.half          = req.addr[0];
    read_op.pulse_epoch   = req.epoch;
  end

  always_comb begin
    op           = '0;
    op.kind      = OP_NONE;
    resolve_take = 1'b0;
    issue_take   = '0;
    fetch_take   = '0;
    read_issue   = 1'b0;
    maint_take   = 1'b0;

    if (i_install_phase == INSTALL_UPPER) begin
      op.kind = OP_INSTALL_HI;
      op.line = tc_line_t'(i_install_line);
      op.ctx  = i_install_ctx;
      op.mshr = i_install_mshr;
    end else if (i_install_phase == INSTALL_BUBBLE) begin
      op.kind = OP_NONE;
    end else if (run_replay) begin
      op                      = replay_op;
      issue_take[replay_pick] = 1'b1;
    end else if (read_first) begin
      op         = read_op;
      read_issue = 1'b1;
    end else if (probe_first) begin
      op         = i_maint_op;
      maint_take = 1'b1;
    end else if (i_resolve_valid) begin
      op.kind      = OP_INSTALL;
      op.line      = tc_line_t'(i_resolve_line);
      op.ctx       = i_resolve_ctx;
      op.mshr      = i_resolve_idx;
      resolve_take = 1'b1;
    end else if (replay_any) begin
      op         = replay_op;
      issue_take = replay_grant;
    end else if (fetch_any) begin
      op.kind                = OP_FETCH;
      op.stream              = fetch_pick;
      op.ctx                 = i_fetch_ctx[fetch_pick];
      op.line                = tc_line_t'(i_fetch_addr[fetch_pick][$bits(beat_addr_t)-1:1]);
      op.half                = i_fetch_addr[fetch_pick][0];
      op.entry               = i_fetch_entry[fetch_pick];
      fetch_take[fetch_pick] = 1'b1;
    end else if (pick_probe || pick_touch) begin
      op         = i_maint_op;
      maint_take = 1'b1;
    end else if (read_ok) begin
      op         = read_op;
      read_issue = 1'b1;
    end
  end

  // New reads and purge probes take turns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_maint_r <= 1'b0;
    end else if (read_issue) begin
      prefer_maint_r <= 1'b1;
    end else if (maint_take && (i_maint_op.kind == OP_PROBE)) begin
      prefer_maint_r <= 1'b0;
    end
  end

  assign o_op           = op;
  assign o_resolve_take = resolve_take;
  assign o_issue_take   = issue_take;
  assign o_fetch_take   = fetch_take;
  assign o_maint_take   = maint_take;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_req_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rd_valid |-> i_rd.slot < slot_t'(TC_STREAMS));

  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid && !o_rd_ready |=> $stable(
      i_rd
  ) && i_rd_valid);
`endif

endmodule
