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

  int build_ports;

  assign build_ports = NUM_PORTS;

  covergroup xcor_mode @(posedge i_clk iff (i_rst_n && i_disp_valid && o_disp_ready));
    build: coverpoint build_ports {
      bins small_build   = {1};
      bins mid_build     = {2};
      bins default_build = {4};
      bins large_build   = {8};
    }
    mode: coverpoint i_disp.mode {
      bins exhaustive  = {MODE_EXHAUSTIVE};
      bins coarse_fine = {MODE_COARSE_FINE};
    }
    build_mode: cross build, mode;
  endgroup

  xcor_mode mode_cover = new;

endmodule

bind saw_xcor saw_cov_xcor u_cov_xcor (.*);
