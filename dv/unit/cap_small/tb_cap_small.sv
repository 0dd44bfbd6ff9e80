// =============================================================================
// tb_cap_small.sv : capture port testbench in the smallest build
// =============================================================================

module tb_cap_small;

  tb_cap #(.NAME("tb_cap_small")) u_tb ();

endmodule
