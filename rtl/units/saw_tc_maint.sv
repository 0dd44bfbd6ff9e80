// =============================================================================
// saw_tc_maint.sv : cache invalidates, template touches and swap purges
// =============================================================================

module saw_tc_maint
  import saw_pkg::*;
  import saw_tc_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_maint_valid,
    output logic                          o_maint_ready,
    input  tc_maint_t                     i_maint,
    input  logic                          i_swap_valid,
    input  ctx_id_t                       i_swap_ctx,
    input  line_addr_t                    i_swap_old_base,
    output logic           [ NUM_CTX-1:0] o_swap_pending,
    input  logic           [   SLOTS-1:0] i_slot_base_valid,
    input  line_addr_t                    i_slot_base       [  SLOTS],
    input  ctx_cfg_t                      i_ctx_cfg         [NUM_CTX],
    output logic                          o_flash,
    output logic                          o_flash_site_mode,
    output ctx_id_t                       o_flash_ctx,
    output site_id_t                      o_flash_site,
    output ctx_mask_t                     o_flash_mask,
    output logic                          o_mark,
    output line_addr_t                    o_mark_base,
    output ctx_id_t                       o_mark_ctx,
    output logic                          o_op_valid,
    output tc_op_t                        o_op,
    input  logic                          i_op_take,
    input  logic                          i_touch_seen,
    input  ctx_id_t                       i_touch_ctx,
    input  logic                          i_touch_epoch,
    input  logic                          i_touch_again,
    input  logic                          i_touch_retry,
    input  line_addr_t                    i_touch_retry_line,
    input  logic                          i_touch_mshr,
    input  mshr_idx_t                     i_touch_mshr_idx,
    input  logic                          i_touch_room,
    output logic                          o_touch_fresh_ok,
    output ctx_mask_t                     o_touch_kill,
    output logic           [TC_MSHRS-1:0] o_drop,
    output logic                          o_touch_done_valid,
    output tc_touch_done_t                o_touch_done,
    input  logic                          i_probe_seen,
    input  logic                          i_retire,
    input  mshr_idx_t                     i_retire_idx,
    input  ctx_mask_t                     i_retire_bits,
    input  logic                          i_retire_drop,
    input  logic                          i_retire_err
);

  localparam int unsigned FLIGHT_W = $clog2(RETRY_DEPTH + 1);
  localparam int unsigned RETRY_CNT_W = $clog2(RETRY_DEPTH + 1);
  localparam logic [TOUCH_CNT_W-1:0] LAST_LINE = TOUCH_CNT_W'(TMPL_LINES);

  typedef enum logic [1:0] {
    WALK_IDLE = 2'd0,
    WALK_HOLD = 2'd1,
    WALK_RUN  = 2'd2,
    WALK_END  = 2'd3
  } walk_state_e;

  typedef enum logic [1:0] {
    PURGE_IDLE  = 2'd0,
    PURGE_WAIT  = 2'd1,
    PURGE_PROBE = 2'd2,
    PURGE_DRAIN = 2'd3
  } purge_state_e;

  // Holding register
  logic                                              maint_valid_r;
  tc_maint_t                                         maint_r;
  logic                                              ready_r;
  logic                                              accept;
  logic                                              drain;
  logic                                              touch_load;
  site_id_t                                          load_site;
  logic                                              load_stale;

  // Site walks
  walk_state_e    [  NUM_SITES-1:0]                  walk_state_r;
  ctx_id_t        [  NUM_SITES-1:0]                  walk_ctx_r;
  line_addr_t     [  NUM_SITES-1:0]                  walk_base_r;
  line_addr_t     [  NUM_SITES-1:0]                  walk_line_r;
  gen_t           [  NUM_SITES-1:0]                  walk_gen_r;
  logic           [  NUM_SITES-1:0]                  walk_epoch_r;
  logic           [  NUM_SITES-1:0]                  walk_full_r;
  logic           [  NUM_SITES-1:0][TOUCH_CNT_W-1:0] walk_next_r;
  logic           [  NUM_SITES-1:0][   FLIGHT_W-1:0] walk_flight_r;
  logic           [  NUM_SITES-1:0][   TC_MSHRS-1:0] walk_fills_r;
  logic           [  NUM_SITES-1:0]                  walk_idle;
  logic           [  NUM_SITES-1:0]                  walk_stop;
  logic           [  NUM_SITES-1:0]                  walk_user;
  logic           [  NUM_SITES-1:0]                  walk_end;
  logic           [  NUM_SITES-1:0]                  fresh_valid;
  logic           [  NUM_SITES-1:0]                  offer;
  logic           [  NUM_SITES-1:0]                  offer_grant;
  site_id_t                                          offer_idx;
  logic                                              offer_any;
  logic                                              touch_take;
  logic                                              take_again;
  site_id_t                                          seen_site;
  logic                                              seen_match;

  // Retry queues and the turn for a free register
  logic           [  NUM_SITES-1:0]                  retry_push;
  logic           [  NUM_SITES-1:0]                  retry_pop;
  logic           [  NUM_SITES-1:0]                  retry_flush;
  logic           [  NUM_SITES-1:0]                  retry_full;
  logic           [  NUM_SITES-1:0]                  retry_empty;
  line_addr_t     [  NUM_SITES-1:0]                  retry_line;
  logic           [  NUM_SITES-1:0][RETRY_CNT_W-1:0] retry_count;
  logic                                              again_flight_r;
  logic                                              room_r;
  site_id_t                                          turn_last_r;
  logic           [  NUM_SITES-1:0]                  turn_req;
  site_id_t                                          turn_site;
  logic                                              turn_valid;

  // Completion
  logic           [  NUM_SITES-1:0]                  done_grant;
  site_id_t                                          done_idx;
  logic                                              done_any;
  logic                                              done_valid_r;
  tc_touch_done_t                                    done_r;

  // Purge
  logic           [    NUM_CTX-1:0]                  pending_r;
  line_addr_t                                        old_base_r      [NUM_CTX];
  logic                                              request_valid_r;
  line_addr_t                                        request_base_r;
  ctx_id_t                                           request_ctx_r;
  purge_state_e                                      purge_state_r;
  logic                                              purge_is_ctx_r;
  ctx_id_t                                           purge_ctx_r;
  line_addr_t                                        purge_base_r;
  logic           [TOUCH_CNT_W-1:0]                  purge_next_r;
  logic           [   FLIGHT_W-1:0]                  purge_flight_r;
  logic                                              mark_r;
  logic                                              slot_user;
  logic                                              touch_user;
  logic                                              probe_valid;
  logic                                              probe_take;
  logic           [    NUM_CTX-1:0]                  pick_req;
  logic           [    NUM_CTX-1:0]                  pick_grant;
  logic           [      CTX_W-1:0]                  pick_idx;
  logic                                              pick_valid;
  logic                                              purge_start_ctx;
  line_addr_t                                        pick_base;

  // ---------------------------------------------------------------------------
  // Holding register
  // ---------------------------------------------------------------------------
  // A touch leaves the register in the cycle after it arrives, because the
  // context table offers a touch of a site only once the previous touch of
  // that site has reported its end.
  assign accept    = i_maint_valid && ready_r;
  assign load_site = maint_r.site;

  always_comb begin
    drain = 1'b0;
    if (maint_valid_r) begin
      case (maint_r.op)
        TCM_INVAL_CTX, TCM_INVAL_SITE: drain = 1'b1;
        TCM_TOUCH:                     drain = walk_idle[load_site];
        TCM_PURGE:                     drain = !request_valid_r;
        default:                       drain = 1'b1;
      endcase
    end
  end

  assign touch_load = maint_valid_r && (maint_r.op == TCM_TOUCH) && walk_idle[load_site];

  // A touch formed before a TMPL_BASE write carries the old generation. It
  // ends at once, so the old base is never walked after its purge.
  assign load_stale = (i_swap_valid && (i_swap_ctx == maint_r.ctx)) ||
      (maint_r.gen != i_ctx_cfg[maint_r.ctx].gen);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_valid_r <= 1'b0;
      maint_r       <= '0;
      ready_r       <= 1'b0;
    end else begin
      maint_valid_r <= accept || (maint_valid_r && !drain);
      ready_r       <= !(accept || (maint_valid_r && !drain));
      if (accept) begin
        maint_r <= i_maint;
      end
    end
  end

  assign o_maint_ready = ready_r;

  // ---------------------------------------------------------------------------
  // Flash invalidate
  // ---------------------------------------------------------------------------
  assign o_flash = maint_valid_r && ((maint_r.op == TCM_INVAL_CTX) ||
                                     (maint_r.op == TCM_INVAL_SITE));
  assign o_flash_site_mode = (maint_r.op == TCM_INVAL_SITE);
  assign o_flash_ctx = maint_r.ctx;
  assign o_flash_site = maint_r.site;

  always_comb begin
    o_flash_mask = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (o_flash_site_mode) begin
        o_flash_mask[c] = (ctx_site(ctx_id_t'(c)) == maint_r.site);
      end else begin
        o_flash_mask[c] = (ctx_id_t'(c) == maint_r.ctx);
      end
    end
    if (!o_flash) begin
      o_flash_mask = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Touch line offers
  // ---------------------------------------------------------------------------
  // The turn for a register goes round the sites that hold a line waiting
  // for one, and moves on only when the line of the turn has been served.
  // Only one such line is in the lookup at a time, and a first-time miss
  // takes a register only while no line waits, so no site takes a second
  // register ahead of a site that waits. The line of the turn is offered a
  // cycle after a register is seen free for touches, which keeps the miss
  // register counts off the path to the tag RAM address, and the decision
  // stage checks the room again.
  always_comb begin
    turn_req   = ~retry_empty;
    turn_site  = '0;
    turn_valid = 1'b0;
    for (int s = NUM_SITES - 1; s >= 0; s--) begin
      if (turn_req[s]) begin
        turn_site  = site_id_t'(s);
        turn_valid = 1'b1;
      end
    end
    for (int s = NUM_SITES - 1; s >= 0; s--) begin
      if (turn_req[s] && (site_id_t'(s) > turn_last_r)) begin
        turn_site = site_id_t'(s);
      end
    end
  end

  assign o_touch_fresh_ok = !turn_valid && !again_flight_r;

  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      fresh_valid[s] = (walk_next_r[s] != LAST_LINE) &&
          (32'(retry_count[s]) + 32'(walk_flight_r[s]) < RETRY_DEPTH);
      offer[s] = (walk_state_r[s] == WALK_RUN) && !walk_stop[s] &&
          (fresh_valid[s] || (turn_valid && (turn_site == site_id_t'(s)) && !again_flight_r &&
                              room_r));
    end
  end

  saw_rr_arb #(
      .N(NUM_SITES)
  ) u_offer (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (offer),
      .i_advance  (touch_take),
      .o_grant    (offer_grant),
      .o_grant_idx(offer_idx),
      .o_valid    (offer_any)
  );

  assign touch_take = i_op_take && !probe_valid;
  assign take_again = turn_valid && (turn_site == offer_idx) && !again_flight_r && room_r;

  // Lookup feedback of the walk that issued the line
  assign seen_site = ctx_site(i_touch_ctx);
  assign seen_match = i_touch_seen && (walk_state_r[seen_site] == WALK_RUN) &&
      (walk_ctx_r[seen_site] == i_touch_ctx) && (walk_epoch_r[seen_site] == i_touch_epoch);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      again_flight_r <= 1'b0;
      turn_last_r    <= site_id_t'(NUM_SITES - 1);
      room_r         <= 1'b0;
    end else begin
      room_r <= i_touch_room;
      if (touch_take && take_again) begin
        again_flight_r <= 1'b1;
      end else if (i_touch_seen && i_touch_again) begin
        again_flight_r <= 1'b0;
      end
      if (i_touch_seen && i_touch_again && !i_touch_retry) begin
        turn_last_r <= seen_site;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Site walks
  // ---------------------------------------------------------------------------
  // A walk ends early on a swap or invalidate of its context, on an error
  // fill of its context that it did not wait for, and when one of its own
  // fills is dropped. A swap also drops the walk's fills, and every ending
  // but the invalidate withdraws its lines still in the lookup pipeline.
  for (genvar s = 0; s < NUM_SITES; s++) begin : g_walk
    logic run;
    logic swap_hit;
    logic flash_hit;
    logic poison_hit;
    logic lost_fill;
    logic finished;
    logic take;
    logic seen;

    assign run = (walk_state_r[s] == WALK_RUN);
    assign swap_hit = i_swap_valid && (i_swap_ctx == walk_ctx_r[s]);
    assign flash_hit = o_flash && o_flash_mask[walk_ctx_r[s]];
    assign poison_hit = run && i_retire && i_retire_err && !i_retire_drop &&
        i_retire_bits[walk_ctx_r[s]] && !walk_fills_r[s][i_retire_idx];
    assign lost_fill = run && i_retire && i_retire_drop && walk_fills_r[s][i_retire_idx];
    assign finished   = (walk_next_r[s] == LAST_LINE) && retry_empty[s] &&
        (walk_flight_r[s] == '0) && (walk_fills_r[s] == '0);
    assign take = touch_take && offer_grant[s];
    assign seen = seen_match && (seen_site == site_id_t'(s));

    assign walk_idle[s] = (walk_state_r[s] == WALK_IDLE);
    assign walk_stop[s] = ((walk_state_r[s] == WALK_RUN) || (walk_state_r[s] == WALK_HOLD)) &&
        (swap_hit || flash_hit || poison_hit || lost_fill);
    assign walk_user[s] = run && (walk_base_r[s] == purge_base_r) && (walk_ctx_r[s] == purge_ctx_r);
    assign walk_end[s] = (walk_state_r[s] == WALK_END);

    assign retry_push[s] = seen && i_touch_retry && !walk_stop[s];
    assign retry_pop[s] = take && take_again;
    assign retry_flush[s] = !run || walk_stop[s];

    saw_fifo #(
        .WIDTH($bits(line_addr_t)),
        .DEPTH(RETRY_DEPTH)
    ) u_retry (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(retry_flush[s]),
        .i_push (retry_push[s]),
        .i_data (i_touch_retry_line),
        .o_full (retry_full[s]),
        .i_pop  (retry_pop[s]),
        .o_data (retry_line[s]),
        .o_empty(retry_empty[s]),
        .o_count(retry_count[s])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        walk_state_r[s]  <= WALK_IDLE;
        walk_ctx_r[s]    <= '0;
        walk_base_r[s]   <= '0;
        walk_line_r[s]   <= '0;
        walk_gen_r[s]    <= '0;
        walk_epoch_r[s]  <= 1'b0;
        walk_full_r[s]   <= 1'b0;
        walk_next_r[s]   <= '0;
        walk_flight_r[s] <= '0;
        walk_fills_r[s]  <= '0;
      end else begin
        walk_flight_r[s] <= walk_flight_r[s] + FLIGHT_W'(take) - FLIGHT_W'(seen);
        if (take && !take_again) begin
          walk_next_r[s] <= walk_next_r[s] + 1'b1;
          walk_line_r[s] <= walk_line_r[s] + 1'b1;
        end
        if (seen && i_touch_mshr) begin
          walk_fills_r[s][i_touch_mshr_idx] <= 1'b1;
        end
        if (i_retire) begin
          walk_fills_r[s][i_retire_idx] <= 1'b0;
        end

        case (walk_state_r[s])
          WALK_IDLE: begin
            if (touch_load && (load_site == site_id_t'(s))) begin
              walk_ctx_r[s]    <= maint_r.ctx;
              walk_base_r[s]   <= maint_r.base;
              walk_line_r[s]   <= maint_r.base;
              walk_gen_r[s]    <= maint_r.gen;
              walk_epoch_r[s]  <= !walk_epoch_r[s];
              walk_next_r[s]   <= '0;
              walk_flight_r[s] <= '0;
              walk_fills_r[s]  <= '0;
              walk_full_r[s]   <= 1'b0;
              if (load_stale) begin
                walk_state_r[s] <= WALK_END;
              end else if (pending_r[maint_r.ctx]) begin
                walk_state_r[s] <= WALK_HOLD;
              end else begin
                walk_state_r[s] <= WALK_RUN;
              end
            end
          end
          WALK_HOLD: begin
            if (walk_stop[s]) begin
              walk_state_r[s] <= WALK_END;
            end else if (!pending_r[walk_ctx_r[s]]) begin
              walk_state_r[s] <= WALK_RUN;
            end
          end
          WALK_RUN: begin
            if (walk_stop[s]) begin
              walk_state_r[s] <= WALK_END;
              walk_fills_r[s] <= '0;
            end else if (finished) begin
              walk_state_r[s] <= WALK_END;
              walk_full_r[s]  <= 1'b1;
            end
          end
          WALK_END: begin
            if (done_grant[s]) begin
              walk_state_r[s] <= WALK_IDLE;
            end
          end
          default: walk_state_r[s] <= WALK_IDLE;
        endcase
      end
    end
  end

  always_comb begin
    o_touch_kill = '0;
    o_drop       = '0;
    for (int s = 0; s < NUM_SITES; s++) begin
      if (walk_stop[s] && (walk_state_r[s] == WALK_RUN)) begin
        o_touch_kill[walk_ctx_r[s]] = 1'b1;
        if (i_swap_valid && (i_swap_ctx == walk_ctx_r[s])) begin
          o_drop = o_drop | walk_fills_r[s];
        end
      end
    end
  end

  assign touch_user = |walk_user;

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  // Walks that end together report one per cycle.
  saw_rr_arb #(
      .N(NUM_SITES)
  ) u_done (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (walk_end),
      .i_advance  (1'b1),
      .o_grant    (done_grant),
      .o_grant_idx(done_idx),
      .o_valid    (done_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
      done_r       <= '0;
    end else begin
      done_valid_r <= done_any;
      if (done_any) begin
        done_r.ctx  <= walk_ctx_r[done_idx];
        done_r.gen  <= walk_gen_r[done_idx];
        done_r.full <= walk_full_r[done_idx];
      end
    end
  end

  assign o_touch_done_valid = done_valid_r;
  assign o_touch_done = done_r;

  // ---------------------------------------------------------------------------
  // Swap requests
  // ---------------------------------------------------------------------------
  assign pick_req = pending_r & ~((purge_state_r != PURGE_IDLE && purge_is_ctx_r) ?
                                  ctx_mask_t'(1) << purge_ctx_r : '0);

  saw_rr_arb #(
      .N(NUM_CTX)
  ) u_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (pick_req),
      .i_advance  (purge_start_ctx),
      .o_grant    (pick_grant),
      .o_grant_idx(pick_idx),
      .o_valid    (pick_valid)
  );

  assign purge_start_ctx = (purge_state_r == PURGE_IDLE) && pick_valid;

  always_comb begin
    pick_base = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (pick_grant[c]) begin
        pick_base = pick_base | old_base_r[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Purge sequence
  // ---------------------------------------------------------------------------
  always_comb begin
    slot_user = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if (i_slot_base_valid[k] && (i_slot_base[k] == purge_base_r)) begin
        slot_user = 1'b1;
      end
    end
  end

  assign probe_valid = (purge_state_r == PURGE_PROBE);
  assign probe_take  = i_op_take && probe_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r       <= '0;
      request_valid_r <= 1'b0;
      request_base_r  <= '0;
      request_ctx_r   <= '0;
      purge_state_r   <= PURGE_IDLE;
      purge_is_ctx_r  <= 1'b0;
      purge_ctx_r     <= '0;
      purge_base_r    <= '0;
      purge_next_r    <= '0;
      purge_flight_r  <= '0;
      mark_r          <= 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        old_base_r[c] <= '0;
      end
    end else begin
      mark_r         <= 1'b0;
      purge_flight_r <= purge_flight_r + FLIGHT_W'(probe_take) - FLIGHT_W'(i_probe_seen);

      if (i_swap_valid) begin
        pending_r[i_swap_ctx]  <= 1'b1;
        old_base_r[i_swap_ctx] <= i_swap_old_base;
      end
      if (maint_valid_r && (maint_r.op == TCM_PURGE) && !request_valid_r) begin
        request_valid_r <= 1'b1;
        request_base_r  <= maint_r.base;
        request_ctx_r   <= maint_r.ctx;
      end

      case (purge_state_r)
        PURGE_IDLE: begin
          if (pick_valid) begin
            purge_state_r  <= PURGE_WAIT;
            purge_is_ctx_r <= 1'b1;
            purge_ctx_r    <= pick_idx;
            purge_base_r   <= pick_base;
          end else if (request_valid_r) begin
            purge_state_r  <= PURGE_WAIT;
            purge_is_ctx_r <= 1'b0;
            purge_ctx_r    <= request_ctx_r;
            purge_base_r   <= request_base_r;
          end
        end
        PURGE_WAIT: begin
          if (!slot_user && !touch_user) begin
            purge_state_r <= PURGE_PROBE;
            purge_next_r  <= '0;
            mark_r        <= 1'b1;
          end
        end
        PURGE_PROBE: begin
          if (probe_take) begin
            purge_next_r <= purge_next_r + 1'b1;
            if (purge_next_r == LAST_LINE - 1'b1) begin
              purge_state_r <= PURGE_DRAIN;
            end
          end
        end
        PURGE_DRAIN: begin
          if (purge_flight_r == '0) begin
            purge_state_r <= PURGE_IDLE;
            if (purge_is_ctx_r) begin
              pending_r[purge_ctx_r] <= 1'b0;
            end else begin
              request_valid_r <= 1'b0;
            end
          end
        end
        default: purge_state_r <= PURGE_IDLE;
      endcase
    end
  end

  assign o_swap_pending = pending_r;
  assign o_mark         = mark_r;
  assign o_mark_base    = purge_base_r;
  assign o_mark_ctx     = purge_ctx_r;

  // ---------------------------------------------------------------------------
  // Operation to the lookup pipeline
  // ---------------------------------------------------------------------------
  // A touch carries its walk's parity in epoch and marks a line taken from
  // the retry queue in half.
  always_comb begin
    o_op      = '0;
    o_op.kind = OP_NONE;
    if (probe_valid) begin
      o_op.kind = OP_PROBE;
      o_op.ctx  = purge_ctx_r;
      o_op.line = tc_line_t'(purge_base_r + line_addr_t'(purge_next_r));
    end else if (offer_any) begin
      o_op.kind  = OP_TOUCH;
      o_op.ctx   = walk_ctx_r[offer_idx];
      o_op.line  = tc_line_t'(take_again ? retry_line[offer_idx] : walk_line_r[offer_idx]);
      o_op.epoch = walk_epoch_r[offer_idx];
      o_op.half  = take_again;
    end
  end

  assign o_op_valid = probe_valid || offer_any;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Touches taken and not yet reported, one per site
  logic     [NUM_SITES-1:0] open_r;
  ctx_id_t                  open_ctx_r   [NUM_SITES];
  gen_t                     open_gen_r   [NUM_SITES];
  logic                     touch_accept;
  site_id_t                 done_site;

  assign touch_accept = accept && (i_maint.op == TCM_TOUCH);
  assign done_site    = ctx_site(o_touch_done.ctx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      if (o_touch_done_valid) begin
        open_r[done_site] <= 1'b0;
      end
      if (touch_accept) begin
        open_r[i_maint.site]     <= 1'b1;
        open_ctx_r[i_maint.site] <= i_maint.ctx;
        open_gen_r[i_maint.site] <= i_maint.gen;
      end
    end
  end

  a_touch_site_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   touch_accept |-> !open_r[i_maint.site] ||
                   (o_touch_done_valid && (done_site == i_maint.site)));

  a_touch_site_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) touch_accept |-> ctx_site(
      i_maint.ctx
  ) == i_maint.site);

  a_touch_walk_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   maint_valid_r && maint_r.op == TCM_TOUCH |-> walk_idle[load_site]);

  a_touch_done_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_touch_done_valid |-> open_r[done_site] &&
                   open_ctx_r[done_site] == o_touch_done.ctx &&
                   open_gen_r[done_site] == o_touch_done.gen);

  a_swap_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap_valid |-> !pending_r[i_swap_ctx]);

  a_retry_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (retry_push & retry_full & ~retry_pop) == '0);

  a_probe_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_probe_seen |-> purge_flight_r != '0);

  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_take |-> o_op_valid);

  a_again_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_touch_seen && i_touch_again |-> again_flight_r);

  a_pending_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pending_r != '0 |-> purge_state_r != PURGE_IDLE || pick_valid);

  for (genvar s = 0; s < NUM_SITES; s++) begin : g_walk_check
    a_walk_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     32'(retry_count[s]) + 32'(walk_flight_r[s]) <= RETRY_DEPTH);

    a_walk_site :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !walk_idle[s] |-> ctx_site(
        walk_ctx_r[s]
    ) == site_id_t'(s));
  end
`endif

endmodule
