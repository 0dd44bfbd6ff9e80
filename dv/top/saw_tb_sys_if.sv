// =============================================================================
// saw_tb_sys_if.sv : clock, reset, interrupts and cycle count
// =============================================================================

interface saw_tb_sys_if
  import saw_pkg::*;
(
    input logic clk
);

  logic                            rst_n;
  logic            [NUM_SITES-1:0] irq;
  longint unsigned                 cycle;

  // Cycles since the end of the global reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

endinterface
