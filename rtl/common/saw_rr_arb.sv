// =============================================================================
// saw_rr_arb.sv : round-robin arbiter with registered priority
// =============================================================================

module saw_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx,
    output logic             o_valid
);

  logic [IDX_W-1:0] last_r;
  logic [IDX_W:0]   cand;

  // ---------------------------------------------------------------------------
  // Grant search starting after the last winner
  // ---------------------------------------------------------------------------
  always_comb begin
    o_grant     = '0;
    o_grant_idx = '0;
    o_valid     = 1'b0;
    for (int unsigned step = 1; step <= N; step++) begin
      cand = {1'b0, last_r} + (IDX_W + 1)'(step);
      if (cand >= (IDX_W + 1)'(N)) begin
        cand = cand - (IDX_W + 1)'(N);
      end
      if (!o_valid && i_req[cand[IDX_W-1:0]]) begin
        o_valid                    = 1'b1;
        o_grant_idx                = cand[IDX_W-1:0];
        o_grant[cand[IDX_W-1:0]]   = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= IDX_W'(N - 1);
    end else if (i_advance && o_valid) begin
      last_r <= o_grant_idx;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
`endif

endmodule
