// =============================================================================
// saw_norm_div.sv : radix-4 divider with chained square root
// =============================================================================

module saw_norm_div
  import saw_pkg::*;
  import saw_norm_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic                 i_tag,
    input  logic                 i_en,
    input  power_t               i_num,
    input  denom_t               i_den,
    input  denom3_t              i_den3,
    output logic                 o_valid,
    output logic                 o_tag,
    output logic                 o_en,
    output logic    [QUOT_W-1:0] o_quot,
    output rho_t                 o_root
);

  // The quotient is floor(num * 2^30 / den). Restoring division retires two
  // quotient bits per stage against den, 2 den and 3 den, and the remainder
  // stays below den, so each stage needs 64-bit subtractors only. Quotient
  // digits leave the divider most significant first, which is the order a
  // digit-by-digit square root consumes them, so root step k runs in the
  // stage after division step k and the root costs one extra stage.
  localparam int unsigned STAGES = DIV_STEPS + 1;
  localparam int unsigned SREM_W = RHO_W + 2;
  localparam int unsigned TRIAL_W = SREM_W + 2;

  typedef logic [1:0] digit_t;

  typedef struct packed {
    denom_t            rem;
    denom_t            den;
    denom3_t           den3;
    logic [QUOT_W-1:0] quot;
    logic [SREM_W-1:0] root_rem;
    rho_t              root;
  } stage_t;

  // Packed, so synthesis keeps the stages as registers and infers no memory
  stage_t [STAGES-1:0] stage_r;
  stage_t [STAGES-1:0] stage_nxt;
  logic   [STAGES-1:0] valid_r;
  logic   [STAGES-1:0] tag_r;
  logic   [STAGES-1:0] en_r;

  // ---------------------------------------------------------------------------
  // Step functions
  // ---------------------------------------------------------------------------
  function automatic void divide_step(input logic [REM_W-1:0] partial, input denom_t den,
                                      input denom3_t den3, output digit_t digit,
                                      output denom_t rem);
    logic [REM_W:0] minus1;
    logic [REM_W:0] minus2;
    logic [REM_W:0] minus3;
    minus1 = {1'b0, partial} - (REM_W + 1)'(den);
    minus2 = {1'b0, partial} - ((REM_W + 1)'(den) << 1);
    minus3 = {1'b0, partial} - (REM_W + 1)'(den3);
    if (!minus3[REM_W]) begin
      digit = 2'd3;
      rem   = minus3[DENOM_W-1:0];
    end else if (!minus2[REM_W]) begin
      digit = 2'd2;
      rem   = minus2[DENOM_W-1:0];
    end else if (!minus1[REM_W]) begin
      digit = 2'd1;
      rem   = minus1[DENOM_W-1:0];
    end else begin
      digit = 2'd0;
      rem   = partial[DENOM_W-1:0];
    end
  endfunction

  function automatic void root_step(input logic [SREM_W-1:0] root_rem, input rho_t root,
                                    input digit_t digit, output logic [SREM_W-1:0] rem_out,
                                    output rho_t root_out);
    logic [TRIAL_W-1:0] partial;
    logic [TRIAL_W-1:0] trial;
    partial = {root_rem, digit};
    trial   = {(TRIAL_W - 2)'(root), 2'b01};
    if (partial >= trial) begin
      rem_out  = SREM_W'(partial - trial);
      root_out = {root[RHO_W-2:0], 1'b1};
    end else begin
      rem_out  = SREM_W'(partial);
      root_out = {root[RHO_W-2:0], 1'b0};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  // Stage 0 takes the numerator whole: its top 61 bits are the starting
  // remainder and its low two bits the first digit pair. Later digit pairs
  // are zero, which is the 2^30 scaling.
  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      stage_t              prev;
      logic   [ REM_W-1:0] partial;
      digit_t              digit;
      denom_t              rem;
      logic   [SREM_W-1:0] root_rem;
      rho_t                root;

      if (stage == 0) begin
        prev      = '0;
        prev.den  = i_den;
        prev.den3 = i_den3;
        partial   = REM_W'(i_num);
      end else begin
        prev    = stage_r[stage-1];
        partial = {prev.rem, 2'b00};
      end

      stage_nxt[stage] = prev;
      if (stage < DIV_STEPS) begin
        divide_step(partial, prev.den, prev.den3, digit, rem);
        stage_nxt[stage].rem  = rem;
        stage_nxt[stage].quot = {prev.quot[QUOT_W-3:0], digit};
      end
      if (stage > 0) begin
        root_step(prev.root_rem, prev.root, prev.quot[1:0], root_rem, root);
        stage_nxt[stage].root_rem = root_rem;
        stage_nxt[stage].root     = root;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_en) begin
      stage_r[0] <= stage_nxt[0];
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_r[stage-1] && en_r[stage-1]) begin
        stage_r[stage] <= stage_nxt[stage];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      tag_r   <= '0;
      en_r    <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
      tag_r   <= {tag_r[STAGES-2:0], i_tag};
      en_r    <= {en_r[STAGES-2:0], i_en};
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_tag   = tag_r[STAGES-1];
  assign o_en    = en_r[STAGES-1];
  assign o_quot  = stage_r[STAGES-1].quot;
  assign o_root  = stage_r[STAGES-1].root;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (STAGES == DIV_LAT && 2 * RHO_W == QUOT_W)
    else $fatal(1, "saw_norm_div: stage count");
  end

  a_no_zero_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_en |-> i_den != '0);

  a_triple :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_en |-> i_den3 == REM_W'(i_den) + (REM_W'(i_den) << 1));

  a_quotient_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_en |-> (i_num >> 2) < POWER_W'(i_den));
`endif

endmodule
