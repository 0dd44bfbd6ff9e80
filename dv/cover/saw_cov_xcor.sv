// =============================================================================
// saw_cov_xcor.sv : correlator mode cover items
// =============================================================================

module saw_cov_xcor
  import saw_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_disp_valid,
    input logic   o_disp_ready,
    input pulse_t i_disp
);

  // Builds are told apart by their port count, and each bin is coded as
  // twice the build index plus the mode
  localparam int BUILD_INDEX = (NUM_PORTS == 1) ? 0 : (NUM_PORTS == 2) ? 1 :
      (NUM_PORTS == 4) ? 2 : (NUM_PORTS == 8) ? 3 : -4;

  covergroup xcor_mode with function sample (int mode_code);
    build_mode: coverpoint mode_code {
      bins small_exhaustive = {0};
      bins small_coarse_fine = {1};
      bins mid_exhaustive = {2};
      bins mid_coarse_fine = {3};
      bins default_exhaustive = {4};
      bins default_coarse_fine = {5};
      bins large_exhaustive = {6};
      bins large_coarse_fine = {7};
    }
  endgroup

  xcor_mode mode_cover = new;

  always @(posedge i_clk) begin
    if (i_rst_n && i_disp_valid && o_disp_ready) begin
      mode_cover.sample(2 * BUILD_INDEX + int'(i_disp.mode == MODE_COARSE_FINE));
    end
  end

endmodule

bind saw_xcor saw_cov_xcor u_cov_xcor (.*);
