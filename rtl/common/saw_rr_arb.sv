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
  logic [    N-1:0] above_last;
  logic [    N-1:0] req_masked;
  logic [    N-1:0] seen_masked;
  logic [    N-1:0] seen_all;
  logic [    N-1:0] grant_masked;
  logic [    N-1:0] grant_all;
  logic [    N-1:0] below_masked;
  logic [    N-1:0] below_all;

  // ---------------------------------------------------------------------------
  // Requests above the last winner
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      above_last[i] = IDX_W'(i) > last_r;
    end
  end

  assign req_masked = i_req & above_last;

  // ---------------------------------------------------------------------------
  // Lowest request, masked and unmasked
  // ---------------------------------------------------------------------------
  // A prefix OR in log2(N) levels keeps the grant depth logarithmic in N.
  always_comb begin
    seen_masked = req_masked;
    seen_all    = i_req;
    for (int unsigned level = 0; (1 << level) < N; level++) begin
      seen_masked = seen_masked | (seen_masked << (1 << level));
      seen_all    = seen_all | (seen_all << (1 << level));
    end
  end

  always_comb begin
    below_masked = '0;
    below_all    = '0;
    for (int unsigned i = 1; i < N; i++) begin
      below_masked[i] = seen_masked[i-1];
      below_all[i]    = seen_all[i-1];
    end
  end

  assign grant_masked = req_masked & ~below_masked;
  assign grant_all    = i_req & ~below_all;

  // ---------------------------------------------------------------------------
  // Grant and index
  // ---------------------------------------------------------------------------
  assign o_valid = seen_all[N-1];
  assign o_grant = seen_masked[N-1] ? grant_masked : grant_all;

  always_comb begin
    for (int unsigned bit_idx = 0; bit_idx < IDX_W; bit_idx++) begin
      logic [N-1:0] has_bit;
      for (int unsigned i = 0; i < N; i++) begin
        has_bit[i] = ((i >> bit_idx) & 1) != 0;
      end
      o_grant_idx[bit_idx] = |(o_grant & has_bit);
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

  // Requesters strictly between the last winner and the grant, in cyclic order
  function automatic int unsigned cyclic_step(input int unsigned index);
    int unsigned step;
    step = index + N - 1 - int'(last_r);
    return (step >= N) ? step - N : step;
  endfunction

  logic [N-1:0] passed_over;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      passed_over[i] = cyclic_step(i) < cyclic_step(int'(o_grant_idx));
    end
  end

  a_valid_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (|i_req));

  a_grant_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_grant[o_grant_idx]);

  a_cyclic_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (i_req & passed_over) == '0);
`endif

endmodule
