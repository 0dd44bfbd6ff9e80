// =============================================================================
// saw_cov_tc_mshr.sv : miss status register cover items
// =============================================================================

module saw_cov_tc_mshr
  import saw_pkg::*;
(
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic [$clog2(TC_MSHRS + 1)-1:0] o_free_count,
    input logic                            i_merge,
    input logic                            i_retire,
    input logic                            o_retire_err,
    input logic                            o_retire_drop
);

  int busy;

  assign busy = TC_MSHRS - int'(o_free_count);

  covergroup tc_mshr @(posedge i_clk iff i_rst_n);
    busy: coverpoint busy {
      bins none  = {0};
      bins one   = {1};
      bins two   = {2};
      bins three = {3};
      bins four  = {4};
    }
    merge: coverpoint i_merge {bins merged = {1'b1};}
    poisoned_fill: coverpoint (i_retire && o_retire_err) {bins retired = {1'b1};}
    dropped_fill: coverpoint (i_retire && o_retire_drop) {bins retired = {1'b1};}
  endgroup

  tc_mshr mshr_cover = new;

endmodule

bind saw_tc_mshr saw_cov_tc_mshr u_cov_tc_mshr (.*);
