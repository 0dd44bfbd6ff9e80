// =============================================================================
// saw_cov_ctx.sv : site reset and claim cover items
// =============================================================================

module saw_cov_ctx
  import saw_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [NUM_SITES-1:0] i_site_rst,
    input logic [NUM_SITES-1:0] i_site_keep,
    input logic [  NUM_CTX-1:0] o_job_active,
    input logic [NUM_SITES-1:0] o_claim_overrun
);

  // ---------------------------------------------------------------------------
  // Site reset while another site runs a job
  // ---------------------------------------------------------------------------
  // Bit 4a + b of pair_hit is set in the first cycle of a site reset of site
  // a while site b runs a job, for the first four sites
  logic [NUM_SITES-1:0] site_rst_r;
  logic [NUM_SITES-1:0] site_busy;
  logic [         15:0] pair_hit;

  always_ff @(posedge i_clk) begin
    site_rst_r <= i_rst_n ? i_site_rst : '0;
  end

  always_comb begin
    pair_hit = '0;
    for (int s = 0; s < NUM_SITES; s++) begin
      site_busy[s] = |o_job_active[s*CTX_PER_SITE+:CTX_PER_SITE] && !i_site_rst[s];
    end
    for (int a = 0; a < NUM_SITES && a < 4; a++) begin
      for (int b = 0; b < NUM_SITES && b < 4; b++) begin
        if (a != b && i_site_rst[a] && !site_rst_r[a] && !i_site_keep[a] && site_busy[b]) begin
          pair_hit[4*a+b] = 1'b1;
        end
      end
    end
  end

  // Sampled from an always block, so that each bin sees the values before
  // the clock edge
  covergroup site_reset with function sample (int pair_code);
    pair: coverpoint pair_code {
      bins reset0_run1 = {1};
      bins reset0_run2 = {2};
      bins reset0_run3 = {3};
      bins reset1_run0 = {4};
      bins reset1_run2 = {6};
      bins reset1_run3 = {7};
      bins reset2_run0 = {8};
      bins reset2_run1 = {9};
      bins reset2_run3 = {11};
      bins reset3_run0 = {12};
      bins reset3_run1 = {13};
      bins reset3_run2 = {14};
    }
  endgroup

  site_reset reset_cover = new;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int p = 0; p < 16; p++) begin
        if (pair_hit[p]) begin
          reset_cover.sample(p);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Claim FIFO full
  // ---------------------------------------------------------------------------
  claim_fifo_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |o_claim_overrun);

endmodule

bind saw_ctx saw_cov_ctx u_cov_ctx (.*);
