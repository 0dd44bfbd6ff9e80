// =============================================================================
// saw_cap_detect.sv : eight-sample energy trigger with holdoff
// =============================================================================

module saw_cap_detect
  import saw_pkg::*;
#(
    parameter int unsigned HOLD_W = 17
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  beat_t                  i_beat,
    input  logic  [          31:0] i_threshold,
    input  logic  [    HOLD_W-1:0] i_holdoff,
    output logic                   o_valid,
    output beat_t                  o_beat,
    output logic                   o_trig,
    output logic  [LANE_IDX_W-1:0] o_lane
);

  localparam int unsigned SQ_W = 2 * SAMPLE_W - 1;
  localparam int unsigned POW_W = SQ_W + 1;
  localparam int unsigned PAIR_W = POW_W + 1;
  localparam int unsigned E8_W = POW_W + LANE_IDX_W;
  localparam int unsigned SPAN = 2 * LANES - 1;

  typedef logic [SQ_W-1:0] square_t;
  typedef logic [POW_W-1:0] power_t;
  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic [E8_W-1:0] e8_t;

  function automatic square_t square(input sample_t x);
    logic signed [2*SAMPLE_W-1:0] wide;
    wide = (2 * SAMPLE_W)'(x);
    wide = wide * wide;
    return wide[SQ_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic  in_valid_r;
  beat_t in_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_beat_r <= i_beat;
    end
  end

  // ---------------------------------------------------------------------------
  // Squares
  // ---------------------------------------------------------------------------
  logic    sq_valid_r;
  beat_t   sq_beat_r;
  square_t sq_i_r     [LANES];
  square_t sq_q_r     [LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_valid_r <= 1'b0;
    end else begin
      sq_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      sq_beat_r <= in_beat_r;
      for (int l = 0; l < LANES; l++) begin
        sq_i_r[l] <= square(in_beat_r[l].i);
        sq_q_r[l] <= square(in_beat_r[l].q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane power and pair sums
  // ---------------------------------------------------------------------------
  // The sliding sums run over the last seven lanes of the previous beat and
  // the eight lanes of this one. Position k of that span holds previous lane
  // k + 1 for k < 7 and current lane k - 7 above.
  power_t power        [ LANES];
  power_t prev_power_r [ LANES];
  power_t span_power   [  SPAN];
  logic   pair_valid_r;
  beat_t  pair_beat_r;
  pair_t  pair_r       [SPAN-1];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      power[l] = power_t'(sq_i_r[l]) + power_t'(sq_q_r[l]);
    end
    for (int k = 0; k < LANES - 1; k++) begin
      span_power[k] = prev_power_r[k+1];
    end
    for (int l = 0; l < LANES; l++) begin
      span_power[LANES-1+l] = power[l];
    end
  end

  // Samples before the first one are zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= 1'b0;
      for (int l = 0; l < LANES; l++) begin
        prev_power_r[l] <= '0;
      end
    end else begin
      pair_valid_r <= sq_valid_r;
      if (sq_valid_r) begin
        prev_power_r <= power;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sq_valid_r) begin
      pair_beat_r <= sq_beat_r;
      for (int k = 0; k < SPAN - 1; k++) begin
        pair_r[k] <= pair_t'(span_power[k]) + pair_t'(span_power[k+1]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Quad and octet sums
  // ---------------------------------------------------------------------------
  e8_t   quad       [SPAN-3];
  logic  e8_valid_r;
  beat_t e8_beat_r;
  e8_t   e8_r       [ LANES];

  always_comb begin
    for (int k = 0; k < SPAN - 3; k++) begin
      quad[k] = e8_t'(pair_r[k]) + e8_t'(pair_r[k+2]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e8_valid_r <= 1'b0;
    end else begin
      e8_valid_r <= pair_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pair_valid_r) begin
      e8_beat_r <= pair_beat_r;
      for (int l = 0; l < LANES; l++) begin
        e8_r[l] <= quad[l] + quad[l+4];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold compare
  // ---------------------------------------------------------------------------
  logic              hit_valid_r;
  beat_t             hit_beat_r;
  logic  [LANES-1:0] hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_valid_r <= 1'b0;
    end else begin
      hit_valid_r <= e8_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (e8_valid_r) begin
      hit_beat_r <= e8_beat_r;
      for (int l = 0; l < LANES; l++) begin
        hit_r[l] <= (32'(e8_r[l]) >= i_threshold);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Holdoff and first lane
  // ---------------------------------------------------------------------------
  // block_r counts the samples at the start of the next beat that fall inside
  // the holdoff of the last trigger.
  logic  [           HOLD_W-1:0] block_r;
  logic  [           HOLD_W-1:0] block_nxt;
  logic  [           HOLD_W-1:0] hold_base_r;
  logic  [HOLD_W-LANE_IDX_W-1:0] hold_high_inc_r;
  logic  [         LANE_IDX_W:0] hold_low_sum;
  logic                          block_all;
  logic  [            LANES-1:0] allowed;
  logic  [            LANES-1:0] first;
  logic                          trig;
  logic  [       LANE_IDX_W-1:0] lane;
  logic                          out_valid_r;
  beat_t                         out_beat_r;
  logic                          out_trig_r;
  logic  [       LANE_IDX_W-1:0] out_lane_r;

  // The lowest allowed lane is isolated with a two's complement mask and
  // encoded without a priority chain.
  always_comb begin
    block_all = (block_r[HOLD_W-1:LANE_IDX_W] != '0);
    for (int l = 0; l < LANES; l++) begin
      allowed[l] = hit_r[l] && !block_all && (LANE_IDX_W'(l) >= block_r[LANE_IDX_W-1:0]);
    end
    first = allowed & (~allowed + 1'b1);
    trig  = |allowed;
    lane  = '0;
    for (int l = 0; l < LANES; l++) begin
      lane = lane | (first[l] ? LANE_IDX_W'(l) : LANE_IDX_W'(0));
    end

    // Carry-select add of the lane, so the carry chain stays off the lane path
    hold_low_sum = {1'b0, hold_base_r[LANE_IDX_W-1:0]} + {1'b0, lane};
    if (trig) begin
      block_nxt = {
        hold_low_sum[LANE_IDX_W] ? hold_high_inc_r : hold_base_r[HOLD_W-1:LANE_IDX_W],
        hold_low_sum[LANE_IDX_W-1:0]
      };
    end else if (block_all) begin
      block_nxt = block_r - HOLD_W'(LANES);
    end else begin
      block_nxt = '0;
    end
  end

  // Holdoff terms are registered, so a new setting applies one cycle later.
  // The upper part of H - 8, plus one, is simply the upper part of H.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_base_r     <= '0;
      hold_high_inc_r <= '0;
    end else begin
      hold_base_r     <= i_holdoff - HOLD_W'(LANES);
      hold_high_inc_r <= i_holdoff[HOLD_W-1:LANE_IDX_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_r     <= '0;
      out_valid_r <= 1'b0;
      out_trig_r  <= 1'b0;
      out_lane_r  <= '0;
    end else begin
      out_valid_r <= hit_valid_r;
      out_trig_r  <= hit_valid_r && trig;
      if (hit_valid_r) begin
        block_r    <= block_nxt;
        out_lane_r <= lane;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hit_valid_r) begin
      out_beat_r <= hit_beat_r;
    end
  end

  assign o_valid = out_valid_r;
  assign o_beat  = out_beat_r;
  assign o_trig  = out_trig_r;
  assign o_lane  = out_lane_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_holdoff_covers_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   hit_valid_r && trig |-> i_holdoff >= HOLD_W'(LANES));

  a_trig_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig |-> o_valid);
`endif

endmodule
