// =============================================================================
// saw_xcor_seq.sv : pulse slots and lag-group sequencer
// =============================================================================

module saw_xcor_seq
  import saw_pkg::*;
#(
    localparam int unsigned NUM_SLOTS = XCOR_SLOTS,
    localparam int unsigned ROW_IDX_W = WROW_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch and abandon
    input  logic               i_disp_valid,
    output logic               o_disp_ready,
    input  pulse_t             i_disp,
    input  logic               i_abandon_valid,
    input  logic   [CTX_W-1:0] i_abandon_ctx,
    input  logic               i_withdraw_valid,
    input  logic   [CTX_W-1:0] i_withdraw_ctx,

    // Coarse peak from the normalizer
    input logic  i_lc_valid,
    input slot_t i_lc_slot,
    input lag_t  i_lc,

    // Events
    output logic                  o_occ_valid,
    output logic  [    CTX_W-1:0] o_occ_ctx,
    output logic                  o_start_valid,
    output logic  [    CTX_W-1:0] o_start_ctx,
    output logic                  o_end_valid,
    output logic  [    CTX_W-1:0] o_end_ctx,
    output logic                  o_boundary,
    output logic  [NUM_SLOTS-1:0] o_slot_busy,
    output logic                  o_withdrawn_valid,
    output logic  [    CTX_W-1:0] o_withdrawn_ctx,
    output mode_e                 o_withdrawn_mode,
    output logic                  o_norm_abandon_valid,
    output slot_t                 o_norm_abandon_slot,

    // Slot table
    output logic   [NUM_SLOTS-1:0] o_slot_active,
    output logic   [NUM_SLOTS-1:0] o_slot_release,
    output logic   [NUM_SLOTS-1:0] o_kill,
    output pulse_t                 o_slot_pulse  [NUM_SLOTS],

    // Window slots
    input  logic        [NUM_SLOTS-1:0] i_slot_begun,
    input  logic        [NUM_SLOTS-1:0] i_slot_loaded,
    input  logic                        i_rows_ok,
    output slot_t                       o_run_slot,
    output logic signed [ROW_IDX_W-1:0] o_row_index,

    // Reference presenter
    output logic                o_target_valid,
    output logic                o_target_urgent,
    output slot_t               o_target_slot,
    output logic  [PHASE_W-1:0] o_target_phase,
    output logic                o_switch_valid,
    output slot_t               o_switch_slot,
    output logic  [PHASE_W-1:0] o_switch_phase,
    output logic                o_stop,
    output logic                o_advance,
    output logic                o_issue_final,
    output logic  [ WROW_W-1:0] o_beat_index,
    input  logic                i_beat_full,
    input  logic                i_switch_ready,

    // Issued block
    output logic                o_issue_valid,
    output pass_e               o_mac_pass,
    output logic  [PHASE_W-1:0] o_mac_phase,
    output lag_t                o_mac_lag_start,
    output logic                o_mac_first_block,
    output logic                o_mac_last_block,
    output logic                o_mac_first_of_phase,
    output logic                o_mac_last_of_phase,
    output logic                o_mac_last_of_pulse,
    output logic                o_mac_send_ref
);

  localparam int unsigned BLOCKS = WIN_ROWS;
  localparam int unsigned GROUP_W = $clog2(LAG_GROUPS);
  localparam int unsigned ROW_SHIFT = 3;
  localparam int FINE_BIAS = 28;
  localparam int FINE_GROUP_MAX = 6;
  localparam int unsigned PIPE_DEPTH = 6;
  localparam int unsigned HOLD_W = $clog2(PIPE_DEPTH + 1);

  typedef logic [WROW_W-1:0] block_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [PHASE_W-1:0] phase_t;

  // Start lag of the fine group around the coarse peak
  function automatic lag_t fine_start(input lag_t lc);
    logic signed [LAG_W:0] biased;
    logic signed [LAG_W:0] group;
    biased = {lc[LAG_W-1], lc} + (LAG_W + 1)'(FINE_BIAS);
    group  = biased >>> ROW_SHIFT;
    if (group < 0) begin
      group = '0;
    end else if (group > (LAG_W + 1)'(FINE_GROUP_MAX)) begin
      group = (LAG_W + 1)'(FINE_GROUP_MAX);
    end
    return lag_t'(group <<< ROW_SHIFT) + lag_t'(LAG_MIN);
  endfunction

  function automatic logic [NUM_SLOTS-1:0] slot_bit(input logic valid, input slot_t slot);
    return valid ? (NUM_SLOTS'(1) << slot) : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------
  pulse_t                 pulse_r           [NUM_SLOTS];
  phase_t                 resume_r          [NUM_SLOTS];
  logic   [NUM_SLOTS-1:0] started_r;
  logic                   run_valid_r;
  slot_t                  run_slot_r;
  logic                   next_valid_r;
  slot_t                  next_slot_r;
  logic                   suspended_valid_r;
  slot_t                  suspended_slot_r;
  logic   [NUM_SLOTS-1:0] drop_r;

  logic   [NUM_SLOTS-1:0] run_vec;
  logic   [NUM_SLOTS-1:0] next_vec;
  logic   [NUM_SLOTS-1:0] suspended_vec;
  logic   [NUM_SLOTS-1:0] occupied;
  logic   [NUM_SLOTS-1:0] free_vec;
  slot_t                  free_slot;
  logic   [NUM_SLOTS-1:0] hit;
  logic                   next_live;
  logic                   suspended_live;
  logic                   disp_take;

  assign run_vec       = slot_bit(run_valid_r, run_slot_r);
  assign next_vec      = slot_bit(next_valid_r, next_slot_r);
  assign suspended_vec = slot_bit(suspended_valid_r, suspended_slot_r);
  assign occupied      = run_vec | next_vec | suspended_vec;

  // A released slot is held until its last group has left the array, so an
  // abandon of a new pulse in the slot cannot kill groups of the old one.
  logic [   HOLD_W-1:0] hold_r   [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] hold_busy;

  assign free_vec = ~occupied & ~drop_r & ~hold_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        hold_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (o_slot_release[s]) begin
          hold_r[s] <= HOLD_W'(PIPE_DEPTH);
        end else if (hold_r[s] != '0) begin
          hold_r[s] <= hold_r[s] - 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_hold
    assign hold_busy[s] = hold_r[s] != '0;
  end

  always_comb begin
    free_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (free_vec[s]) begin
        free_slot = slot_t'(s);
      end
    end
  end

  // Dispatch stays closed while the sequencer is in reset
  logic out_of_reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_of_reset_r <= 1'b0;
    end else begin
      out_of_reset_r <= 1'b1;
    end
  end

  assign o_disp_ready = out_of_reset_r && !next_valid_r && (|free_vec);

  // An abandon drops every slot of the context, and a pulse offered in the
  // same cycle, so nothing of the context survives it.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      hit[s] = i_abandon_valid && occupied[s] && pulse_r[s].ctx == i_abandon_ctx;
    end
  end

  // A dropped running pulse hands over at once, and the switch passes over the
  // other slots an abandon drops, so the abandon costs other contexts no cycle.
  assign next_live = next_valid_r && !hit[next_slot_r];
  assign suspended_live = suspended_valid_r && !hit[suspended_slot_r];

  assign disp_take = i_disp_valid && o_disp_ready
      && !(i_abandon_valid && i_disp.ctx == i_abandon_ctx);

  // Withdraw request, registered
  // The request is taken one cycle after it arrives, so the scheduler's
  // strobe reaches no output of the unit in its own cycle.
  logic             withdraw_r;
  logic [CTX_W-1:0] withdraw_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      withdraw_r     <= 1'b0;
      withdraw_ctx_r <= '0;
    end else begin
      withdraw_r     <= i_withdraw_valid;
      withdraw_ctx_r <= i_withdraw_ctx;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer position
  // ---------------------------------------------------------------------------
  pass_e              pass_r;
  phase_t             phase_r;
  group_t             group_r;
  block_t             block_r;
  lag_t               lag0_r;
  logic               wait_lc_r;

  mode_e              run_mode;
  logic               run_rt;
  logic   [CTX_W-1:0] run_ctx;
  logic               next_rt;
  logic               run_exhaustive;
  logic               fine;
  logic               run_drop;
  logic               issue;
  logic               last_block;
  logic               group_end;
  logic               last_phase;
  logic               group_last;
  logic               pulse_done;
  logic               coarse_done;
  logic               advance;
  logic               lc_take;

  assign run_mode = pulse_r[run_slot_r].mode;
  assign run_rt = pulse_r[run_slot_r].rt;
  assign run_ctx = pulse_r[run_slot_r].ctx;
  assign next_rt = pulse_r[next_slot_r].rt;
  assign run_exhaustive = run_mode == MODE_EXHAUSTIVE;
  assign fine = pass_r == PASS_FINE;
  assign run_drop = run_valid_r && hit[run_slot_r];

  assign issue = run_valid_r && !run_drop && !wait_lc_r && i_slot_begun[run_slot_r]
      && i_beat_full && i_rows_ok;

  assign last_block = block_r == block_t'(BLOCKS - 1);
  assign group_end = issue && last_block;
  assign last_phase = phase_r == phase_t'(NUM_PHASES - 1);
  assign group_last = fine || group_r == group_t'(LAG_GROUPS - 1);
  assign pulse_done = group_end && group_last && last_phase && (fine || run_exhaustive);
  assign coarse_done = group_end && group_last && !fine && !run_exhaustive;
  assign advance = group_end && group_last && !last_phase && (fine || run_exhaustive);
  assign lc_take = run_valid_r && !run_drop && wait_lc_r && i_lc_valid && i_lc_slot == run_slot_r;

  // Position after this cycle when the running pulse stays
  pass_e  pass_nxt;
  phase_t phase_nxt;
  group_t group_nxt;
  block_t block_nxt;
  lag_t   lag0_nxt;
  logic   wait_lc_nxt;

  always_comb begin
    pass_nxt    = pass_r;
    phase_nxt   = phase_r;
    group_nxt   = group_r;
    block_nxt   = block_r;
    lag0_nxt    = lag0_r;
    wait_lc_nxt = wait_lc_r;

    if (issue) begin
      block_nxt = last_block ? '0 : block_r + 1'b1;
    end

    if (group_end) begin
      if (advance) begin
        phase_nxt = phase_r + 1'b1;
        group_nxt = '0;
        lag0_nxt  = fine ? lag0_r : lag_t'(LAG_MIN);
      end else if (coarse_done) begin
        wait_lc_nxt = 1'b1;
      end else if (!group_last) begin
        group_nxt = group_r + 1'b1;
        lag0_nxt  = lag0_r + lag_t'(GROUP_LAGS);
      end
    end

    if (lc_take) begin
      pass_nxt    = PASS_FINE;
      phase_nxt   = '0;
      group_nxt   = '0;
      block_nxt   = '0;
      lag0_nxt    = fine_start(i_lc);
      wait_lc_nxt = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Preemption and pulse boundaries
  // ---------------------------------------------------------------------------
  // A lag-group boundary is the end of a group or a wait before the first
  // block of one, the coarse peak wait included.
  logic   at_boundary;
  logic   preempt;
  phase_t resume_phase;
  logic   need_select;
  logic   select_next;
  logic   select_suspended;
  logic   switch_now;
  logic   switch_from_next;
  slot_t  switch_slot;
  phase_t switch_phase;
  logic   stop;

  assign at_boundary = run_valid_r && !run_drop
      && (group_end ? !pulse_done : (block_r == '0 && !issue));

  assign preempt = at_boundary && !run_rt && next_live && next_rt && i_slot_loaded[next_slot_r]
      && i_switch_ready;

  // Withdraw of the next slot
  // A background pulse in the next slot has run no MAC cycle, so it can be
  // dropped alone and dispatched again later. The withdraw is refused when the
  // running pulse may hand over to the next slot in this cycle, which is
  // decided from registers only so that no array stall reaches it.
  logic                 handover_possible;
  logic                 withdraw_take;
  logic [NUM_SLOTS-1:0] withdraw_vec;

  assign handover_possible = !run_valid_r || run_drop ||
      (last_block && group_last && last_phase && (fine || run_exhaustive));
  assign withdraw_take = withdraw_r && next_live && !next_rt &&
      (pulse_r[next_slot_r].ctx == withdraw_ctx_r) && !(handover_possible && !suspended_live);
  assign withdraw_vec = withdraw_take ? next_vec : '0;

  // An exhaustive pulse resumes at the first group of the phase it was in, a
  // coarse-fine pulse restarts its coarse pass.
  assign resume_phase = run_exhaustive ? phase_nxt : '0;

  assign need_select = !run_valid_r || pulse_done || run_drop;
  assign select_next = next_live && (next_rt || !suspended_live);
  assign select_suspended = !select_next && suspended_live;

  assign switch_now = preempt || (need_select && (select_next || select_suspended));
  assign switch_from_next = preempt || select_next;
  assign switch_slot = switch_from_next ? next_slot_r : suspended_slot_r;
  assign switch_phase = (switch_from_next || pulse_r[suspended_slot_r].mode != MODE_EXHAUSTIVE)
      ? '0 : resume_r[suspended_slot_r];
  assign stop = !switch_now && run_valid_r && (pulse_done || run_drop);

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------
  logic [NUM_SLOTS-1:0] drop_send;

  always_comb begin
    drop_send = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (drop_r[s]) begin
        drop_send = NUM_SLOTS'(1) << s;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_valid_r       <= 1'b0;
      run_slot_r        <= '0;
      next_valid_r      <= 1'b0;
      next_slot_r       <= '0;
      suspended_valid_r <= 1'b0;
      suspended_slot_r  <= '0;
      drop_r            <= '0;
      started_r         <= '0;
      pass_r            <= PASS_MAIN;
      phase_r           <= '0;
      group_r           <= '0;
      block_r           <= '0;
      lag0_r            <= lag_t'(LAG_MIN);
      wait_lc_r         <= 1'b0;
    end else begin
      drop_r <= (drop_r & ~drop_send) | hit | withdraw_vec;

      if (switch_now) begin
        run_valid_r <= 1'b1;
        run_slot_r  <= switch_slot;
        pass_r      <= PASS_MAIN;
        phase_r     <= switch_phase;
        group_r     <= '0;
        block_r     <= '0;
        lag0_r      <= lag_t'(LAG_MIN);
        wait_lc_r   <= 1'b0;
        if (switch_from_next) begin
          next_valid_r <= 1'b0;
        end else begin
          suspended_valid_r <= 1'b0;
        end
        if (preempt) begin
          suspended_valid_r <= 1'b1;
          suspended_slot_r  <= run_slot_r;
        end
      end else if (stop) begin
        run_valid_r <= 1'b0;
      end else begin
        pass_r    <= pass_nxt;
        phase_r   <= phase_nxt;
        group_r   <= group_nxt;
        block_r   <= block_nxt;
        lag0_r    <= lag0_nxt;
        wait_lc_r <= wait_lc_nxt;
      end

      if (next_valid_r && (hit[next_slot_r] || withdraw_take)) begin
        next_valid_r <= 1'b0;
      end
      if (suspended_valid_r && hit[suspended_slot_r]) begin
        suspended_valid_r <= 1'b0;
      end

      if (disp_take) begin
        next_valid_r <= 1'b1;
        next_slot_r  <= free_slot;
      end

      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (disp_take && free_slot == slot_t'(s)) begin
          started_r[s] <= 1'b0;
        end else if (issue && run_slot_r == slot_t'(s)) begin
          started_r[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (disp_take) begin
      pulse_r[free_slot] <= i_disp;
    end
    if (preempt) begin
      resume_r[run_slot_r] <= resume_phase;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot and presenter control
  // ---------------------------------------------------------------------------
  assign o_slot_active  = occupied;
  assign o_slot_release = hit | withdraw_vec | (pulse_done ? run_vec : '0);
  assign o_kill         = hit | withdraw_vec;
  assign o_slot_pulse   = pulse_r;

  assign o_run_slot     = run_slot_r;
  assign o_row_index    = ROW_IDX_W'(block_r) + ROW_IDX_W'(lag0_r >>> ROW_SHIFT);

  always_comb begin
    o_target_valid = next_valid_r || suspended_valid_r;
    o_target_slot  = next_slot_r;
    o_target_phase = '0;
    if (suspended_valid_r && !(next_valid_r && next_rt)) begin
      o_target_slot = suspended_slot_r;
      if (pulse_r[suspended_slot_r].mode == MODE_EXHAUSTIVE) begin
        o_target_phase = resume_r[suspended_slot_r];
      end
    end
  end

  assign o_target_urgent      = next_valid_r && next_rt;
  assign o_switch_valid       = switch_now;
  assign o_switch_slot        = switch_slot;
  assign o_switch_phase       = switch_phase;
  assign o_stop               = stop;
  assign o_advance            = advance && !switch_now;
  assign o_issue_final        = fine || (run_exhaustive && group_r == group_t'(LAG_GROUPS - 1));
  assign o_beat_index         = block_r;

  assign o_issue_valid        = issue;
  assign o_mac_pass           = pass_r;
  assign o_mac_phase          = phase_r;
  assign o_mac_lag_start      = lag0_r;
  assign o_mac_first_block    = block_r == '0;
  assign o_mac_last_block     = last_block;
  assign o_mac_first_of_phase = fine || group_r == '0;
  assign o_mac_last_of_phase  = group_last;
  assign o_mac_last_of_pulse  = group_last && last_phase && (fine || run_exhaustive);
  assign o_mac_send_ref       = fine || group_r == '0;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // Events are registered, so they mark the cycle a block enters the array.
  logic              occ_r;
  logic              start_r;
  logic              end_r;
  logic  [CTX_W-1:0] event_ctx_r;
  logic              boundary_r;
  logic              withdrawn_r;
  logic  [CTX_W-1:0] withdrawn_ctx_r;
  mode_e             withdrawn_mode_r;
  logic              norm_abandon_r;
  slot_t             norm_abandon_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r               <= 1'b0;
      start_r             <= 1'b0;
      end_r               <= 1'b0;
      event_ctx_r         <= '0;
      boundary_r          <= 1'b0;
      withdrawn_r         <= 1'b0;
      withdrawn_ctx_r     <= '0;
      withdrawn_mode_r    <= MODE_EXHAUSTIVE;
      norm_abandon_r      <= 1'b0;
      norm_abandon_slot_r <= '0;
    end else begin
      occ_r       <= run_valid_r;
      start_r     <= issue && !started_r[run_slot_r];
      end_r       <= pulse_done;
      boundary_r  <= group_end;
      withdrawn_r <= withdraw_take;
      if (withdraw_take) begin
        withdrawn_ctx_r  <= withdraw_ctx_r;
        withdrawn_mode_r <= pulse_r[next_slot_r].mode;
      end
      norm_abandon_r <= |drop_r;
      if (run_valid_r) begin
        event_ctx_r <= run_ctx;
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (drop_send[s]) begin
          norm_abandon_slot_r <= slot_t'(s);
        end
      end
    end
  end

  assign o_occ_valid          = occ_r;
  assign o_occ_ctx            = event_ctx_r;
  assign o_start_valid        = start_r;
  assign o_start_ctx          = event_ctx_r;
  assign o_end_valid          = end_r;
  assign o_end_ctx            = event_ctx_r;
  assign o_boundary           = boundary_r;
  assign o_slot_busy          = {suspended_valid_r, next_valid_r, run_valid_r};
  assign o_withdrawn_valid    = withdrawn_r;
  assign o_withdrawn_ctx      = withdrawn_ctx_r;
  assign o_withdrawn_mode     = withdrawn_mode_r;
  assign o_norm_abandon_valid = norm_abandon_r;
  assign o_norm_abandon_slot  = norm_abandon_slot_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_slots_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      occupied
  ) == 32'(run_valid_r) + 32'(next_valid_r) + 32'(suspended_valid_r));

  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!run_valid_r || run_slot_r < slot_t'(NUM_SLOTS))
                   && (!next_valid_r || next_slot_r < slot_t'(NUM_SLOTS))
                   && (!suspended_valid_r || suspended_slot_r < slot_t'(NUM_SLOTS)));

  a_drop_not_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (drop_r & occupied) == '0);

  a_one_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({switch_now, stop, o_advance}));

  a_disp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_disp_valid && !o_disp_ready ##1 i_disp_valid |-> $stable(
      i_disp
  ));

  a_preempt_background_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) preempt |-> !run_rt && next_rt);

  a_suspended_background :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   suspended_valid_r |-> !pulse_r[suspended_slot_r].rt);

  a_suspended_under_rt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   suspended_valid_r && run_valid_r |-> run_rt);

  // Only a real-time pulse suspends another, and the suspended pulse resumes
  // ahead of any background pulse, so a preemption finds the suspended slot
  // free and never has to displace a pulse.
  a_no_displace :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) preempt |-> !suspended_valid_r);

  // Only a background pulse that has run no MAC cycle is withdrawn, and never
  // in a cycle in which the correlator switches to it
  a_withdraw_unstarted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   withdraw_take |-> !started_r[next_slot_r] && !next_rt
                   && !(switch_now && switch_from_next));

  a_lc_only_coarse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wait_lc_r && run_valid_r |-> !run_exhaustive && !fine);
`endif

endmodule
