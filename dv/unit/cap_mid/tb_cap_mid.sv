// =============================================================================
// tb_cap_mid.sv : capture port testbench in the middle build
// =============================================================================

module tb_cap_mid;

  tb_cap #(.NAME("tb_cap_mid")) u_tb ();

endmodule
