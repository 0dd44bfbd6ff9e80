// =============================================================================
// saw_norm.sv : correlation normalizer, peak search and verdicts
// =============================================================================

module saw_norm
  import saw_pkg::*;
  import saw_norm_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_begin_valid,
    input  norm_begin_t i_begin,
    input  logic        i_win_valid,
    input  norm_win_t   i_win,
    input  logic        i_ref_valid,
    input  norm_ref_t   i_ref,
    input  logic        i_group_valid,
    input  norm_group_t i_group,
    input  logic        i_abandon_valid,
    input  slot_t       i_abandon_slot,
    output logic        o_lc_valid,
    output slot_t       o_lc_slot,
    output lag_t        o_lc,
    output logic        o_res_valid,
    output result_t     o_res
);

  localparam int unsigned ENTRY_TAG_W = $bits(slot_t) + 1;
  localparam int unsigned PHASE_TAG_W = $bits(slot_t) + PHASE_W;

  if ($bits(slot_t) != $clog2(NUM_SLOTS)) begin : g_bad_slots
    $error("saw_norm: %0d-bit slot_t for %0d slots", $bits(slot_t), NUM_SLOTS);
  end

  // ---------------------------------------------------------------------------
  // Pulse entries
  // ---------------------------------------------------------------------------
  // Each slot has two entries. The live entry belongs to the pulse whose
  // groups are arriving or suspended, and the staged entry to a pulse that
  // has sent its header but no group yet. A new pulse can be staged in a slot
  // before the last group of the previous one arrives, and the previous
  // pulse's result still reads its own entry after the swap.
  logic        [NUM_SLOTS-1:0]      live_id_r;
  logic        [NUM_SLOTS-1:0]      live_id_nxt;
  logic        [NUM_SLOTS-1:0]      staged_r;
  logic        [NUM_SLOTS-1:0]      staged_nxt;
  logic        [NUM_SLOTS-1:0]      open_r;
  logic        [NUM_SLOTS-1:0]      open_nxt;
  logic        [NUM_SLOTS-1:0][1:0] alive_r;
  logic        [NUM_SLOTS-1:0][1:0] alive_nxt;
  logic        [NUM_SLOTS-1:0]      row_first_r;
  logic        [NUM_SLOTS-1:0]      row_first_nxt;
  logic        [NUM_SLOTS-1:0]      row_entry_r;
  pulse_meta_t                      meta_r            [NUM_SLOTS][2];
  logic        [   SPAN_W-1:0]      span_r            [NUM_SLOTS][2];
  pulse_meta_t                      begin_meta;

  slot_t                            group_slot;
  logic                             group_start;
  logic                             group_take_staged;
  logic                             group_id;
  logic                             group_accept;
  mode_e                            group_mode;
  logic        [   SPAN_W-1:0]      group_span;

  // A pulse starts with phase 0 of its first pass at the lowest lag group.
  // The same shape also restarts a suspended pulse, which is told apart by
  // the absence of a staged entry.
  always_comb begin
    group_slot = i_group.slot;
    group_start       = (i_group.pass == PASS_MAIN) && (i_group.phase == '0)
        && i_group.first_of_phase && (i_group.lag_start == lag_t'(LAG_MIN));
    group_take_staged = group_start && staged_r[group_slot];
    group_id = live_id_r[group_slot] ^ group_take_staged;
    group_accept = i_group_valid && (group_take_staged || open_r[group_slot]);
    group_mode = meta_r[group_slot][group_id].mode;
    group_span = span_r[group_slot][group_id];
  end

  always_comb begin
    live_id_nxt   = live_id_r;
    staged_nxt    = staged_r;
    open_nxt      = open_r;
    alive_nxt     = alive_r;
    row_first_nxt = row_first_r;

    if (i_group_valid && group_take_staged) begin
      live_id_nxt[group_slot]         = group_id;
      staged_nxt[group_slot]          = 1'b0;
      open_nxt[group_slot]            = 1'b1;
      alive_nxt[group_slot][group_id] = 1'b1;
    end
    if (group_accept && i_group.last_of_pulse) begin
      open_nxt[group_slot] = 1'b0;
    end

    // Abandon hits the staged pulse if there is one, else the open live
    // pulse. A pulse whose last group has arrived still gives its result.
    if (i_abandon_valid) begin
      if (staged_nxt[i_abandon_slot]) begin
        staged_nxt[i_abandon_slot] = 1'b0;
      end else if (open_nxt[i_abandon_slot]) begin
        open_nxt[i_abandon_slot] = 1'b0;
        alive_nxt[i_abandon_slot][live_id_nxt[i_abandon_slot]] = 1'b0;
      end
    end

    if (i_win_valid) begin
      row_first_nxt[i_win.slot] = 1'b0;
    end
    if (i_begin_valid) begin
      staged_nxt[i_begin.slot]    = 1'b1;
      row_first_nxt[i_begin.slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_id_r   <= '0;
      staged_r    <= '0;
      open_r      <= '0;
      alive_r     <= '0;
      row_first_r <= '0;
    end else begin
      live_id_r   <= live_id_nxt;
      staged_r    <= staged_nxt;
      open_r      <= open_nxt;
      alive_r     <= alive_nxt;
      row_first_r <= row_first_nxt;
    end
  end

  always_comb begin
    begin_meta.ticket    = i_begin.ticket;
    begin_meta.ctx       = i_begin.ctx;
    begin_meta.seg       = i_begin.seg;
    begin_meta.mode      = i_begin.mode;
    begin_meta.main_min  = i_begin.main_min;
    begin_meta.side_max  = i_begin.side_max;
    begin_meta.timestamp = i_begin.timestamp;
    begin_meta.seq       = i_begin.seq;
    begin_meta.gen       = i_begin.gen;
  end

  always_ff @(posedge i_clk) begin
    if (i_begin_valid) begin
      meta_r[i_begin.slot][!live_id_r[i_begin.slot]] <= begin_meta;
      span_r[i_begin.slot][!live_id_r[i_begin.slot]] <= i_begin.span;
      row_entry_r[i_begin.slot]                      <= !live_id_r[i_begin.slot];
    end
  end

  // ---------------------------------------------------------------------------
  // Window energy
  // ---------------------------------------------------------------------------
  logic                      win_done;
  logic    [ENTRY_TAG_W-1:0] win_done_tag;
  energy_t                   win_energy;
  energy_t                   ex_r         [NUM_SLOTS][2];

  saw_norm_energy #(
      .TAG_W(ENTRY_TAG_W)
  ) u_win_energy (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_win_valid),
      .i_beat  (i_win.data),
      .i_first (row_first_r[i_win.slot]),
      .i_last  (i_win.last),
      .i_tag   ({i_win.slot, row_entry_r[i_win.slot]}),
      .o_valid (win_done),
      .o_tag   (win_done_tag),
      .o_energy(win_energy)
  );

  always_ff @(posedge i_clk) begin
    if (win_done) begin
      ex_r[win_done_tag[ENTRY_TAG_W-1:1]][win_done_tag[0]] <= win_energy;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference energies
  // ---------------------------------------------------------------------------
  logic                      ref_done;
  logic    [PHASE_TAG_W-1:0] ref_done_tag;
  energy_t                   ref_energy;
  energy_t                   er_r         [NUM_SLOTS][NUM_PHASES];

  saw_norm_energy #(
      .TAG_W(PHASE_TAG_W)
  ) u_ref_energy (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_ref_valid),
      .i_beat  (i_ref.data),
      .i_first (i_ref.first),
      .i_last  (i_ref.last),
      .i_tag   ({i_ref.slot, i_ref.phase}),
      .o_valid (ref_done),
      .o_tag   (ref_done_tag),
      .o_energy(ref_energy)
  );

  always_ff @(posedge i_clk) begin
    if (ref_done) begin
      er_r[ref_done_tag[PHASE_TAG_W-1:PHASE_W]][ref_done_tag[PHASE_W-1:0]] <= ref_energy;
    end
  end

  // ---------------------------------------------------------------------------
  // Strobes held low in reset
  // ---------------------------------------------------------------------------
  // The flops behind these strobes are cleared at the first reset edge, so
  // the strobes are also gated to stay low before it.
  logic lc_valid_raw;
  logic res_valid_raw;

  assign o_lc_valid  = lc_valid_raw && i_rst_n;
  assign o_res_valid = res_valid_raw && i_rst_n;

  // ---------------------------------------------------------------------------
  // Group token register
  // ---------------------------------------------------------------------------
  // The token is registered after the entry lookup, because at the top level
  // it comes from the accumulator bank select and would otherwise run through
  // the quarter select into the squaring multipliers in the same cycle. The
  // entry state is still updated in the cycle the token arrives.
  logic                     group_valid_r;
  logic                     group_take_r;
  norm_group_t              group_r;
  logic                     group_id_r;
  mode_e                    group_mode_r;
  logic        [SPAN_W-1:0] group_span_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_valid_r <= 1'b0;
      group_take_r  <= 1'b0;
    end else begin
      group_valid_r <= i_group_valid;
      group_take_r  <= group_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_group_valid) begin
      group_r      <= i_group;
      group_id_r   <= group_id;
      group_mode_r <= group_mode;
      group_span_r <= group_span;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase search
  // ---------------------------------------------------------------------------
  logic       rec_valid;
  phase_rec_t rec;
  logic       side_valid;
  power_t     side_fine;
  power_t     side_coarse;

  saw_norm_search u_search (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_group_valid(group_valid_r),
      .i_group_take (group_take_r),
      .i_group      (group_r),
      .i_group_id   (group_id_r),
      .i_group_mode (group_mode_r),
      .i_group_span (group_span_r),
      .i_alive      (alive_r),
      .o_rec_valid  (rec_valid),
      .o_rec        (rec),
      .o_side_valid (side_valid),
      .o_side_fine  (side_fine),
      .o_side_coarse(side_coarse),
      .o_lc_valid   (lc_valid_raw),
      .o_lc_slot    (o_lc_slot),
      .o_lc         (o_lc)
  );

  // ---------------------------------------------------------------------------
  // Cross-phase peak and side lobe
  // ---------------------------------------------------------------------------
  logic         final_valid;
  slot_t        final_slot;
  logic         final_id;
  pulse_final_t final_pulse;

  saw_norm_peak u_peak (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec_valid  (rec_valid),
      .i_rec        (rec),
      .i_rec_energy (er_r[rec.slot][rec.phase]),
      .i_side_valid (side_valid),
      .i_side_fine  (side_fine),
      .i_side_coarse(side_coarse),
      .o_final_valid(final_valid),
      .o_final_slot (final_slot),
      .o_final_id   (final_id),
      .o_final      (final_pulse)
  );

  // ---------------------------------------------------------------------------
  // Division and verdict
  // ---------------------------------------------------------------------------
  // A pulse whose last group was taken can no longer be abandoned, so every
  // finished pulse gives a result.
  logic final_take;

  assign final_take = final_valid;

  saw_norm_finish u_finish (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (final_take),
      .i_final    (final_pulse),
      .i_meta     (meta_r[final_slot][final_id]),
      .i_ex       (ex_r[final_slot][final_id]),
      .o_res_valid(res_valid_raw),
      .o_res      (o_res)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Energy presence, kept for the checks only. Er of a slot and phase is
  // held once per slot, so its flag is kept per entry and names the pulse
  // whose reference beats were measured last. The begin token clears every
  // flag of the entry it stages, so a record can only find an Er measured
  // for its own pulse.
  localparam int unsigned ENERGY_LATENCY = 4;

  logic [NUM_SLOTS-1:0][1:0] ex_ok_r;
  logic [NUM_SLOTS-1:0][1:0][NUM_PHASES-1:0] er_ok_r;
  logic ref_id;
  logic [ENERGY_LATENCY-1:0] ref_id_r;
  logic [ENERGY_LATENCY-1:0] ref_last_r;
  slot_t ref_done_slot;
  logic [PHASE_W-1:0] ref_done_phase;
  logic ref_done_id;

  // Reference beats belong to the staged pulse of their slot if there is one
  assign ref_id = staged_r[i_ref.slot] ? !live_id_r[i_ref.slot] : live_id_r[i_ref.slot];
  assign ref_done_slot = ref_done_tag[PHASE_TAG_W-1:PHASE_W];
  assign ref_done_phase = ref_done_tag[PHASE_W-1:0];
  assign ref_done_id = ref_id_r[ENERGY_LATENCY-1];

  always_ff @(posedge i_clk) begin
    ref_id_r   <= {ref_id_r[ENERGY_LATENCY-2:0], ref_id};
    ref_last_r <= {ref_last_r[ENERGY_LATENCY-2:0], i_ref_valid && i_ref.last};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_ok_r <= '0;
      er_ok_r <= '0;
    end else begin
      if (win_done) begin
        ex_ok_r[win_done_tag[ENTRY_TAG_W-1:1]][win_done_tag[0]] <= 1'b1;
      end
      if (i_begin_valid) begin
        ex_ok_r[i_begin.slot][!live_id_r[i_begin.slot]] <= 1'b0;
        er_ok_r[i_begin.slot][!live_id_r[i_begin.slot]] <= '0;
      end
      if (ref_done) begin
        er_ok_r[ref_done_slot][ref_done_id][ref_done_phase]  <= 1'b1;
        er_ok_r[ref_done_slot][!ref_done_id][ref_done_phase] <= 1'b0;
      end
    end
  end

  logic ref_open_r;
  slot_t ref_slot_r;
  logic [PHASE_W-1:0] ref_phase_r;
  logic win_open_r;
  slot_t win_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_open_r <= 1'b0;
      win_open_r <= 1'b0;
    end else begin
      if (i_ref_valid) begin
        ref_open_r  <= !i_ref.last;
        ref_slot_r  <= i_ref.slot;
        ref_phase_r <= i_ref.phase;
      end
      if (i_win_valid) begin
        win_open_r <= !i_win.last;
        win_slot_r <= i_win.slot;
      end
    end
  end

  a_ref_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ref_valid && !i_ref.first |-> ref_open_r && ref_slot_r == i_ref.slot
      && ref_phase_r == i_ref.phase);

  a_win_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_win_valid && !row_first_r[i_win.slot] |-> win_open_r && win_slot_r == i_win.slot);

  a_win_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_win_valid && !(i_abandon_valid && i_abandon_slot == i_win.slot) |-> staged_r[i_win.slot]);

  a_start_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_group_valid && group_take_staged |-> !open_r[group_slot]);

  a_slot_change_starts_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_group_valid && group_accept && $past(
      group_accept
  ) && group_slot != $past(
      group_slot
  ) |-> i_group.first_of_phase);

  a_begin_not_with_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_begin_valid && i_group_valid |-> !(group_take_staged && i_begin.slot == group_slot));

  a_begin_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_begin_valid && !(i_abandon_valid && i_abandon_slot == i_begin.slot)
      |-> !staged_r[i_begin.slot]);

  a_energy_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_valid && alive_r[rec.slot][rec.id] |-> er_ok_r[rec.slot][rec.id][rec.phase]);

  a_energy_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ref_done |-> ref_last_r[ENERGY_LATENCY-1]);

  a_final_alive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      final_valid |-> alive_r[final_slot][final_id]);

  a_window_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      final_take |-> ex_ok_r[final_slot][final_id]);

  a_slots_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_begin_valid || int'(i_begin.slot) < NUM_SLOTS)
      && (!i_win_valid || int'(i_win.slot) < NUM_SLOTS)
      && (!i_ref_valid || int'(i_ref.slot) < NUM_SLOTS)
      && (!i_group_valid || int'(i_group.slot) < NUM_SLOTS)
      && (!i_abandon_valid || int'(i_abandon_slot) < NUM_SLOTS));

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_res_valid, o_lc_valid}));
`endif

endmodule
