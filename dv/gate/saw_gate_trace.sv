// =============================================================================
// saw_gate_trace.sv : port trace of a unit for the gate-level replay
// =============================================================================

module saw_gate_trace #(
    parameter int unsigned IN_W  = 1,
    parameter int unsigned OUT_W = 1
) (
    input logic             i_clk,
    input logic [ IN_W-1:0] i_inputs,
    input logic [OUT_W-1:0] i_outputs
);

  // One line per rising edge with the values that the edge samples
  int    fd;
  string name;

  initial begin
    if (!$value$plusargs("gate_trace=%s", name)) name = "gate_trace.txt";
    fd = $fopen(name, "w");
    if (fd == 0) $fatal(1, "gate: cannot open %s", name);
    $fwrite(fd, "%0d %0d\n", IN_W, OUT_W);
  end

  always @(posedge i_clk) begin
    $fwrite(fd, "%h %h\n", i_inputs, i_outputs);
  end

  final $fclose(fd);

endmodule
