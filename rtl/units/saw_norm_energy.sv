// =============================================================================
// saw_norm_energy.sv : beat energy tree and accumulator
// =============================================================================

module saw_norm_energy
  import saw_pkg::*;
#(
    parameter int unsigned TAG_W = 4
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  beat_t               i_beat,
    input  logic                i_first,
    input  logic                i_last,
    input  logic    [TAG_W-1:0] i_tag,
    output logic                o_valid,
    output logic    [TAG_W-1:0] o_tag,
    output energy_t             o_energy
);

  localparam int unsigned TERMS = 2 * LANES;
  localparam int unsigned SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int unsigned QUAD_W = SQUARE_W + 2;
  localparam int unsigned BEAT_W = QUAD_W + 2;
  localparam int unsigned QUADS = TERMS / 4;

  typedef struct packed {
    logic             first;
    logic             last;
    logic [TAG_W-1:0] tag;
  } ctrl_t;

  logic    [SQUARE_W-1:0] square_r    [TERMS];
  logic    [  QUAD_W-1:0] quad_r      [QUADS];
  logic    [  BEAT_W-1:0] beat_sum_r;
  energy_t                acc_r;
  energy_t                acc_nxt;
  logic    [         2:0] valid_r;
  ctrl_t                  ctrl_r      [    3];
  logic                   out_valid_r;
  logic    [   TAG_W-1:0] out_tag_r;

  // ---------------------------------------------------------------------------
  // Control pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      out_valid_r <= 1'b0;
    end else begin
      valid_r     <= {valid_r[1:0], i_valid};
      out_valid_r <= valid_r[2] && ctrl_r[2].last;
    end
  end

  always_ff @(posedge i_clk) begin
    ctrl_r[0] <= '{first: i_first, last: i_last, tag: i_tag};
    ctrl_r[1] <= ctrl_r[0];
    ctrl_r[2] <= ctrl_r[1];
  end

  // ---------------------------------------------------------------------------
  // Squares
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [2*SAMPLE_W-1:0] re_ext;
      logic signed [2*SAMPLE_W-1:0] im_ext;
      re_ext = (2 * SAMPLE_W)'(i_beat[lane].i);
      im_ext = (2 * SAMPLE_W)'(i_beat[lane].q);
      square_r[2*lane]   <= SQUARE_W'(re_ext * re_ext);
      square_r[2*lane+1] <= SQUARE_W'(im_ext * im_ext);
    end
  end

  // ---------------------------------------------------------------------------
  // Adder tree, two levels per stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    for (int quad = 0; quad < QUADS; quad++) begin
      quad_r[quad] <= QUAD_W'(square_r[4*quad]) + QUAD_W'(square_r[4*quad+1])
          + QUAD_W'(square_r[4*quad+2]) + QUAD_W'(square_r[4*quad+3]);
    end
  end

  always_ff @(posedge i_clk) begin
    beat_sum_r <= BEAT_W'(quad_r[0]) + BEAT_W'(quad_r[1]) + BEAT_W'(quad_r[2]) + BEAT_W'(quad_r[3]);
  end

  // ---------------------------------------------------------------------------
  // Accumulator
  // ---------------------------------------------------------------------------
  assign acc_nxt = ctrl_r[2].first ? ENERGY_W'(beat_sum_r) : acc_r + ENERGY_W'(beat_sum_r);

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      acc_r     <= acc_nxt;
      out_tag_r <= ctrl_r[2].tag;
    end
  end

  assign o_valid  = out_valid_r;
  assign o_tag    = out_tag_r;
  assign o_energy = acc_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (QUADS == 4)
    else $fatal(1, "saw_norm_energy: tree sized for eight lanes");
  end

  logic [ENERGY_W:0] acc_wide;
  assign acc_wide = {1'b0, acc_r} + (ENERGY_W + 1)'(beat_sum_r);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[2] && !ctrl_r[2].first |-> !acc_wide[ENERGY_W]);
`endif

endmodule
