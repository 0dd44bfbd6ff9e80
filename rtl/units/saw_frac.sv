// =============================================================================
// saw_frac.sv : reference phase buffers and template fetch
// =============================================================================

module saw_frac
  import saw_pkg::*;
#(
    localparam int unsigned NUM_SLOTS = XCOR_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Correlator side
    input  logic       [    CTX_W-1:0] i_slot_ctx     [NUM_SLOTS],
    input  line_addr_t                 i_slot_base    [NUM_SLOTS],
    input  logic       [NUM_SLOTS-1:0] i_slot_release,
    input  logic                       i_target_valid,
    input  logic                       i_target_urgent,
    input  slot_t                      i_target_slot,
    input  logic       [  PHASE_W-1:0] i_target_phase,
    input  logic                       i_switch_valid,
    input  slot_t                      i_switch_slot,
    input  logic       [  PHASE_W-1:0] i_switch_phase,
    input  logic                       i_stop,
    input  logic                       i_advance,
    input  logic                       i_issue_valid,
    input  logic                       i_issue_final,
    input  logic       [   WROW_W-1:0] i_beat_index,
    output logic                       o_beat_full,
    output beat_t                      o_beat,
    output logic                       o_switch_ready,
    output logic                       o_err_valid,
    output slot_t                      o_err_slot,
    output logic                       o_run_valid,
    output slot_t                      o_run_slot,
    output logic       [NUM_SLOTS-1:0] o_cancel,

    // Template cache read channel
    output logic    o_rd_valid,
    input  logic    i_rd_ready,
    output tc_req_t o_rd,
    input  logic    i_rsp_valid,
    input  tc_rsp_t i_rsp
);

  localparam int unsigned NUM_BUFS = 3;
  localparam int unsigned BUF_W = $clog2(NUM_BUFS);
  localparam int unsigned BEATS = WIN_ROWS;
  localparam int unsigned PTR_W = WROW_W + 1;
  localparam int unsigned ROUTE_DEPTH = 16;
  localparam int unsigned OFFSET_W = PHASE_W + WROW_W + 1;

  typedef logic [BUF_W-1:0] buf_idx_t;
  typedef logic [PTR_W-1:0] ptr_t;

  // The phase buffers are packed, so synthesis builds them from flops and
  // does not infer a memory, which the flow refuses above 4,096 bits.
  typedef beat_t [NUM_BUFS-1:0][BEATS-1:0] buf_data_t;

  function automatic logic ahead_possible(input logic [PHASE_W-1:0] phase);
    return ({1'b0, phase} + (PHASE_W + 1)'(2)) < (PHASE_W + 1)'(NUM_PHASES);
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Each buffer holds one phase of one slot. The own pointer walks the beats
  // of that phase. During the last replay of the current buffer, beats
  // already read are refetched for the phase two ahead, which the ahead
  // pointer tracks.
  buf_idx_t                   cur_buf_r;
  buf_idx_t                   cur_buf_nxt;
  buf_idx_t                   next_buf_r;
  buf_idx_t                   next_buf_nxt;
  buf_idx_t                   switch_buf_r;
  buf_idx_t                   switch_buf_nxt;

  logic       [ NUM_BUFS-1:0] buf_valid_r;
  logic       [ NUM_BUFS-1:0] buf_valid_nxt;
  slot_t                      buf_slot_r     [ NUM_BUFS];
  slot_t                      buf_slot_nxt   [ NUM_BUFS];
  logic       [  PHASE_W-1:0] buf_phase_r    [ NUM_BUFS];
  logic       [  PHASE_W-1:0] buf_phase_nxt  [ NUM_BUFS];
  ptr_t                       req_ptr_r      [ NUM_BUFS];
  ptr_t                       req_ptr_nxt    [ NUM_BUFS];
  ptr_t                       read_ptr_r     [ NUM_BUFS];
  ptr_t                       read_ptr_nxt   [ NUM_BUFS];
  ptr_t                       ahead_ptr_r    [ NUM_BUFS];
  ptr_t                       ahead_ptr_nxt  [ NUM_BUFS];
  logic       [    BEATS-1:0] full_r         [ NUM_BUFS];
  logic       [    BEATS-1:0] full_nxt       [ NUM_BUFS];
  buf_data_t                  data_r;

  logic       [NUM_SLOTS-1:0] epoch_r;
  logic       [NUM_SLOTS-1:0] cancel_r;

  logic                       req_valid_r;
  tc_req_t                    req_r;
  logic                       err_valid_r;
  slot_t                      err_slot_r;

  // Control of this cycle
  logic       [ NUM_BUFS-1:0] reassign;
  logic       [ NUM_BUFS-1:0] new_valid;
  slot_t                      new_slot       [ NUM_BUFS];
  logic       [  PHASE_W-1:0] new_phase      [ NUM_BUFS];
  logic       [ NUM_BUFS-1:0] advance_buf;
  logic       [ NUM_BUFS-1:0] kill;
  logic                       switch_match;
  logic                       target_match;

  // Request choice
  logic       [ NUM_BUFS-1:0] own_want;
  logic       [ NUM_BUFS-1:0] ahead_want;
  logic       [NUM_SLOTS-1:0] route_full;
  logic       [ NUM_BUFS-1:0] buf_room;
  logic                       pick_valid;
  buf_idx_t                   pick_buf;
  logic                       pick_own;
  slot_t                      pick_slot;
  logic       [  PHASE_W-1:0] pick_phase;
  logic       [   WROW_W-1:0] pick_beat;
  logic                       req_load;
  line_addr_t                 pick_base;
  logic       [ OFFSET_W-1:0] pick_offset;

  // Responses
  logic       [NUM_SLOTS-1:0] route_pop;
  logic       [NUM_SLOTS-1:0] route_push;
  logic       [NUM_SLOTS-1:0] head_live;
  buf_idx_t                   head_buf       [NUM_SLOTS];
  logic       [   WROW_W-1:0] head_beat      [NUM_SLOTS];
  logic       [NUM_SLOTS-1:0] route_empty;
  logic                       rsp_live;
  logic                       rsp_write;
  buf_idx_t                   rsp_buf;
  logic       [   WROW_W-1:0] rsp_beat;

  // ---------------------------------------------------------------------------
  // Role changes
  // ---------------------------------------------------------------------------
  assign switch_match = buf_valid_r[switch_buf_r] && buf_slot_r[switch_buf_r] == i_switch_slot
      && buf_phase_r[switch_buf_r] == i_switch_phase;

  assign target_match = (buf_valid_r[switch_buf_r] == i_target_valid)
      && (!i_target_valid || (buf_slot_r[switch_buf_r] == i_target_slot
      && buf_phase_r[switch_buf_r] == i_target_phase));

  always_comb begin
    cur_buf_nxt    = cur_buf_r;
    next_buf_nxt   = next_buf_r;
    switch_buf_nxt = switch_buf_r;
    reassign       = '0;
    new_valid      = '0;
    advance_buf    = '0;
    for (int b = 0; b < NUM_BUFS; b++) begin
      new_slot[b]  = '0;
      new_phase[b] = '0;
    end

    if (i_switch_valid) begin
      // Switch target becomes current, the old buffers of the running pulse
      // become the next phase and the new switch buffer.
      cur_buf_nxt = switch_buf_r;
      next_buf_nxt = cur_buf_r;
      switch_buf_nxt = next_buf_r;
      if (!switch_match) begin
        reassign[switch_buf_r]  = 1'b1;
        new_valid[switch_buf_r] = 1'b1;
        new_slot[switch_buf_r]  = i_switch_slot;
        new_phase[switch_buf_r] = i_switch_phase;
      end
      reassign[cur_buf_r]  = 1'b1;
      new_valid[cur_buf_r] = (i_switch_phase != PHASE_W'(NUM_PHASES - 1));
      new_slot[cur_buf_r]  = i_switch_slot;
      new_phase[cur_buf_r] = i_switch_phase + 1'b1;
      reassign[next_buf_r] = 1'b1;
    end else begin
      if (i_stop) begin
        reassign[cur_buf_r]  = 1'b1;
        reassign[next_buf_r] = 1'b1;
      end else if (i_advance) begin
        cur_buf_nxt            = next_buf_r;
        next_buf_nxt           = cur_buf_r;
        advance_buf[cur_buf_r] = 1'b1;
      end

      // Follow the switch target
      if (!target_match && !(i_target_valid && i_slot_release[i_target_slot])) begin
        reassign[switch_buf_r]  = 1'b1;
        new_valid[switch_buf_r] = i_target_valid;
        new_slot[switch_buf_r]  = i_target_slot;
        new_phase[switch_buf_r] = i_target_phase;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer assignments
  // ---------------------------------------------------------------------------
  // A reassigned buffer, or one whose slot is released, drops its beats and
  // the responses still routed to it.
  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      kill[b] = reassign[b] || (buf_valid_r[b] && i_slot_release[buf_slot_r[b]]);
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      buf_valid_nxt[b] = buf_valid_r[b];
      buf_slot_nxt[b]  = buf_slot_r[b];
      buf_phase_nxt[b] = buf_phase_r[b];
      req_ptr_nxt[b]   = req_ptr_r[b];
      read_ptr_nxt[b]  = read_ptr_r[b];
      ahead_ptr_nxt[b] = ahead_ptr_r[b];

      if (reassign[b]) begin
        buf_valid_nxt[b] = new_valid[b];
        buf_slot_nxt[b]  = new_slot[b];
        buf_phase_nxt[b] = new_phase[b];
        req_ptr_nxt[b]   = '0;
        read_ptr_nxt[b]  = '0;
        ahead_ptr_nxt[b] = '0;
      end else if (kill[b]) begin
        buf_valid_nxt[b] = 1'b0;
      end else begin
        if (advance_buf[b]) begin
          // Beats already fetched for the phase two ahead stay
          buf_valid_nxt[b] = buf_valid_r[b] && ahead_possible(buf_phase_r[b]);
          buf_phase_nxt[b] = buf_phase_r[b] + PHASE_W'(2);
          req_ptr_nxt[b] = ahead_ptr_r[b] + PTR_W'(req_load && pick_buf == BUF_W'(b) && !pick_own);
          read_ptr_nxt[b] = '0;
          ahead_ptr_nxt[b] = '0;
        end else begin
          if (req_load && pick_buf == BUF_W'(b)) begin
            if (pick_own) begin
              req_ptr_nxt[b] = req_ptr_r[b] + 1'b1;
            end else begin
              ahead_ptr_nxt[b] = ahead_ptr_r[b] + 1'b1;
            end
          end
          if (cur_buf_r == BUF_W'(b) && i_issue_valid && i_issue_final) begin
            read_ptr_nxt[b] = PTR_W'(i_beat_index) + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat presence
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      full_nxt[b] = full_r[b];
      if (advance_buf[b]) begin
        for (int beat = 0; beat < BEATS; beat++) begin
          if (PTR_W'(beat) >= ahead_ptr_r[b]) begin
            full_nxt[b][beat] = 1'b0;
          end
        end
      end
      if (req_load && pick_buf == BUF_W'(b)) begin
        full_nxt[b][pick_beat] = 1'b0;
      end
      if (rsp_write && rsp_buf == BUF_W'(b)) begin
        full_nxt[b][rsp_beat] = 1'b1;
      end
      if (kill[b]) begin
        full_nxt[b] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_buf_r    <= BUF_W'(0);
      next_buf_r   <= BUF_W'(1);
      switch_buf_r <= BUF_W'(2);
      buf_valid_r  <= '0;
      for (int b = 0; b < NUM_BUFS; b++) begin
        buf_slot_r[b]  <= '0;
        buf_phase_r[b] <= '0;
        req_ptr_r[b]   <= '0;
        read_ptr_r[b]  <= '0;
        ahead_ptr_r[b] <= '0;
        full_r[b]      <= '0;
      end
    end else begin
      cur_buf_r    <= cur_buf_nxt;
      next_buf_r   <= next_buf_nxt;
      switch_buf_r <= switch_buf_nxt;
      buf_valid_r  <= buf_valid_nxt;
      for (int b = 0; b < NUM_BUFS; b++) begin
        buf_slot_r[b]  <= buf_slot_nxt[b];
        buf_phase_r[b] <= buf_phase_nxt[b];
        req_ptr_r[b]   <= req_ptr_nxt[b];
        read_ptr_r[b]  <= read_ptr_nxt[b];
        ahead_ptr_r[b] <= ahead_ptr_nxt[b];
        full_r[b]      <= full_nxt[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_write) begin
      data_r[rsp_buf][rsp_beat] <= i_rsp.err ? beat_t'('0) : row_to_beat(i_rsp.data);
    end
  end

  // ---------------------------------------------------------------------------
  // Request choice
  // ---------------------------------------------------------------------------
  // Beats of the running phase go first, then the next phase, then the
  // switch target, then the refetch for the phase two ahead. A real-time
  // switch target goes ahead of the next phase, because a fine pass keeps
  // the next phase busy every cycle and would hold off the preemption.
  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      own_want[b] = buf_valid_r[b] && req_ptr_r[b] < PTR_W'(BEATS);
      ahead_want[b] = buf_valid_r[b] && ahead_possible(buf_phase_r[b]) &&
          ahead_ptr_r[b] < read_ptr_r[b];
      buf_room[b] = !route_full[buf_slot_r[b]];
    end

    pick_valid = 1'b0;
    pick_buf   = cur_buf_r;
    pick_own   = 1'b1;
    if (own_want[cur_buf_r] && buf_room[cur_buf_r]) begin
      pick_valid = 1'b1;
    end else if (i_target_urgent && own_want[switch_buf_r] && buf_room[switch_buf_r]) begin
      pick_valid = 1'b1;
      pick_buf   = switch_buf_r;
    end else if (own_want[next_buf_r] && buf_room[next_buf_r]) begin
      pick_valid = 1'b1;
      pick_buf   = next_buf_r;
    end else if (own_want[switch_buf_r] && buf_room[switch_buf_r]) begin
      pick_valid = 1'b1;
      pick_buf   = switch_buf_r;
    end else if (ahead_want[cur_buf_r] && buf_room[cur_buf_r]) begin
      pick_valid = 1'b1;
      pick_own   = 1'b0;
    end

    pick_slot = buf_slot_r[pick_buf];
    if (pick_own) begin
      pick_phase = buf_phase_r[pick_buf];
      pick_beat  = req_ptr_r[pick_buf][WROW_W-1:0];
    end else begin
      pick_phase = buf_phase_r[pick_buf] + PHASE_W'(2);
      pick_beat  = ahead_ptr_r[pick_buf][WROW_W-1:0];
    end
  end

  // The choice and its address come from registers only. A buffer that is
  // reassigned in this cycle just skips its turn, which keeps the sequencer
  // decisions out of the address adder path.
  assign req_load = pick_valid && !kill[pick_buf] && (!req_valid_r || i_rd_ready);
  assign pick_base = i_slot_base[pick_slot];
  assign pick_offset = OFFSET_W'(pick_phase) * OFFSET_W'(BEATS) + OFFSET_W'(pick_beat);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (req_load) begin
      req_valid_r <= 1'b1;
    end else if (i_rd_ready) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load) begin
      req_r.slot  <= pick_slot;
      req_r.epoch <= epoch_r[pick_slot];
      req_r.ctx   <= i_slot_ctx[pick_slot];
      req_r.addr  <= {pick_base, 1'b0} + beat_addr_t'(pick_offset);
    end
  end

  assign o_rd_valid = req_valid_r && i_rst_n;
  assign o_rd       = req_r;

  // ---------------------------------------------------------------------------
  // Read tags and cancel
  // ---------------------------------------------------------------------------
  // A released slot, whether its pulse ended or was abandoned, flips its
  // epoch and cancels its reads in the cache. The cache may still answer
  // reads that were past its decision stage, and those beats carry the old
  // epoch and are dropped here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r  <= '0;
      cancel_r <= '0;
    end else begin
      epoch_r  <= epoch_r ^ i_slot_release;
      cancel_r <= i_slot_release;
    end
  end

  assign o_cancel = cancel_r;
  assign rsp_live = i_rsp_valid && (i_rsp.epoch == epoch_r[i_rsp.slot]);

  // ---------------------------------------------------------------------------
  // Response routing
  // ---------------------------------------------------------------------------
  // The cache answers the reads of one slot in order, so one queue per slot
  // names the buffer beat. A pulse keeps its slot when it moves from next to
  // running, so its reads stay in order across the switch.
  for (genvar r = 0; r < NUM_SLOTS; r++) begin : g_route
    assign route_push[r] = req_load && pick_slot == slot_t'(r);
    assign route_pop[r]  = rsp_live && i_rsp.slot == slot_t'(r);

    saw_frac_route #(
        .DEPTH   (ROUTE_DEPTH),
        .NUM_BUFS(NUM_BUFS)
    ) u_route (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (route_push[r]),
        .i_push_buf (pick_buf),
        .i_push_beat(pick_beat),
        .i_pop      (route_pop[r]),
        .i_flush    (i_slot_release[r]),
        .o_head_live(head_live[r]),
        .o_head_buf (head_buf[r]),
        .o_head_beat(head_beat[r]),
        .i_kill     (kill),
        .o_full     (route_full[r]),
        .o_empty    (route_empty[r])
    );
  end

  assign rsp_buf   = head_buf[i_rsp.slot];
  assign rsp_beat  = head_beat[i_rsp.slot];
  assign rsp_write = rsp_live && head_live[i_rsp.slot] && !kill[rsp_buf];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_slot_r  <= '0;
    end else begin
      err_valid_r <= rsp_write && i_rsp.err;
      if (rsp_write) begin
        err_slot_r <= buf_slot_r[rsp_buf];
      end
    end
  end

  assign o_err_valid    = err_valid_r;
  assign o_err_slot     = err_slot_r;

  // ---------------------------------------------------------------------------
  // Running slot
  // ---------------------------------------------------------------------------
  assign o_run_valid    = buf_valid_r[cur_buf_r];
  assign o_run_slot     = buf_slot_r[cur_buf_r];

  // ---------------------------------------------------------------------------
  // Correlator reads
  // ---------------------------------------------------------------------------
  assign o_beat_full    = full_r[cur_buf_r][i_beat_index];
  assign o_beat         = data_r[cur_buf_r][i_beat_index];
  assign o_switch_ready = i_target_valid && target_match && (&full_r[switch_buf_r]);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_roles_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cur_buf_r != next_buf_r && cur_buf_r != switch_buf_r && next_buf_r != switch_buf_r
                   && cur_buf_r < BUF_W'(NUM_BUFS) && next_buf_r < BUF_W'(NUM_BUFS)
                   && switch_buf_r < BUF_W'(NUM_BUFS));

  a_one_role_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_switch_valid, i_stop, i_advance}
  ));

  a_rq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd
  ));

  a_rsp_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rsp_valid |-> i_rsp.slot < slot_t'(NUM_SLOTS));

  // Every beat taken as live answers a read still routed for its slot
  a_rsp_live_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_live |-> !route_empty[i_rsp.slot]);

  // Stale beats come only in the two cycles after their slot was released
  logic [NUM_SLOTS-1:0] released_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= '0;
    end else begin
      released_r <= cancel_r;
    end
  end

  a_rsp_stale_recent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rsp_valid && !rsp_live |-> cancel_r[i_rsp.slot] || released_r[i_rsp.slot]);

  a_switch_slot_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_switch_valid |-> !i_slot_release[i_switch_slot]);

  a_issue_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_issue_valid |-> o_beat_full && buf_valid_r[cur_buf_r]);

  a_read_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_issue_valid && i_issue_final |-> read_ptr_r[cur_buf_r] == PTR_W'(i_beat_index));

  a_beat_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_issue_valid |-> PTR_W'(i_beat_index) < PTR_W'(BEATS));
`endif

endmodule
