// =============================================================================
// saw_xcor_array.sv : 16 x 8 complex MAC array and accumulators
// =============================================================================

module saw_xcor_array
  import saw_pkg::*;
#(
    // Lag rows built from lag 0 up. Only the reduced layout of the array
    // builds fewer than GROUP_LAGS, and the missing correlations read zero.
    parameter int unsigned LAG_ROWS = GROUP_LAGS,

    localparam int unsigned NUM_SLOTS = XCOR_SLOTS,
    localparam int unsigned WIN_TAPS  = TAP_ROWS * LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Issued block
    input logic                i_valid,
    input slot_t               i_slot,
    input pass_e               i_pass,
    input logic  [PHASE_W-1:0] i_phase,
    input lag_t                i_lag_start,
    input logic                i_first_block,
    input logic                i_last_block,
    input logic                i_first_of_phase,
    input logic                i_last_of_phase,
    input logic                i_last_of_pulse,
    input logic                i_send_ref,
    input beat_t               i_rows          [TAP_ROWS],
    input beat_t               i_ref,

    input logic [NUM_SLOTS-1:0] i_kill,

    // Normalizer tokens
    output logic        o_ref_valid,
    output norm_ref_t   o_ref,
    output logic        o_group_valid,
    output norm_group_t o_group
);

  localparam int unsigned PROD_W = 2 * SAMPLE_W;
  localparam int unsigned PAIR_W = PROD_W + 2;
  localparam int unsigned SUM_W = PAIR_W + 2;
  localparam int unsigned PAIRS = LANES / 2;

  typedef struct packed {
    slot_t              slot;
    pass_e              pass;
    logic [PHASE_W-1:0] phase;
    lag_t               lag_start;
    logic               first_block;
    logic               last_block;
    logic               first_of_phase;
    logic               last_of_phase;
    logic               last_of_pulse;
  } mac_ctl_t;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    prod_t rr;
    prod_t ii;
    prod_t ir;
    prod_t ri;
  } cprod_t;

  if (LAG_ROWS < 1 || LAG_ROWS > GROUP_LAGS) begin : g_bad_rows
    $error("saw_xcor_array: LAG_ROWS %0d outside 1 to %0d", LAG_ROWS, GROUP_LAGS);
  end

  // ---------------------------------------------------------------------------
  // Stage 1: operands
  // ---------------------------------------------------------------------------
  logic     v1_r;
  mac_ctl_t ctl1_r;
  logic     send_ref1_r;
  csample_t x1_r        [WIN_TAPS];
  beat_t    r1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v1_r <= 1'b0;
    end else begin
      v1_r <= i_valid && !i_kill[i_slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      ctl1_r.slot           <= i_slot;
      ctl1_r.pass           <= i_pass;
      ctl1_r.phase          <= i_phase;
      ctl1_r.lag_start      <= i_lag_start;
      ctl1_r.first_block    <= i_first_block;
      ctl1_r.last_block     <= i_last_block;
      ctl1_r.first_of_phase <= i_first_of_phase;
      ctl1_r.last_of_phase  <= i_last_of_phase;
      ctl1_r.last_of_pulse  <= i_last_of_pulse;
      send_ref1_r           <= i_send_ref;
      r1_r                  <= i_ref;
      for (int row = 0; row < TAP_ROWS; row++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          x1_r[row*LANES+lane] <= i_rows[row][lane];
        end
      end
    end
  end

  // Reference beats of the first group of a phase go to the normalizer
  assign o_ref_valid = v1_r && send_ref1_r;
  assign o_ref.slot  = ctl1_r.slot;
  assign o_ref.phase = ctl1_r.phase;
  assign o_ref.first = ctl1_r.first_block;
  assign o_ref.last  = ctl1_r.last_block;
  assign o_ref.data  = r1_r;

  // ---------------------------------------------------------------------------
  // Stage 2: products
  // ---------------------------------------------------------------------------
  // Lag j of the group takes window tap i + j against reference lane i, with
  // the reference conjugated.
  logic                               v2_r;
  mac_ctl_t                           ctl2_r;

  // Packed, so synthesis keeps the products as registers and infers no memory
  cprod_t   [LAG_ROWS-1:0][LANES-1:0] prod2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v2_r <= 1'b0;
    end else begin
      v2_r <= v1_r && !i_kill[ctl1_r.slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (v1_r) begin
      ctl2_r <= ctl1_r;
      for (int j = 0; j < LAG_ROWS; j++) begin
        for (int i = 0; i < LANES; i++) begin
          prod2_r[j][i].rr <= $signed(x1_r[i+j].i) * $signed(r1_r[i].i);
          prod2_r[j][i].ii <= $signed(x1_r[i+j].q) * $signed(r1_r[i].q);
          prod2_r[j][i].ir <= $signed(x1_r[i+j].q) * $signed(r1_r[i].i);
          prod2_r[j][i].ri <= $signed(x1_r[i+j].i) * $signed(r1_r[i].q);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: adder tree levels 1 and 2
  // ---------------------------------------------------------------------------
  logic     v3_r;
  mac_ctl_t ctl3_r;
  pair_t    re3_r  [LAG_ROWS][PAIRS];
  pair_t    im3_r  [LAG_ROWS][PAIRS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v3_r <= 1'b0;
    end else begin
      v3_r <= v2_r && !i_kill[ctl2_r.slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (v2_r) begin
      ctl3_r <= ctl2_r;
      for (int j = 0; j < LAG_ROWS; j++) begin
        for (int k = 0; k < PAIRS; k++) begin
          re3_r[j][k] <= PAIR_W'(prod2_r[j][2*k].rr) + PAIR_W'(prod2_r[j][2*k].ii)
              + PAIR_W'(prod2_r[j][2*k+1].rr) + PAIR_W'(prod2_r[j][2*k+1].ii);
          im3_r[j][k] <= PAIR_W'(prod2_r[j][2*k].ir) - PAIR_W'(prod2_r[j][2*k].ri)
              + PAIR_W'(prod2_r[j][2*k+1].ir) - PAIR_W'(prod2_r[j][2*k+1].ri);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: adder tree levels 3 and 4
  // ---------------------------------------------------------------------------
  logic     v4_r;
  mac_ctl_t ctl4_r;
  sum_t     re4_r  [LAG_ROWS];
  sum_t     im4_r  [LAG_ROWS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v4_r <= 1'b0;
    end else begin
      v4_r <= v3_r && !i_kill[ctl3_r.slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (v3_r) begin
      ctl4_r <= ctl3_r;
      for (int j = 0; j < LAG_ROWS; j++) begin
        re4_r[j] <= SUM_W'(re3_r[j][0]) + SUM_W'(re3_r[j][1])
            + SUM_W'(re3_r[j][2]) + SUM_W'(re3_r[j][3]);
        im4_r[j] <= SUM_W'(im3_r[j][0]) + SUM_W'(im3_r[j][1])
            + SUM_W'(im3_r[j][2]) + SUM_W'(im3_r[j][3]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: accumulate into the filling bank
  // ---------------------------------------------------------------------------
  // The bank that completed a group is read by the group token while the
  // next group fills the other bank.
  logic                 acc_en;
  logic                 bank_r;
  ccorr_t               acc_r                  [2][LAG_ROWS];
  logic                 token_valid_r;
  logic                 token_bank_r;
  slot_t                token_slot_r;
  pass_e                token_pass_r;
  logic   [PHASE_W-1:0] token_phase_r;
  lag_t                 token_lag_start_r;
  logic                 token_first_of_phase_r;
  logic                 token_last_of_phase_r;
  logic                 token_last_of_pulse_r;

  assign acc_en = v4_r && !i_kill[ctl4_r.slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r        <= 1'b0;
      token_valid_r <= 1'b0;
    end else begin
      token_valid_r <= acc_en && ctl4_r.last_block;
      if (acc_en && ctl4_r.last_block) begin
        bank_r <= !bank_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_en) begin
      for (int j = 0; j < LAG_ROWS; j++) begin
        acc_r[bank_r][j].re <= (ctl4_r.first_block ? '0 : acc_r[bank_r][j].re) + CORR_W'(re4_r[j]);
        acc_r[bank_r][j].im <= (ctl4_r.first_block ? '0 : acc_r[bank_r][j].im) + CORR_W'(im4_r[j]);
      end
    end
    if (acc_en && ctl4_r.last_block) begin
      token_bank_r           <= bank_r;
      token_slot_r           <= ctl4_r.slot;
      token_pass_r           <= ctl4_r.pass;
      token_phase_r          <= ctl4_r.phase;
      token_lag_start_r      <= ctl4_r.lag_start;
      token_first_of_phase_r <= ctl4_r.first_of_phase;
      token_last_of_phase_r  <= ctl4_r.last_of_phase;
      token_last_of_pulse_r  <= ctl4_r.last_of_pulse;
    end
  end

  // ---------------------------------------------------------------------------
  // Group token
  // ---------------------------------------------------------------------------
  assign o_group_valid          = token_valid_r;
  assign o_group.slot           = token_slot_r;
  assign o_group.pass           = token_pass_r;
  assign o_group.phase          = token_phase_r;
  assign o_group.lag_start      = token_lag_start_r;
  assign o_group.first_of_phase = token_first_of_phase_r;
  assign o_group.last_of_phase  = token_last_of_phase_r;
  assign o_group.last_of_pulse  = token_last_of_pulse_r;

  for (genvar j = 0; j < GROUP_LAGS; j++) begin : g_corr
    if (j < LAG_ROWS) begin : g_built
      assign o_group.corr[j] = acc_r[token_bank_r][j];
    end else begin : g_absent
      assign o_group.corr[j] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [WROW_W:0] token_gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_gap_r <= '1;
    end else if (o_group_valid) begin
      token_gap_r <= '0;
    end else if (token_gap_r != '1) begin
      token_gap_r <= token_gap_r + 1'b1;
    end
  end

  // Groups of one bank alternate, so a token never meets a filling group
  a_group_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_group_valid |-> token_gap_r >= (WROW_W + 1)'(GROUP_CYCLES - 1));

  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_slot < slot_t'(NUM_SLOTS));
`endif

endmodule
