// =============================================================================
// tb_xnorm_mid.sv : correlator and normalizer test in the middle build
// =============================================================================

module tb_xnorm_mid;

  tb_xnorm #(.NAME("tb_xnorm_mid")) u_tb ();

endmodule
