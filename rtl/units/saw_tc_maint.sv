// =============================================================================
// saw_tc_maint.sv : cache invalidates, template touches and swap purges
// =============================================================================

module saw_tc_maint
  import saw_pkg::*;
  import saw_tc_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_maint_valid,
    output logic                        o_maint_ready,
    input  tc_maint_t                   i_maint,
    input  logic                        i_swap_valid,
    input  ctx_id_t                     i_swap_ctx,
    input  line_addr_t                  i_swap_old_base,
    output logic       [   NUM_CTX-1:0] o_swap_pending,
    input  logic       [     SLOTS-1:0] i_slot_base_valid,
    input  line_addr_t                  i_slot_base       [  SLOTS],
    input  ctx_cfg_t                    i_ctx_cfg         [NUM_CTX],
    output logic                        o_flash,
    output logic                        o_flash_site_mode,
    output ctx_id_t                     o_flash_ctx,
    output site_id_t                    o_flash_site,
    output ctx_mask_t                   o_flash_mask,
    output logic                        o_mark,
    output line_addr_t                  o_mark_base,
    output ctx_id_t                     o_mark_ctx,
    output logic                        o_op_valid,
    output tc_op_t                      o_op,
    input  logic                        i_op_take,
    input  logic                        i_touch_seen,
    input  logic                        i_touch_retry,
    input  line_addr_t                  i_touch_retry_line,
    input  logic                        i_touch_mshr,
    input  mshr_idx_t                   i_touch_mshr_idx,
    input  logic                        i_probe_seen,
    input  logic                        i_retire,
    input  mshr_idx_t                   i_retire_idx,
    input  logic       [MSHR_CNT_W-1:0] i_free_count
);

  localparam int unsigned FLIGHT_W = $clog2(RETRY_DEPTH + 1);
  localparam int unsigned RETRY_CNT_W = $clog2(RETRY_DEPTH + 1);
  localparam logic [TOUCH_CNT_W-1:0] LAST_LINE = TOUCH_CNT_W'(TMPL_LINES);

  typedef enum logic [1:0] {
    TOUCH_IDLE = 2'd0,
    TOUCH_RUN  = 2'd1,
    TOUCH_STOP = 2'd2,
    TOUCH_HOLD = 2'd3
  } touch_state_e;

  typedef enum logic [1:0] {
    PURGE_IDLE  = 2'd0,
    PURGE_WAIT  = 2'd1,
    PURGE_PROBE = 2'd2,
    PURGE_DRAIN = 2'd3
  } purge_state_e;

  // Holding register
  logic                           maint_valid_r;
  tc_maint_t                      maint_r;
  logic                           ready_r;
  logic                           accept;
  logic                           drain;

  // Waiting touch
  logic                           wait_valid_r;
  ctx_id_t                        wait_ctx_r;
  line_addr_t                     wait_base_r;
  logic                           wait_cfg_r;

  // Running touch
  touch_state_e                   touch_state_r;
  ctx_id_t                        run_ctx_r;
  line_addr_t                     run_base_r;
  logic         [TOUCH_CNT_W-1:0] run_next_r;
  logic         [   FLIGHT_W-1:0] run_flight_r;
  logic         [   TC_MSHRS-1:0] run_fills_r;
  logic                           run_restart_r;
  logic                           touch_valid;
  logic                           touch_from_retry;
  line_addr_t                     touch_line;
  logic                           touch_take;
  logic                           touch_finished;
  logic                           touch_user;
  logic                           run_flash;
  logic                           run_swap;

  // Retry queue
  logic                           retry_push;
  logic                           retry_pop;
  logic                           retry_flush;
  logic                           retry_full;
  logic                           retry_empty;
  line_addr_t                     retry_line;
  logic         [RETRY_CNT_W-1:0] retry_count;

  // Purge
  logic         [    NUM_CTX-1:0] pending_r;
  line_addr_t                     old_base_r       [NUM_CTX];
  logic                           request_valid_r;
  line_addr_t                     request_base_r;
  ctx_id_t                        request_ctx_r;
  purge_state_e                   purge_state_r;
  logic                           purge_is_ctx_r;
  ctx_id_t                        purge_ctx_r;
  line_addr_t                     purge_base_r;
  logic         [TOUCH_CNT_W-1:0] purge_next_r;
  logic         [   FLIGHT_W-1:0] purge_flight_r;
  logic                           mark_r;
  logic                           slot_user;
  logic                           probe_valid;
  logic                           probe_take;
  logic         [    NUM_CTX-1:0] pick_req;
  logic         [    NUM_CTX-1:0] pick_grant;
  logic         [      CTX_W-1:0] pick_idx;
  logic                           pick_valid;
  logic                           purge_start_ctx;
  line_addr_t                     pick_base;

  // ---------------------------------------------------------------------------
  // Holding register
  // ---------------------------------------------------------------------------
  assign accept = i_maint_valid && ready_r;

  always_comb begin
    drain = 1'b0;
    if (maint_valid_r) begin
      case (maint_r.op)
        TCM_INVAL_CTX, TCM_INVAL_SITE: drain = 1'b1;
        TCM_TOUCH:                     drain = !wait_valid_r;
        TCM_PURGE:                     drain = !request_valid_r;
        default:                       drain = 1'b1;
      endcase
    end
  end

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
  // Waiting touch
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r <= 1'b0;
      wait_ctx_r   <= '0;
      wait_base_r  <= '0;
      wait_cfg_r   <= 1'b0;
    end else begin
      if (wait_valid_r && (touch_state_r == TOUCH_IDLE)) begin
        wait_valid_r <= 1'b0;
      end else if (maint_valid_r && (maint_r.op == TCM_TOUCH) && !wait_valid_r) begin
        wait_valid_r <= 1'b1;
        wait_ctx_r   <= maint_r.ctx;
        wait_base_r  <= maint_r.base;
        wait_cfg_r   <= 1'b0;
      end
      if (i_swap_valid && (i_swap_ctx == wait_ctx_r)) begin
        wait_cfg_r <= 1'b1;
      end
      if (o_flash && o_flash_mask[wait_ctx_r]) begin
        wait_valid_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Running touch
  // ---------------------------------------------------------------------------
  // A touch sequence counts as a user of its base until its last fill has
  // resolved, so a purge of that base cannot start under it.
  assign run_flash = o_flash && o_flash_mask[run_ctx_r];
  assign run_swap = i_swap_valid && (i_swap_ctx == run_ctx_r);

  assign touch_from_retry = !retry_empty && (i_free_count >= MSHR_CNT_W'(2));
  assign touch_valid = (touch_state_r == TOUCH_RUN) && (touch_from_retry ||
      ((run_next_r != LAST_LINE) &&
       (retry_count + run_flight_r < FLIGHT_W'(RETRY_DEPTH))));
  assign touch_line = touch_from_retry ? retry_line : run_base_r + line_addr_t'(run_next_r);
  assign touch_take = i_op_take && !probe_valid;
  assign touch_finished = (run_next_r == LAST_LINE) && retry_empty && (run_flight_r == '0) &&
      (run_fills_r == '0);
  assign touch_user = ((touch_state_r == TOUCH_RUN) || (touch_state_r == TOUCH_STOP)) &&
      (run_base_r == purge_base_r) && (run_ctx_r == purge_ctx_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      touch_state_r <= TOUCH_IDLE;
      run_ctx_r     <= '0;
      run_base_r    <= '0;
      run_next_r    <= '0;
      run_flight_r  <= '0;
      run_fills_r   <= '0;
      run_restart_r <= 1'b0;
    end else begin
      // In-flight count and fill set
      run_flight_r <= run_flight_r + FLIGHT_W'(touch_take) - FLIGHT_W'(i_touch_seen);
      if (touch_take && !touch_from_retry) begin
        run_next_r <= run_next_r + 1'b1;
      end
      if (i_touch_mshr && (touch_state_r == TOUCH_RUN)) begin
        run_fills_r[i_touch_mshr_idx] <= 1'b1;
      end
      if (i_retire) begin
        run_fills_r[i_retire_idx] <= 1'b0;
      end

      case (touch_state_r)
        TOUCH_IDLE: begin
          if (wait_valid_r && !(o_flash && o_flash_mask[wait_ctx_r])) begin
            run_ctx_r   <= wait_ctx_r;
            run_next_r  <= '0;
            run_fills_r <= '0;
            if (pending_r[wait_ctx_r] || (i_swap_valid && (i_swap_ctx == wait_ctx_r))) begin
              touch_state_r <= TOUCH_HOLD;
            end else begin
              touch_state_r <= TOUCH_RUN;
              run_base_r    <= wait_cfg_r ? i_ctx_cfg[wait_ctx_r].tmpl_base : wait_base_r;
            end
          end
        end
        TOUCH_RUN: begin
          if (run_flash || run_swap) begin
            touch_state_r <= TOUCH_STOP;
            run_restart_r <= !run_flash;
            run_fills_r   <= '0;
          end else if (touch_finished) begin
            touch_state_r <= TOUCH_IDLE;
          end
        end
        TOUCH_STOP: begin
          if (run_flash) begin
            run_restart_r <= 1'b0;
          end
          if (run_flight_r == '0) begin
            touch_state_r <= (run_restart_r && !run_flash) ? TOUCH_HOLD : TOUCH_IDLE;
          end
          run_fills_r <= '0;
        end
        TOUCH_HOLD: begin
          if (run_flash) begin
            touch_state_r <= TOUCH_IDLE;
          end else if (!pending_r[run_ctx_r]) begin
            touch_state_r <= TOUCH_RUN;
            run_base_r    <= i_ctx_cfg[run_ctx_r].tmpl_base;
            run_next_r    <= '0;
            run_fills_r   <= '0;
          end
        end
        default: touch_state_r <= TOUCH_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Retry queue
  // ---------------------------------------------------------------------------
  // Touches that found no free miss register wait here, outside the lookup
  // pipeline.
  assign retry_push  = i_touch_retry && (touch_state_r == TOUCH_RUN) && !run_flash && !run_swap;
  assign retry_pop   = touch_take && touch_from_retry;
  assign retry_flush = (touch_state_r != TOUCH_RUN) || run_flash || run_swap;

  saw_fifo #(
      .WIDTH($bits(line_addr_t)),
      .DEPTH(RETRY_DEPTH)
  ) u_retry (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(retry_flush),
      .i_push (retry_push),
      .i_data (i_touch_retry_line),
      .o_full (retry_full),
      .i_pop  (retry_pop),
      .o_data (retry_line),
      .o_empty(retry_empty),
      .o_count(retry_count)
  );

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
  always_comb begin
    o_op      = '0;
    o_op.kind = OP_NONE;
    if (probe_valid) begin
      o_op.kind = OP_PROBE;
      o_op.ctx  = purge_ctx_r;
      o_op.line = tc_line_t'(purge_base_r + line_addr_t'(purge_next_r));
    end else if (touch_valid) begin
      o_op.kind = OP_TOUCH;
      o_op.ctx  = run_ctx_r;
      o_op.line = tc_line_t'(touch_line);
    end
  end

  assign o_op_valid = probe_valid || touch_valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_swap_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap_valid |-> !pending_r[i_swap_ctx]);

  a_retry_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retry_push |-> !retry_full || retry_pop);

  a_touch_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   retry_count + run_flight_r <= FLIGHT_W'(RETRY_DEPTH));

  a_probe_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_probe_seen |-> purge_flight_r != '0);

  a_touch_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_touch_seen |-> run_flight_r != '0);

  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_take |-> o_op_valid);

  a_pending_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pending_r != '0 |-> purge_state_r != PURGE_IDLE || pick_valid);
`endif

endmodule
