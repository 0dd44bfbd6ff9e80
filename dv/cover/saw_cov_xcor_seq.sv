// =============================================================================
// saw_cov_xcor_seq.sv : preemption and abandon cover items
// =============================================================================

module saw_cov_xcor_seq
  import saw_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           preempt,
    input pass_e                          pass_r,
    input logic  [$clog2(LAG_GROUPS)-1:0] group_r,
    input logic                           run_drop
);

  // The covergroups are sampled from an always block, so that each bin sees
  // the values before the clock edge.

  // ---------------------------------------------------------------------------
  // Preemption by lag group
  // ---------------------------------------------------------------------------
  // The group is the one the pulse was in, or about to start, at the boundary
  covergroup rt_preempt with function sample (int group_code, int fine_code);
    group: coverpoint group_code {
      bins group0 = {0}; bins group1 = {1}; bins group2 = {2}; bins group3 = {3};
    }
    fine: coverpoint fine_code {bins fine_pass = {1};}
  endgroup

  // ---------------------------------------------------------------------------
  // Abandon
  // ---------------------------------------------------------------------------
  // A running pulse dropped by the scheduler's abandon
  covergroup rt_abandon with function sample (int cause_code);
    cause: coverpoint cause_code {bins scheduler = {1};}
  endgroup

  rt_preempt preempt_cover = new;
  rt_abandon abandon_cover = new;

  always @(posedge i_clk) begin
    if (i_rst_n && preempt) begin
      preempt_cover.sample((pass_r == PASS_MAIN) ? int'(group_r) : -1, int'(pass_r == PASS_FINE));
    end
    if (i_rst_n && run_drop) begin
      abandon_cover.sample(1);
    end
  end

endmodule

bind saw_xcor_seq saw_cov_xcor_seq u_cov_xcor_seq (.*);
