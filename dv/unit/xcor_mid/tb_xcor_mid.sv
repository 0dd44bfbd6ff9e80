// =============================================================================
// tb_xcor_mid.sv : correlator unit test, middle build
// =============================================================================

module tb_xcor_mid;

  xcor_bench #(.NAME("tb_xcor_mid")) u_bench ();

endmodule
