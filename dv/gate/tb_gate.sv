// =============================================================================
// tb_gate.sv : replay of a unit port trace on its netlist from X
// =============================================================================

`timescale 1ns / 1ps

module tb_gate;

  // Port declarations, in_vec, out_vec and the netlist instance
  `include "gate_ports.svh"

  localparam int unsigned SHOWN = 10;

  logic                    clk;
  logic        [ IN_W-1:0] in_trace;
  logic        [OUT_W-1:0] out_trace;
  int                      fd;
  string                   name;
  int unsigned             limit;
  int                      in_width;
  int                      out_width;
  int unsigned             cycles;
  int unsigned             checked;
  int unsigned             unknown;
  int unsigned             mismatch;
  bit                      reset_seen;
  bit                      released;

  assign i_clk = clk;

  // The netlist sees X on every input until the trace starts, and each output
  // is compared one step before the edge, where the trace sampled it, from
  // the first cycle with reset released after a reset edge. A long
  // trace is replayed up to +cycles, because Icarus runs a netlist of ten
  // thousand cells at about a thousand cycles a second.
  initial begin
    if (!$value$plusargs("cycles=%d", limit)) limit = 0;
    clk        = 1'b0;
    in_vec     = 'x;
    cycles     = 0;
    checked    = 0;
    unknown    = 0;
    mismatch   = 0;
    reset_seen = 1'b0;
    released   = 1'b0;
    if (!$value$plusargs("trace=%s", name)) name = "gate_trace.txt";
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "gate: no trace %0s", name);
    if ($fscanf(fd, "%d %d\n", in_width, out_width) != 2 || in_width != IN_W || out_width != OUT_W)
      $fatal(1, "gate: trace widths %0d %0d, netlist %0d %0d", in_width, out_width, IN_W, OUT_W);
    #1;

    while ((limit == 0 || cycles < limit) && $fscanf(
        fd, "%h %h\n", in_trace, out_trace
    ) == 2) begin
      in_vec = in_trace;
      #1;
      if (i_rst_n === 1'b1 && reset_seen) released = 1'b1;
      if (released) begin
        checked++;
        check_ports(out_trace, cycles);
        if (unknown_now != "") begin
          unknown++;
          if (unknown <= SHOWN)
            $display("gate: cycle %0d unknown outputs:%0s", cycles, unknown_now);
        end
        if (differ_now != "") begin
          mismatch++;
          if (mismatch <= SHOWN) $display("gate: cycle %0d outputs differ:%0s", cycles, differ_now);
        end
      end
      clk = 1'b1;
      #1;
      if (i_rst_n === 1'b0) reset_seen = 1'b1;
      clk = 1'b0;
      #1;
      cycles++;
    end

    report_ports();
    $display(
        "gate: %0d cycles replayed, %0d checked after reset, %0d with unknown outputs, %0d mismatched",
        cycles, checked, unknown, mismatch);
    if (checked == 0 || unknown != 0 || mismatch != 0) $fatal(1, "gate: FAIL");
    $finish;
  end

endmodule
