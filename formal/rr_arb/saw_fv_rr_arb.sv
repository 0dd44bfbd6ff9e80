// =============================================================================
// saw_fv_rr_arb.sv : round-robin grant order of the shared arbiter
// =============================================================================

module saw_fv_rr_arb #(
    parameter int unsigned N = 4
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic         i_advance
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Arbiter
  // ---------------------------------------------------------------------------
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic             valid;

  saw_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_advance  (i_advance),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (valid)
  );

  // ---------------------------------------------------------------------------
  // Last winner, kept by the harness
  // ---------------------------------------------------------------------------
  logic [IDX_W-1:0] last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= IDX_W'(N - 1);
    end else if (i_advance && valid) begin
      last_r <= grant_idx;
    end
  end

  // Requests passed over between the last winner and the grant
  logic [  N-1:0] skipped;
  logic [IDX_W:0] distance;

  always_comb begin
    distance = ({1'b0, grant_idx} + (IDX_W + 1)'(N) - {1'b0, last_r}) % (IDX_W + 1)'(N);
    if (distance == '0) begin
      distance = (IDX_W + 1)'(N);
    end
    for (int unsigned k = 0; k < N; k++) begin
      skipped[k] = 1'b0;
      for (int unsigned step = 1; step < N; step++) begin
        if ((IDX_W + 1)'(step) < distance && (int'(last_r) + step) % N == k) begin
          skipped[k] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      a_valid : assert (valid == (|i_req));
      a_last_range : assert (int'(last_r) < N);
      if (valid) begin
        a_grant_index : assert (int'(grant_idx) < N && grant == (N'(1) << grant_idx));
        a_grant_request : assert (i_req[grant_idx]);
        a_cyclic_first : assert ((i_req & skipped) == '0);
      end else begin
        a_no_grant : assert (grant == '0);
      end
    end
  end

endmodule
