// =============================================================================
// saw_norm_side.sv : masked side-lobe maximum over a lag buffer
// =============================================================================

module saw_norm_side
  import saw_pkg::*;
  import saw_norm_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  lag_idx_t                  i_center,
    input  logic     [    SPAN_W-1:0] i_span,
    input  logic     [NUM_BLOCKS-1:0] i_block_ok,
    input  power_t   [NUM_BLOCKS-1:0] i_block_max,
    input  block_t   [NUM_BLOCKS-1:0] i_block,
    output logic                      o_valid,
    output power_t                    o_max
);

  localparam int unsigned CANDIDATES = NUM_BLOCKS + 2 * BLOCK_LAGS;
  localparam int unsigned LEVEL1 = CANDIDATES / 2;
  localparam int unsigned LEVEL2 = LEVEL1 / 2;
  localparam int unsigned LEVEL3 = LEVEL2 / 2;
  localparam int unsigned EDGE_W = LAG_IDX_W + 2;

  typedef logic signed [EDGE_W-1:0] edge_t;

  function automatic power_t max2(input power_t a, input power_t b);
    return (a >= b) ? a : b;
  endfunction

  // Three compares side by side, then a select
  function automatic power_t max3(input power_t a, input power_t b, input power_t c);
    logic a_ge_b;
    logic a_ge_c;
    logic b_ge_c;
    a_ge_b = (a >= b);
    a_ge_c = (a >= c);
    b_ge_c = (b >= c);
    if (a_ge_b && a_ge_c) begin
      return a;
    end else if (!a_ge_b && b_ge_c) begin
      return b;
    end
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Candidate selection
  // ---------------------------------------------------------------------------
  // A block wholly outside the main lobe contributes its maximum. The two
  // blocks that straddle the lobe edges contribute their outer lanes one by
  // one. An edge lane may repeat a whole block, which does not change the
  // maximum. Masked candidates are zero, so no candidate gives a zero lobe.
  edge_t                   lobe_low;
  edge_t                   lobe_high;
  edge_t                   left_lag;
  edge_t                   right_lag;
  logic                    left_ok;
  logic                    right_ok;
  logic   [   BLOCK_W-1:0] left_block;
  logic   [   BLOCK_W-1:0] right_block;
  logic   [    LANE_W-1:0] left_lane;
  logic   [    LANE_W-1:0] right_lane;
  power_t [CANDIDATES-1:0] candidate;
  power_t [CANDIDATES-1:0] candidate_r;
  power_t [    LEVEL1-1:0] level1_r;
  power_t [    LEVEL2-1:0] level2_r;
  power_t [    LEVEL3-1:0] level3_r;
  power_t                  max_r;
  logic   [  SIDE_LAT-1:0] valid_r;

  always_comb begin
    lobe_low    = $signed({2'b00, i_center}) - $signed({3'b000, i_span});
    lobe_high   = $signed({2'b00, i_center}) + $signed({3'b000, i_span});
    left_lag    = lobe_low - edge_t'(1);
    right_lag   = lobe_high + edge_t'(1);
    left_ok     = (left_lag >= 0);
    right_ok    = (right_lag < edge_t'(NUM_LAGS));
    left_block  = left_lag[LAG_IDX_W-1:LANE_W];
    left_lane   = left_lag[LANE_W-1:0];
    right_block = right_lag[LAG_IDX_W-1:LANE_W];
    right_lane  = right_lag[LANE_W-1:0];

    for (int block = 0; block < NUM_BLOCKS; block++) begin
      logic outside;
      outside = (edge_t'(BLOCK_LAGS * block + BLOCK_LAGS - 1) < lobe_low)
          || (edge_t'(BLOCK_LAGS * block) > lobe_high);
      candidate[block] = (i_valid && i_block_ok[block] && outside) ? i_block_max[block] : '0;
    end

    for (int lane = 0; lane < BLOCK_LAGS; lane++) begin
      candidate[NUM_BLOCKS+lane] = (i_valid && left_ok && i_block_ok[left_block]
          && LANE_W'(lane) <= left_lane) ? i_block[left_block][lane] : '0;
      candidate[NUM_BLOCKS+BLOCK_LAGS+lane] = (i_valid && right_ok && i_block_ok[right_block]
          && LANE_W'(lane) >= right_lane) ? i_block[right_block][lane] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Maximum tree, one compare level per stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    candidate_r <= candidate;
    for (int index = 0; index < LEVEL1; index++) begin
      level1_r[index] <= max2(candidate_r[2*index], candidate_r[2*index+1]);
    end
    for (int index = 0; index < LEVEL2; index++) begin
      level2_r[index] <= max2(level1_r[2*index], level1_r[2*index+1]);
    end
    for (int index = 0; index < LEVEL3; index++) begin
      level3_r[index] <= max2(level2_r[2*index], level2_r[2*index+1]);
    end
    max_r <= max3(level3_r[0], level3_r[1], level3_r[2]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[SIDE_LAT-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[SIDE_LAT-1];
  assign o_max   = max_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (LEVEL3 == 3 && CANDIDATES == 24)
    else $fatal(1, "saw_norm_side: tree sized for 24 candidates");
  end

  a_center_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_block_ok[i_center[LAG_IDX_W-1:LANE_W]]);
`endif

endmodule
