// =============================================================================
// tb_xnorm_large.sv : correlator and normalizer test in the large build
// =============================================================================

module tb_xnorm_large;

  tb_xnorm #(.NAME("tb_xnorm_large")) u_tb ();

endmodule
