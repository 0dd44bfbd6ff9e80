// =============================================================================
// tb_xcor_small.sv : correlator unit test, smallest build
// =============================================================================

module tb_xcor_small;

  xcor_bench #(.NAME("tb_xcor_small")) u_bench ();

endmodule
