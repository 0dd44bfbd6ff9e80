// =============================================================================
// tb_norm_large.sv : saw_norm testbench on the large build
// =============================================================================

module tb_norm_large;

  tb_norm #(.NAME("tb_norm_large")) u_tb ();

endmodule
