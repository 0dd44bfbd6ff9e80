# =============================================================================
# ports.awk : netlist port declarations for the replay testbench
# =============================================================================

/^module / { name = $2; sub(/\(.*/, "", name) }
/^  (input|output) / {
  range = ($2 ~ /^\[/) ? $2 : ""
  port = ($2 ~ /^\[/) ? $3 : $2
  sub(/;$/, "", port)
  print "wire " range " " port ";"
  bits = 1
  if (split(range, part, /[^0-9]+/) == 4) bits = part[2] - part[3] + 1
  if ($1 == "input" && port != "i_clk") { ins = ins (ins == "" ? "" : ", ") port; in_w += bits }
  if ($1 == "output") {
    outs = outs (outs == "" ? "" : ", ") port; out_w += bits
    out_count++; out_name[out_count] = port; out_bits[out_count] = bits
  }
}
END {
  print "localparam int unsigned IN_W = " in_w ";"
  print "localparam int unsigned OUT_W = " out_w ";"
  print "logic [IN_W-1:0] in_vec;"
  print "wire [OUT_W-1:0] out_vec;"
  print "assign {" ins "} = in_vec;"
  print "assign out_vec = {" outs "};"
  print name " netlist (.*);"

  # Per-port check against the expected vector, with counts for the summary
  print "localparam int unsigned OUT_PORTS = " out_count ";"
  print "int unsigned unknown_cycles[OUT_PORTS];"
  print "int unsigned differ_cycles[OUT_PORTS];"
  print "int unsigned last_unknown[OUT_PORTS];"
  print "string unknown_now;"
  print "string differ_now;"
  print "task automatic check_ports(input logic [OUT_W-1:0] expected, input int unsigned cycle);"
  print "  unknown_now = \"\";"
  print "  differ_now = \"\";"
  low = out_w
  for (k = 1; k <= out_count; k++) {
    low -= out_bits[k]
    slice = "[" (low + out_bits[k] - 1) ":" low "]"
    print "  if ($isunknown(out_vec" slice ")) begin"
    print "    unknown_cycles[" (k - 1) "]++;"
    print "    last_unknown[" (k - 1) "] = cycle;"
    print "    unknown_now = {unknown_now, \" " out_name[k] "\"};"
    print "  end else if (out_vec" slice " !== expected" slice ") begin"
    print "    differ_cycles[" (k - 1) "]++;"
    print "    differ_now = {differ_now, \" " out_name[k] "\"};"
    print "  end"
  }
  print "endtask"
  print "task automatic report_ports();"
  for (k = 1; k <= out_count; k++) {
    print "  if (unknown_cycles[" (k - 1) "] != 0)"
    print "    $display(\"gate: " out_name[k] " unknown in %0d cycles, the last at cycle %0d\","
    print "             unknown_cycles[" (k - 1) "], last_unknown[" (k - 1) "]);"
    print "  if (differ_cycles[" (k - 1) "] != 0)"
    print "    $display(\"gate: " out_name[k] " known and different in %0d cycles\", differ_cycles[" (k - 1) "]);"
  }
  print "endtask"
}
