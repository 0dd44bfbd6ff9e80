// =============================================================================
// saw_norm_peak.sv : cross-phase peak and side-lobe selection
// =============================================================================

module saw_norm_peak
  import saw_pkg::*;
  import saw_norm_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_rec_valid,
    input  phase_rec_t   i_rec,
    input  energy_t      i_rec_energy,
    input  logic         i_side_valid,
    input  power_t       i_side_fine,
    input  power_t       i_side_coarse,
    output logic         o_final_valid,
    output slot_t        o_final_slot,
    output logic         o_final_id,
    output pulse_final_t o_final
);

  localparam int unsigned TAIL_FIRST = XCMP_LAT + 1;
  localparam int unsigned TAIL_LAST = SIDE_LAT + XCMP_LAT;

  // Record fields up to the peak decision
  typedef struct packed {
    slot_t              slot;
    logic               id;
    logic [PHASE_W-1:0] phase;
    lag_idx_t           lag;
    power_t             power;
    energy_t            energy;
    energy_t            energy0;
    logic               start;
    logic               last;
    logic               fine;
    logic               candidate;
  } head_t;

  // Record fields from the peak decision to the side-lobe decision
  typedef struct packed {
    slot_t   slot;
    logic    id;
    energy_t energy;
    energy_t energy0;
    logic    last;
    logic    fine;
    logic    win;
  } tail_t;

  typedef struct packed {
    power_t fine;
    power_t coarse;
  } sides_t;

  // ---------------------------------------------------------------------------
  // Per-slot pulse state
  // ---------------------------------------------------------------------------
  logic     [       NUM_SLOTS-1:0] best_ok_r;
  logic     [       NUM_SLOTS-1:0] best_ok_nxt;
  logic     [         PHASE_W-1:0] best_phase_r    [           NUM_SLOTS];
  lag_idx_t                        best_lag_r      [           NUM_SLOTS];
  power_t                          best_power_r    [           NUM_SLOTS];
  energy_t                         best_energy_r   [           NUM_SLOTS];
  power_t                          side_power_r    [           NUM_SLOTS];
  energy_t                         side_energy_r   [           NUM_SLOTS];
  energy_t                         energy0_r       [           NUM_SLOTS];

  head_t                           head_r          [          1:XCMP_LAT];
  logic     [          XCMP_LAT:1] head_valid_r;
  tail_t                           tail_r          [TAIL_FIRST:TAIL_LAST];
  logic     [TAIL_LAST:TAIL_FIRST] tail_valid_r;
  sides_t                          sides_r         [SIDE_LAT+1:TAIL_LAST];

  head_t                           head_in;
  logic                            peak_valid;
  logic                            peak_gt;
  logic                            side_valid;
  logic                            side_gt;
  head_t                           decide;
  logic                            win;
  tail_t                           settle;
  sides_t                          settle_sides;
  logic                            use_coarse;
  power_t                          side_power_new;
  energy_t                         side_energy_new;

  // ---------------------------------------------------------------------------
  // Record intake
  // ---------------------------------------------------------------------------
  // A coarse record only resets the pulse and keeps the phase-0 energy. The
  // coarse peak always lies in the fine group, so the fine pass sees it again.
  always_comb begin
    head_in.slot      = i_rec.slot;
    head_in.id        = i_rec.id;
    head_in.phase     = i_rec.phase;
    head_in.lag       = i_rec.lag;
    head_in.power     = i_rec.power;
    head_in.energy    = i_rec_energy;
    head_in.energy0   = energy0_r[i_rec.slot];
    head_in.start     = i_rec.start;
    head_in.last      = i_rec.last;
    head_in.fine      = i_rec.fine;
    head_in.candidate = !i_rec.coarse && (i_rec_energy != '0);
  end

  always_ff @(posedge i_clk) begin
    if (i_rec_valid && i_rec.coarse) begin
      energy0_r[i_rec.slot] <= i_rec_energy;
    end
  end

  saw_norm_xcmp u_peak_cmp (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_rec_valid),
      .i_a_power (i_rec.power),
      .i_a_energy(i_rec_energy),
      .i_b_power (best_power_r[i_rec.slot]),
      .i_b_energy(best_energy_r[i_rec.slot]),
      .o_valid   (peak_valid),
      .o_gt      (peak_gt)
  );

  always_ff @(posedge i_clk) begin
    head_r[1] <= head_in;
    for (int stage = 2; stage <= XCMP_LAT; stage++) begin
      head_r[stage] <= head_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Peak decision
  // ---------------------------------------------------------------------------
  // Phases arrive in ascending order within a pulse, so a later phase must
  // beat the running peak strictly, which sends ties to the lower phase. The
  // decision is written before the next record reads the running peak,
  // because records are at least four cycles apart.
  always_comb begin
    decide = head_r[XCMP_LAT];
    win         = head_valid_r[XCMP_LAT] && decide.candidate
        && (decide.start || !best_ok_r[decide.slot] || peak_gt);
    best_ok_nxt = best_ok_r;
    if (head_valid_r[XCMP_LAT]) begin
      if (decide.start) begin
        best_ok_nxt[decide.slot] = 1'b0;
      end
      if (win) begin
        best_ok_nxt[decide.slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_ok_r <= '0;
    end else begin
      best_ok_r <= best_ok_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (win) begin
      best_phase_r[decide.slot]  <= decide.phase;
      best_lag_r[decide.slot]    <= decide.lag;
      best_power_r[decide.slot]  <= decide.power;
      best_energy_r[decide.slot] <= decide.energy;
    end
  end

  // ---------------------------------------------------------------------------
  // Tail to the side-lobe decision
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    tail_r[TAIL_FIRST] <= '{
        slot: decide.slot,
        id: decide.id,
        energy: decide.energy,
        energy0: decide.energy0,
        last: decide.last,
        fine: decide.fine,
        win: win
    };
    for (int stage = TAIL_FIRST + 1; stage <= TAIL_LAST; stage++) begin
      tail_r[stage] <= tail_r[stage-1];
    end
    sides_r[SIDE_LAT+1] <= '{fine: i_side_fine, coarse: i_side_coarse};
    for (int stage = SIDE_LAT + 2; stage <= TAIL_LAST; stage++) begin
      sides_r[stage] <= sides_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= '0;
      tail_valid_r <= '0;
    end else begin
      head_valid_r <= {head_valid_r[XCMP_LAT-1:1], i_rec_valid};
      tail_valid_r <= {tail_valid_r[TAIL_LAST-1:TAIL_FIRST], head_valid_r[XCMP_LAT]};
    end
  end

  // ---------------------------------------------------------------------------
  // Side-lobe decision
  // ---------------------------------------------------------------------------
  // In the fine pass the coarse side lobe is taken only when its ratio is
  // strictly larger. Equal ratios give the same quotient either way.
  saw_norm_xcmp u_side_cmp (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (tail_valid_r[SIDE_LAT]),
      .i_a_power (i_side_coarse),
      .i_a_energy(tail_r[SIDE_LAT].energy0),
      .i_b_power (i_side_fine),
      .i_b_energy(tail_r[SIDE_LAT].energy),
      .o_valid   (side_valid),
      .o_gt      (side_gt)
  );

  always_comb begin
    settle          = tail_r[TAIL_LAST];
    settle_sides    = sides_r[TAIL_LAST];
    use_coarse      = settle.fine && side_gt;
    side_power_new  = use_coarse ? settle_sides.coarse : settle_sides.fine;
    side_energy_new = use_coarse ? settle.energy0 : settle.energy;
  end

  always_ff @(posedge i_clk) begin
    if (tail_valid_r[TAIL_LAST] && settle.win) begin
      side_power_r[settle.slot]  <= side_power_new;
      side_energy_r[settle.slot] <= side_energy_new;
    end
  end

  // ---------------------------------------------------------------------------
  // Finished pulse
  // ---------------------------------------------------------------------------
  logic         final_valid_r;
  slot_t        final_slot_r;
  logic         final_id_r;
  pulse_final_t final_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_valid_r <= 1'b0;
    end else begin
      final_valid_r <= tail_valid_r[TAIL_LAST] && settle.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tail_valid_r[TAIL_LAST] && settle.last) begin
      final_slot_r        <= settle.slot;
      final_id_r          <= settle.id;
      final_r.ok          <= best_ok_r[settle.slot];
      final_r.phase       <= best_phase_r[settle.slot];
      final_r.lag         <= best_lag_r[settle.slot];
      final_r.power       <= best_power_r[settle.slot];
      final_r.energy      <= best_energy_r[settle.slot];
      final_r.side_power  <= settle.win ? side_power_new : side_power_r[settle.slot];
      final_r.side_energy <= settle.win ? side_energy_new : side_energy_r[settle.slot];
    end
  end

  assign o_final_valid = final_valid_r;
  assign o_final_slot  = final_slot_r;
  assign o_final_id    = final_id_r;
  assign o_final       = final_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SIDE_LAT > XCMP_LAT)
    else $fatal(1, "saw_norm_peak: side lobe must follow the peak decision");
  end

  // The running peak is read when a record enters and written when its
  // decision is made, so records must be at least XCMP_LAT + 1 cycles apart.
  a_record_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_valid |-> head_valid_r == '0);

  a_peak_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peak_valid == head_valid_r[XCMP_LAT]);

  a_side_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_side_valid == tail_valid_r[SIDE_LAT]);

  a_side_cmp_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) side_valid == tail_valid_r[TAIL_LAST]);

  a_phase_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r[XCMP_LAT] && decide.candidate && !decide.start && best_ok_r[decide.slot]
      |-> decide.phase >= best_phase_r[decide.slot]);
`endif

endmodule
