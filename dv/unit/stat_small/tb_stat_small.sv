// =============================================================================
// tb_stat_small.sv : statistics unit testbench in the smallest build
// =============================================================================

module tb_stat_small;

  tb_stat #(.NAME("tb_stat_small")) u_tb ();

endmodule
