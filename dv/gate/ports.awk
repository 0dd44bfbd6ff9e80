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

  # Names of the outputs that are unknown, or known and different
  print "function automatic string unknown_ports();"
  print "  string names = \"\";"
  low = out_w
  for (k = 1; k <= out_count; k++) {
    low -= out_bits[k]
    print "  if ($isunknown(out_vec[" (low + out_bits[k] - 1) ":" low "]))"
    print "    names = {names, \" " out_name[k] "\"};"
  }
  print "  return names;"
  print "endfunction"
  print "function automatic string differing_ports(logic [OUT_W-1:0] expected);"
  print "  string names = \"\";"
  low = out_w
  for (k = 1; k <= out_count; k++) {
    low -= out_bits[k]
    slice = "[" (low + out_bits[k] - 1) ":" low "]"
    print "  if (out_vec" slice " !== expected" slice ")"
    print "    names = {names, \" " out_name[k] "\"};"
  }
  print "  return names;"
  print "endfunction"
}
