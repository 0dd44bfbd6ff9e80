// =============================================================================
// saw_norm_xcmp.sv : exact power-to-energy ratio compare
// =============================================================================

module saw_norm_xcmp
  import saw_pkg::*;
  import saw_norm_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_valid,
    input  power_t  i_a_power,
    input  energy_t i_a_energy,
    input  power_t  i_b_power,
    input  energy_t i_b_energy,
    output logic    o_valid,
    output logic    o_gt
);

  // A power is four 16-bit digits and an energy two, so a product is eight
  // partial products. Digits 0 and 2 (and 1 and 3) do not overlap and are
  // concatenated, which leaves one 80-bit add per energy digit and one final
  // add for the 94-bit product.
  localparam int unsigned POWER_DIGITS = 4;
  localparam int unsigned ENERGY_DIGITS = 2;
  localparam int unsigned PART_W = 2 * HALF_W;
  localparam int unsigned ROW_W = POWER_DIGITS * HALF_W + HALF_W;
  localparam int unsigned PROD_W = ROW_W + HALF_W;

  typedef logic [PART_W-1:0] part_t;
  typedef part_t [ENERGY_DIGITS-1:0][POWER_DIGITS-1:0] parts_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [PROD_W-1:0] prod_t;

  function automatic parts_t partial_products(input power_t power, input energy_t energy);
    logic [ POWER_DIGITS*HALF_W-1:0] power_ext;
    logic [ENERGY_DIGITS*HALF_W-1:0] energy_ext;
    power_ext  = {{(POWER_DIGITS * HALF_W - POWER_W) {1'b0}}, power};
    energy_ext = {{(ENERGY_DIGITS * HALF_W - ENERGY_W) {1'b0}}, energy};
    for (int e = 0; e < ENERGY_DIGITS; e++) begin
      for (int p = 0; p < POWER_DIGITS; p++) begin
        partial_products[e][p] = PART_W'(power_ext[p*HALF_W+:HALF_W])
            * PART_W'(energy_ext[e*HALF_W+:HALF_W]);
      end
    end
  endfunction

  function automatic row_t digit_row(input part_t [POWER_DIGITS-1:0] part);
    row_t even;
    row_t odd;
    even = ROW_W'({part[2], part[0]});
    odd  = ROW_W'({part[3], part[1]}) << HALF_W;
    return even + odd;
  endfunction

  parts_t                     parts_a_r;
  parts_t                     parts_b_r;
  row_t   [ENERGY_DIGITS-1:0] rows_a_r;
  row_t   [ENERGY_DIGITS-1:0] rows_b_r;
  prod_t                      prod_a_r;
  prod_t                      prod_b_r;
  logic   [     XCMP_LAT-1:0] valid_r;

  // ---------------------------------------------------------------------------
  // Partial products, rows, products
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    parts_a_r <= partial_products(i_a_power, i_b_energy);
    parts_b_r <= partial_products(i_b_power, i_a_energy);
    for (int e = 0; e < ENERGY_DIGITS; e++) begin
      rows_a_r[e] <= digit_row(parts_a_r[e]);
      rows_b_r[e] <= digit_row(parts_b_r[e]);
    end
    prod_a_r <= PROD_W'(rows_a_r[0]) + (PROD_W'(rows_a_r[1]) << HALF_W);
    prod_b_r <= PROD_W'(rows_b_r[0]) + (PROD_W'(rows_b_r[1]) << HALF_W);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[XCMP_LAT-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[XCMP_LAT-1];
  assign o_gt    = prod_a_r > prod_b_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (PROD_W >= XMUL_W && POWER_DIGITS * HALF_W >= POWER_W)
    else $fatal(1, "saw_norm_xcmp: digit split too narrow");
  end

  a_products_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> prod_a_r[PROD_W-1:XMUL_W] == '0 && prod_b_r[PROD_W-1:XMUL_W] == '0);
`endif

endmodule
