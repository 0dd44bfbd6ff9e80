// =============================================================================
// saw_cov_seg.sv : segment quota and reserve cover items
// =============================================================================

module saw_cov_seg
  import saw_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 alloc_answer,
    input logic [NUM_PORTS-1:0] alloc_grant,
    input logic [NUM_SITES-1:0] site_ok,
    input logic [SEG_CNT_W-1:0] i_quota     [NUM_SITES],
    input logic [SEG_CNT_W-1:0] used_r      [NUM_SITES],
    input logic [SEG_CNT_W-1:0] reserve_r   [NUM_SITES],
    input logic [SEG_CNT_W-1:0] list_count_r,
    input logic [SEG_CNT_W+2:0] others_r    [NUM_SITES]
);

  // The free count never falls below the sum of the unused reserves, so a
  // reserve grant is one made while every free segment is held for a
  // reserve, when a site with no reserve left would be refused
  logic [NUM_SITES-1:0] quota_refused;
  logic [NUM_SITES-1:0] reserve_granted;

  always_comb begin
    for (int s = 0; s < NUM_SITES; s++) begin
      quota_refused[s] = alloc_answer && alloc_grant[s] && (used_r[s] >= i_quota[s]);
      reserve_granted[s] = alloc_answer && alloc_grant[s] && site_ok[s]
          && (used_r[s] < reserve_r[s])
          && ((SEG_CNT_W + 3)'(list_count_r) <= others_r[s] + (SEG_CNT_W + 3)'(reserve_r[s] - used_r[s]));
    end
  end

  seg_quota_refusal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |quota_refused);

  seg_reserve_use :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |reserve_granted);

endmodule

bind saw_seg saw_cov_seg u_cov_seg (.*);
