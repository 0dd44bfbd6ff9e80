// =============================================================================
// saw_tb_axis_if.sv : capture stream port of the testbench
// =============================================================================

interface saw_tb_axis_if
  import saw_pkg::*;
(
    input logic clk
);

  logic               tvalid;
  logic               tready;
  logic [TDATA_W-1:0] tdata;

endinterface
