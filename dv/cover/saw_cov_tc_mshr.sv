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

  covergroup tc_mshr with function sample (
      int busy_count, int merge_seen, int poisoned_seen, int dropped_seen
  );
    busy: coverpoint busy_count {
      bins none = {0}; bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};
    }
    merge: coverpoint merge_seen {bins merged = {1};}
    poisoned_fill: coverpoint poisoned_seen {bins retired = {1};}
    dropped_fill: coverpoint dropped_seen {bins retired = {1};}
  endgroup

  tc_mshr mshr_cover = new;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      mshr_cover.sample(TC_MSHRS - int'(o_free_count), int'(i_merge),
                        int'(i_retire && o_retire_err), int'(i_retire && o_retire_drop));
    end
  end

endmodule

bind saw_tc_mshr saw_cov_tc_mshr u_cov_tc_mshr (.*);
