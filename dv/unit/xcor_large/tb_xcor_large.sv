// =============================================================================
// tb_xcor_large.sv : correlator unit test, largest build
// =============================================================================

module tb_xcor_large;

  xcor_bench #(.NAME("tb_xcor_large")) u_bench ();

endmodule
