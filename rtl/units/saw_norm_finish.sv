// =============================================================================
// saw_norm_finish.sv : denominators, division and pulse verdict
// =============================================================================

module saw_norm_finish
  import saw_pkg::*;
  import saw_norm_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_valid,
    input  pulse_final_t i_final,
    input  pulse_meta_t  i_meta,
    input  energy_t      i_ex,
    output logic         o_res_valid,
    output result_t      o_res
);

  localparam int unsigned META_DEPTH = 8;
  localparam logic [QUOT_W-1:0] RHO2_ONE = 1 << RHO2_FRAC;

  // Header and placement of a pulse while its quotients are computed
  typedef struct packed {
    pulse_meta_t        header;
    lag_idx_t           lag;
    logic [PHASE_W-1:0] phase;
    logic               ok;
  } meta_t;

  // Energy product Ex x Er as four 16-bit partial products
  typedef struct packed {
    logic [2*HALF_W-1:0] high;
    logic [2*HALF_W-1:0] low;
    logic [2*HALF_W-1:0] mixed_a;
    logic [2*HALF_W-1:0] mixed_b;
  } den_part_t;

  typedef struct packed {
    power_t  power;
    denom_t  den;
    denom3_t den3;
  } operand_t;

  function automatic den_part_t den_parts(input energy_t ex, input energy_t er);
    logic      [HALF_W-1:0] ex_high;
    logic      [HALF_W-1:0] ex_low;
    logic      [HALF_W-1:0] er_high;
    logic      [HALF_W-1:0] er_low;
    den_part_t              part;
    ex_high      = HALF_W'(ex >> HALF_W);
    ex_low       = ex[HALF_W-1:0];
    er_high      = HALF_W'(er >> HALF_W);
    er_low       = er[HALF_W-1:0];
    part.high    = (2 * HALF_W)'(ex_high) * (2 * HALF_W)'(er_high);
    part.low     = (2 * HALF_W)'(ex_low) * (2 * HALF_W)'(er_low);
    part.mixed_a = (2 * HALF_W)'(ex_high) * (2 * HALF_W)'(er_low);
    part.mixed_b = (2 * HALF_W)'(ex_low) * (2 * HALF_W)'(er_high);
    return part;
  endfunction

  function automatic void csa(input denom3_t a, input denom3_t b, input denom3_t c,
                              output denom3_t sum, output denom3_t carry);
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // Denominator and its triple from the same partial products, three
  // carry-save levels ahead of one 64-bit carry chain each.
  function automatic operand_t operand(input power_t power, input den_part_t part);
    denom3_t  whole;
    denom3_t  mixed_a;
    denom3_t  mixed_b;
    denom3_t  sum_a;
    denom3_t  carry_a;
    denom3_t  sum_b;
    denom3_t  carry_b;
    denom3_t  sum_c;
    denom3_t  carry_c;
    denom3_t  sum_d;
    denom3_t  carry_d;
    denom3_t  sum_e;
    denom3_t  carry_e;
    operand_t result;
    whole   = {part.high, part.low};
    mixed_a = REM_W'(part.mixed_a) << HALF_W;
    mixed_b = REM_W'(part.mixed_b) << HALF_W;
    csa(whole, mixed_a, mixed_b, sum_a, carry_a);
    result.power = power;
    result.den   = DENOM_W'(sum_a + carry_a);
    csa(whole, whole << 1, mixed_a, sum_b, carry_b);
    csa(mixed_a << 1, mixed_b, mixed_b << 1, sum_c, carry_c);
    csa(sum_b, carry_b, sum_c, sum_d, carry_d);
    csa(sum_d, carry_d, carry_c, sum_e, carry_e);
    result.den3 = sum_e + carry_e;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage M1: partial products, header parked
  // ---------------------------------------------------------------------------
  meta_t                                meta_in;
  meta_t                                meta_out;
  logic                                 meta_full;
  logic                                 meta_empty;
  logic                                 meta_pop;
  logic      [$clog2(META_DEPTH+1)-1:0] meta_count;
  logic                                 m1_valid_r;
  logic                                 m1_ok_r;
  power_t                               m1_power_r;
  power_t                               m1_side_power_r;
  den_part_t                            m1_part_r;
  den_part_t                            m1_side_part_r;

  always_comb begin
    meta_in.header = i_meta;
    meta_in.lag    = i_final.lag;
    meta_in.phase  = i_final.phase;
    meta_in.ok     = i_final.ok && (i_ex != '0);
  end

  saw_fifo #(
      .WIDTH($bits(meta_t)),
      .DEPTH(META_DEPTH)
  ) u_meta (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (i_valid),
      .i_data (meta_in),
      .o_full (meta_full),
      .i_pop  (meta_pop),
      .o_data (meta_out),
      .o_empty(meta_empty),
      .o_count(meta_count)
  );

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      m1_ok_r         <= meta_in.ok;
      m1_power_r      <= i_final.power;
      m1_side_power_r <= i_final.side_power;
      m1_part_r       <= den_parts(i_ex, i_final.energy);
      m1_side_part_r  <= den_parts(i_ex, i_final.side_energy);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage M2: denominators
  // ---------------------------------------------------------------------------
  logic     m2_valid_r;
  logic     m2_ok_r;
  operand_t m2_peak_r;
  operand_t m2_side_r;

  always_ff @(posedge i_clk) begin
    if (m1_valid_r) begin
      m2_ok_r   <= m1_ok_r;
      m2_peak_r <= operand(m1_power_r, m1_part_r);
      m2_side_r <= operand(m1_side_power_r, m1_side_part_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Divider issue, peak then side lobe
  // ---------------------------------------------------------------------------
  logic     side_wait_r;
  logic     side_ok_r;
  operand_t side_hold_r;
  logic     div_valid;
  logic     div_tag;
  logic     div_en;
  operand_t div_operand;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m1_valid_r  <= 1'b0;
      m2_valid_r  <= 1'b0;
      side_wait_r <= 1'b0;
    end else begin
      m1_valid_r  <= i_valid;
      m2_valid_r  <= m1_valid_r;
      side_wait_r <= m2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (m2_valid_r) begin
      side_ok_r   <= m2_ok_r;
      side_hold_r <= m2_side_r;
    end
  end

  always_comb begin
    div_valid   = m2_valid_r || side_wait_r;
    div_tag     = side_wait_r;
    div_en      = side_wait_r ? side_ok_r : m2_ok_r;
    div_operand = side_wait_r ? side_hold_r : m2_peak_r;
  end

  logic              out_valid;
  logic              out_tag;
  logic              out_en;
  logic [QUOT_W-1:0] out_quot;
  rho_t              out_root;

  saw_norm_div u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(div_valid),
      .i_tag  (div_tag),
      .i_en   (div_en),
      .i_num  (div_operand.power),
      .i_den  (div_operand.den),
      .i_den3 (div_operand.den3),
      .o_valid(out_valid),
      .o_tag  (out_tag),
      .o_en   (out_en),
      .o_quot (out_quot),
      .o_root (out_root)
  );

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------
  rho2_t   peak_quot_r;
  rho_t    peak_root_r;
  logic    res_valid_r;
  result_t res_r;
  result_t res_nxt;
  lag_t    res_lag;
  logic    res_edge;

  always_ff @(posedge i_clk) begin
    if (out_valid && !out_tag) begin
      peak_quot_r <= RHO2_W'(out_quot);
      peak_root_r <= out_root;
    end
  end

  assign meta_pop = out_valid && out_tag;

  always_comb begin
    res_lag           = lag_of(meta_out.lag);
    res_edge          = (meta_out.lag == '0) || (meta_out.lag == LAG_IDX_W'(NUM_LAGS - 1));
    res_nxt           = '0;
    res_nxt.ticket    = meta_out.header.ticket;
    res_nxt.ctx       = meta_out.header.ctx;
    res_nxt.seg       = meta_out.header.seg;
    res_nxt.timestamp = meta_out.header.timestamp;
    res_nxt.seq       = meta_out.header.seq;
    res_nxt.gen       = meta_out.header.gen;
    res_nxt.mode      = meta_out.header.mode;
    if (meta_out.ok) begin
      res_nxt.valid = 1'b1;
      res_nxt.lag = res_lag;
      res_nxt.phase = meta_out.phase;
      res_nxt.rho = peak_root_r;
      res_nxt.rho2 = peak_quot_r;
      res_nxt.rho_side = out_root;
      res_nxt.edge_hit = res_edge;
      res_nxt.pass     = !res_edge && (peak_root_r >= meta_out.header.main_min)
          && (out_root <= meta_out.header.side_max);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
    end else begin
      res_valid_r <= meta_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (meta_pop) begin
      res_r <= res_nxt;
    end
  end

  assign o_res_valid = res_valid_r;
  assign o_res       = res_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Results are at least four cycles apart and spend DIV_LAT + 3 cycles here
  a_meta_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !meta_full);

  a_meta_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(meta_count) <= (DIV_LAT + 3 + 3) / 4 + 1);

  a_meta_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_pop |-> !meta_empty);

  a_issue_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m2_valid_r |-> !side_wait_r);

  a_divider_matches_meta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_pop |-> out_en == meta_out.ok);

  a_peak_before_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_pop |-> $past(
      out_valid && !out_tag
  ));

  a_rho2_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid && out_en |-> out_quot <= RHO2_ONE);
`endif

endmodule
