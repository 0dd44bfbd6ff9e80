// =============================================================================
// saw_norm_search.sv : group powers, phase peak and lag buffers
// =============================================================================

module saw_norm_search
  import saw_pkg::*;
  import saw_norm_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_group_valid,
    input  logic                             i_group_take,
    input  norm_group_t                      i_group,
    input  logic                             i_group_id,
    input  mode_e                            i_group_mode,
    input  logic        [   SPAN_W-1:0]      i_group_span,
    input  logic        [NUM_SLOTS-1:0][1:0] i_alive,
    output logic                             o_rec_valid,
    output phase_rec_t                       o_rec,
    output logic                             o_side_valid,
    output power_t                           o_side_fine,
    output power_t                           o_side_coarse,
    output logic                             o_lc_valid,
    output slot_t                            o_lc_slot,
    output lag_t                             o_lc
);

  localparam int unsigned HOLD_LAGS = GROUP_LAGS - BLOCK_LAGS;
  localparam int unsigned QUARTER_W = $clog2(GROUP_BLOCKS);
  localparam int unsigned WIDE_W = 2 * CORR_W;

  typedef struct packed {
    slot_t              slot;
    logic               id;
    logic [PHASE_W-1:0] phase;
    logic [BLOCK_W-1:0] block;
    logic               first;
    logic               last_phase;
    logic               last_pulse;
    logic               start;
    logic               coarse;
    logic               fine;
    logic [SPAN_W-1:0]  span;
  } quarter_t;

  // Partial products of one 32-bit square
  typedef struct packed {
    logic [2*HALF_W-1:0] high;
    logic [2*HALF_W-1:0] low;
    logic [2*HALF_W-1:0] mixed;
  } square_part_t;

  typedef square_part_t [1:0] lag_part_t;

  // ---------------------------------------------------------------------------
  // Quarter serializer
  // ---------------------------------------------------------------------------
  // Lags 0 to 3 of a token go straight into the multipliers, and the rest
  // are held and issued four per cycle. Tokens are at least four cycles apart.
  // The data path steers on the raw strobe, and only the valid bits wait for
  // the slot lookup that decides whether the token is taken.
  ccorr_t   [ HOLD_LAGS-1:0] hold_r;
  quarter_t                  hold_attr_r;
  logic                      hold_last_phase_r;
  logic                      hold_last_pulse_r;
  logic     [ QUARTER_W-1:0] hold_left_r;
  quarter_t                  token_attr;
  lag_idx_t                  token_lag;
  logic                      quarter_valid;
  ccorr_t   [BLOCK_LAGS-1:0] quarter_corr;
  quarter_t                  quarter_attr;

  always_comb begin
    token_lag             = LAG_IDX_W'(i_group.lag_start - lag_t'(LAG_MIN));
    token_attr.slot       = i_group.slot;
    token_attr.id         = i_group_id;
    token_attr.phase      = i_group.phase;
    token_attr.block      = token_lag[LAG_IDX_W-1:LANE_W];
    token_attr.first      = i_group.first_of_phase;
    token_attr.last_phase = 1'b0;
    token_attr.last_pulse = 1'b0;
    token_attr.start      = (i_group.pass == PASS_MAIN) && (i_group.phase == '0);
    token_attr.coarse     = (i_group_mode == MODE_COARSE_FINE) && (i_group.pass == PASS_MAIN);
    token_attr.fine       = (i_group.pass == PASS_FINE);
    token_attr.span       = i_group_span;
  end

  always_comb begin
    quarter_valid = i_group_take || (hold_left_r != '0);
    if (i_group_valid) begin
      quarter_corr = i_group.corr[BLOCK_LAGS-1:0];
      quarter_attr = token_attr;
    end else begin
      quarter_corr            = hold_r[BLOCK_LAGS-1:0];
      quarter_attr            = hold_attr_r;
      quarter_attr.last_phase = hold_last_phase_r && (hold_left_r == QUARTER_W'(1));
      quarter_attr.last_pulse = hold_last_pulse_r && (hold_left_r == QUARTER_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_left_r <= '0;
    end else if (i_group_take) begin
      hold_left_r <= QUARTER_W'(GROUP_BLOCKS - 1);
    end else if (hold_left_r != '0) begin
      hold_left_r <= hold_left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_group_valid) begin
      hold_r            <= i_group.corr[GROUP_LAGS-1:BLOCK_LAGS];
      hold_attr_r       <= token_attr;
      hold_attr_r.block <= token_attr.block + 1'b1;
      hold_attr_r.first <= 1'b0;
      hold_last_phase_r <= i_group.last_of_phase;
      hold_last_pulse_r <= i_group.last_of_pulse;
    end else if (hold_left_r != '0) begin
      hold_r            <= hold_r >> (BLOCK_LAGS * $bits(ccorr_t));
      hold_attr_r.block <= hold_attr_r.block + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: partial products of the squares
  // ---------------------------------------------------------------------------
  function automatic square_part_t square_parts(input corr_t value);
    logic signed  [  HALF_W-1:0] high;
    logic         [  HALF_W-1:0] low;
    logic signed  [2*HALF_W : 0] high_ext;
    logic signed  [2*HALF_W : 0] low_ext;
    logic         [2*HALF_W-1:0] mixed;
    square_part_t                part;
    high       = value[CORR_W-1:HALF_W];
    low        = value[HALF_W-1:0];
    high_ext   = (2 * HALF_W + 1)'(high);
    low_ext    = (2 * HALF_W + 1)'($signed({1'b0, low}));
    mixed      = (2 * HALF_W)'(high_ext * low_ext);
    part.high  = (2 * HALF_W)'(high_ext * high_ext);
    part.low   = {{HALF_W{1'b0}}, low} * {{HALF_W{1'b0}}, low};
    part.mixed = mixed;
    return part;
  endfunction

  lag_part_t [BLOCK_LAGS-1:0] part_r;
  quarter_t                   s1_attr_r;
  logic                       s1_valid_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < BLOCK_LAGS; lane++) begin
      part_r[lane][0] <= square_parts(quarter_corr[lane].re);
      part_r[lane][1] <= square_parts(quarter_corr[lane].im);
    end
    s1_attr_r <= quarter_attr;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: power, carry-save then one carry chain
  // ---------------------------------------------------------------------------
  function automatic power_t lag_power(input lag_part_t part);
    logic        [WIDE_W-1:0] term_re;
    logic        [WIDE_W-1:0] term_im;
    logic signed [WIDE_W-1:0] mixed_re;
    logic signed [WIDE_W-1:0] mixed_im;
    logic        [WIDE_W-1:0] sum_a;
    logic        [WIDE_W-1:0] carry_a;
    logic        [WIDE_W-1:0] sum_b;
    logic        [WIDE_W-1:0] carry_b;
    power_t                   total;
    term_re  = {part[0].high, part[0].low};
    term_im  = {part[1].high, part[1].low};
    mixed_re = WIDE_W'($signed(part[0].mixed));
    mixed_im = WIDE_W'($signed(part[1].mixed));
    mixed_re = mixed_re <<< (HALF_W + 1);
    mixed_im = mixed_im <<< (HALF_W + 1);
    sum_a    = term_re ^ term_im ^ mixed_re;
    carry_a  = ((term_re & term_im) | (term_re & mixed_re) | (term_im & mixed_re)) << 1;
    sum_b    = sum_a ^ carry_a ^ mixed_im;
    carry_b  = ((sum_a & carry_a) | (sum_a & mixed_im) | (carry_a & mixed_im)) << 1;
    total    = POWER_W'(sum_b + carry_b);
    return total;
  endfunction

  power_t   [BLOCK_LAGS-1:0] power_r;
  quarter_t                  s2_attr_r;
  logic                      s2_valid_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < BLOCK_LAGS; lane++) begin
      power_r[lane] <= lag_power(part_r[lane]);
    end
    s2_attr_r <= s1_attr_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= quarter_valid;
      s2_valid_r <= s1_valid_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: running phase peak, one compare level
  // ---------------------------------------------------------------------------
  // Every pair of the four new powers and each power against the running
  // peak are compared in parallel. A lane wins its quarter when it beats every
  // lower lag and ties or beats every higher one, so ties go to the lower lag.
  // The quarter replaces the running peak when any lane beats it, because the
  // winning lane then beats it too.
  logic     [BLOCK_LAGS-1:0][BLOCK_LAGS-1:0] later_gt;
  logic     [BLOCK_LAGS-1:0]                 above_best;
  logic     [BLOCK_LAGS-1:0]                 lane_win;
  power_t                                    quarter_max;
  logic     [    LANE_W-1:0]                 quarter_lane;
  logic                                      take_quarter;
  power_t                                    best_power_r;
  power_t                                    best_power_nxt;
  lag_idx_t                                  best_lag_r;
  lag_idx_t                                  best_lag_nxt;

  always_comb begin
    later_gt = '0;
    for (int early = 0; early < BLOCK_LAGS; early++) begin
      for (int late = early + 1; late < BLOCK_LAGS; late++) begin
        later_gt[early][late] = power_r[late] > power_r[early];
      end
    end

    for (int lane = 0; lane < BLOCK_LAGS; lane++) begin
      above_best[lane] = power_r[lane] > best_power_r;
      lane_win[lane]   = 1'b1;
      for (int other = 0; other < BLOCK_LAGS; other++) begin
        if (other < lane) begin
          lane_win[lane] = lane_win[lane] && later_gt[other][lane];
        end else if (other > lane) begin
          lane_win[lane] = lane_win[lane] && !later_gt[lane][other];
        end
      end
    end

    quarter_max  = '0;
    quarter_lane = '0;
    for (int lane = 0; lane < BLOCK_LAGS; lane++) begin
      if (lane_win[lane]) begin
        quarter_max  = quarter_max | power_r[lane];
        quarter_lane = quarter_lane | LANE_W'(lane);
      end
    end

    take_quarter   = s2_attr_r.first || |above_best;
    best_power_nxt = best_power_r;
    best_lag_nxt   = best_lag_r;
    if (s2_valid_r && take_quarter) begin
      best_power_nxt = quarter_max;
      best_lag_nxt   = {s2_attr_r.block, quarter_lane};
    end
  end

  always_ff @(posedge i_clk) begin
    best_power_r <= best_power_nxt;
    best_lag_r   <= best_lag_nxt;
  end

  // ---------------------------------------------------------------------------
  // Lag buffers
  // ---------------------------------------------------------------------------
  // The phase buffer holds the powers of the phase in progress and the coarse
  // buffer the phase-0 powers of a coarse pass. The side-lobe engines read
  // both in the cycle the phase record appears, which is the same cycle in
  // which the first quarter of the next token at the shortest spacing is
  // written, so no second copy is needed.
  logic   [NUM_BLOCKS-1:0] block_ok_r;
  logic   [NUM_BLOCKS-1:0] block_ok_nxt;
  power_t [NUM_BLOCKS-1:0] block_max_r;
  block_t [NUM_BLOCKS-1:0] block_r;
  logic   [NUM_BLOCKS-1:0] coarse_ok_r;
  logic   [NUM_BLOCKS-1:0] coarse_ok_nxt;
  power_t [NUM_BLOCKS-1:0] coarse_max_r;
  block_t [NUM_BLOCKS-1:0] coarse_r;

  always_comb begin
    block_ok_nxt  = block_ok_r;
    coarse_ok_nxt = coarse_ok_r;
    if (s2_valid_r) begin
      if (s2_attr_r.first) begin
        block_ok_nxt = '0;
      end
      block_ok_nxt[s2_attr_r.block] = 1'b1;
      if (s2_attr_r.coarse) begin
        if (s2_attr_r.first) begin
          coarse_ok_nxt = '0;
        end
        coarse_ok_nxt[s2_attr_r.block] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_ok_r  <= '0;
      coarse_ok_r <= '0;
    end else begin
      block_ok_r  <= block_ok_nxt;
      coarse_ok_r <= coarse_ok_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      block_max_r[s2_attr_r.block] <= quarter_max;
      block_r[s2_attr_r.block]     <= power_r;
      if (s2_attr_r.coarse) begin
        coarse_max_r[s2_attr_r.block] <= quarter_max;
        coarse_r[s2_attr_r.block]     <= power_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase record and coarse peak
  // ---------------------------------------------------------------------------
  logic                    rec_valid_r;
  phase_rec_t              rec_r;
  logic       [SPAN_W-1:0] rec_span_r;
  logic                    lc_valid_r;
  slot_t                   lc_slot_r;
  lag_t                    lc_r;
  logic                    phase_done;

  assign phase_done = s2_valid_r && s2_attr_r.last_phase;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
      lc_valid_r  <= 1'b0;
    end else begin
      rec_valid_r <= phase_done;
      lc_valid_r  <= phase_done && s2_attr_r.coarse && i_alive[s2_attr_r.slot][s2_attr_r.id];
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_done) begin
      rec_r.slot   <= s2_attr_r.slot;
      rec_r.id     <= s2_attr_r.id;
      rec_r.phase  <= s2_attr_r.phase;
      rec_r.lag    <= best_lag_nxt;
      rec_r.power  <= best_power_nxt;
      rec_r.start  <= s2_attr_r.start;
      rec_r.last   <= s2_attr_r.last_pulse;
      rec_r.coarse <= s2_attr_r.coarse;
      rec_r.fine   <= s2_attr_r.fine;
      rec_span_r   <= s2_attr_r.span;
      lc_slot_r    <= s2_attr_r.slot;
      lc_r         <= lag_of(best_lag_nxt);
    end
  end

  assign o_rec_valid = rec_valid_r;
  assign o_rec       = rec_r;
  assign o_lc_valid  = lc_valid_r;
  assign o_lc_slot   = lc_slot_r;
  assign o_lc        = lc_r;

  // ---------------------------------------------------------------------------
  // Side-lobe engines
  // ---------------------------------------------------------------------------
  logic coarse_side_valid;

  saw_norm_side u_phase_side (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (rec_valid_r),
      .i_center   (rec_r.lag),
      .i_span     (rec_span_r),
      .i_block_ok (block_ok_r),
      .i_block_max(block_max_r),
      .i_block    (block_r),
      .o_valid    (o_side_valid),
      .o_max      (o_side_fine)
  );

  saw_norm_side u_coarse_side (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (rec_valid_r && rec_r.fine),
      .i_center   (rec_r.lag),
      .i_span     (rec_span_r),
      .i_block_ok (coarse_ok_r),
      .i_block_max(coarse_max_r),
      .i_block    (coarse_r),
      .o_valid    (coarse_side_valid),
      .o_max      (o_side_coarse)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_take_is_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_group_take |-> i_group_valid);

  a_token_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_group_valid |-> hold_left_r == '0);

  a_lag_start_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_group_valid |-> token_lag[2:0] == '0 && token_lag <= LAG_IDX_W'(NUM_LAGS - GROUP_LAGS));

  a_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> $onehot(lane_win));

  a_coarse_side_only_fine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) coarse_side_valid |-> o_side_valid);

  a_fine_has_coarse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_valid_r && rec_r.fine |-> coarse_ok_r == '1);

  a_phase_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_valid_r && !rec_r.fine |-> block_ok_r == '1);
`endif

endmodule
