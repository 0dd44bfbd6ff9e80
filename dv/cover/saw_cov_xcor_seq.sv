// =============================================================================
// saw_cov_xcor_seq.sv : preemption and abandon cover items
// =============================================================================

module saw_cov_xcor_seq
  import saw_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          preempt,
    input pass_e                         pass_r,
    input logic [$clog2(LAG_GROUPS)-1:0] group_r,
    input logic                          o_abandoned_valid
);

  // The group is the one the pulse was in, or about to start, at the boundary
  covergroup rt_preempt @(posedge i_clk iff (i_rst_n && preempt));
    group: coverpoint group_r iff (pass_r == PASS_MAIN) {
      bins group0 = {0};
      bins group1 = {1};
      bins group2 = {2};
      bins group3 = {3};
    }
    fine: coverpoint pass_r {bins fine_pass = {PASS_FINE};}
  endgroup

  rt_preempt preempt_cover = new;

  rt_abandon :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_abandoned_valid);

endmodule

bind saw_xcor_seq saw_cov_xcor_seq u_cov_xcor_seq (.*);
