// =============================================================================
// tb_xcor.sv : correlator unit test, default build
// =============================================================================

module tb_xcor;

  xcor_bench #(.NAME("tb_xcor")) u_bench ();

endmodule
