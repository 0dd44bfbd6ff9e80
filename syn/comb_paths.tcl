# =============================================================================
# comb_paths.tcl : list the combinational input-to-output paths of a unit
# =============================================================================
# Environment: SAW_UNIT (module name), SAW_FLIST (file list), SAW_OUT (result)
set unit  $::env(SAW_UNIT)
set out   $::env(SAW_OUT)
set ports "$out.ports"

yosys read_slang -D SYNTHESIS -f $::env(SAW_FLIST) --top $unit
yosys hierarchy -check -top $unit
yosys proc
yosys flatten
yosys opt_clean
yosys splitnets

# The cone stops only at state. An array read with a signal index is an
# asynchronous read port, and the cone must pass through it from the index,
# so read ports are not stopped and a clocked one, which the front end does
# not emit, stops the run.
yosys select -assert-none t:\$memrd_v2 r:CLK_ENABLE!=0 %i
set state {$ff,$dff,$dffe,$dffsr,$dffsre,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$sr,$memwr,$memwr_v2,$meminit,$meminit_v2,$mem,$mem_v2}

# Output ports
yosys tee -q -o $ports select -list o:*
set fh [open $ports r]
set outputs [split [string trim [read $fh]] "\n"]
close $fh

# Input ports in the combinational fan-in of each output
set result [open $out w]
puts $result "unit $unit"
foreach port $outputs {
  set name [lindex [split $port /] end]
  yosys tee -q -o $ports select -list o:$name "%ci*:-$state" i:* %i
  set fh [open $ports r]
  foreach line [split [string trim [read $fh]] "\n"] {
    if {$line ne ""} {
      puts $result "path [lindex [split $line /] end] $name"
    }
  }
  close $fh
}
puts $result "done $unit"
close $result
file delete $ports
