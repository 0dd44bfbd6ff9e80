// =============================================================================
// tb_norm_small.sv : saw_norm testbench on the small build
// =============================================================================

module tb_norm_small;

  tb_norm #(.NAME("tb_norm_small")) u_tb ();

endmodule
