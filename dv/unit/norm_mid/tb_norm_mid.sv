// =============================================================================
// tb_norm_mid.sv : saw_norm testbench on the middle build
// =============================================================================

module tb_norm_mid;

  tb_norm #(.NAME("tb_norm_mid")) u_tb ();

endmodule
