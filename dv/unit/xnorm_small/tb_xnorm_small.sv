// =============================================================================
// tb_xnorm_small.sv : correlator and normalizer test in the small build
// =============================================================================

module tb_xnorm_small;

  tb_xnorm #(.NAME("tb_xnorm_small")) u_tb ();

endmodule
