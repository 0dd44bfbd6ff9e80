# =============================================================================
# report_timing.tcl : unit timing after synthesis or layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

set out_dir    $::env(REPORTS_DIR)
set path_limit 5000
set signoff    [expr { [info exists ::env(SAW_SIGNOFF)] && $::env(SAW_SIGNOFF) }]

# -----------------------------------------------------------------------------
# Design view
# -----------------------------------------------------------------------------
if { $signoff } {
  load_design 6_final.odb 6_final.sdc
  read_sdc $::env(SDC_FILE)
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set tag final
} else {
  load_design 1_synth.odb 1_synth.sdc
  set tag synth

  # The reset net is unbuffered until placement builds its tree, so only data
  # pins are timed here. The sign-off SDC times reset like any other input.
  set_false_path -from [get_ports i_rst_n]

  # Drivers over the library slew and capacitance limits are resized. Buffers
  # wait for placement, so the violators are listed first.
  report_check_types -max_slew -max_capacitance -max_fanout -violators \
    > $out_dir/timing_drv.txt
  repair_design
}

# -----------------------------------------------------------------------------
# Path helpers
# -----------------------------------------------------------------------------
# Cells between the launching and capturing points, buffers included
proc path_depth { path_end } {
  set points [get_property $path_end points]
  set first [get_property [lindex $points 0] pin]
  set start_inst ""
  if { ![get_property $first is_port] } {
    set start_inst [get_full_name [get_property $first instance]]
  }
  set depth 0
  foreach point $points {
    set pin [get_property $point pin]
    if { [get_property $pin is_port] || [get_property $pin direction] != "output" } {
      continue
    }
    if { [get_full_name [get_property $pin instance]] != $start_inst } {
      incr depth
    }
  }
  return $depth
}

# Register name without bit index and Yosys cell suffix
proc bus_name { pin } {
  set name [get_full_name $pin]
  if { ![get_property $pin is_port] } {
    set name [get_full_name [get_property $pin instance]]
  }
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[]} name
  return $name
}

# Worst slack of a search, or none when no path exists. Path ends are only
# valid until the next search, so the slack is read at once.
proc worst_slack { args } {
  set paths [find_timing_paths {*}$args -group_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } {
    return none
  }
  return [format %.0f [get_property [lindex $paths 0] slack]]
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
set summary [open $out_dir/timing_${tag}.txt w]
puts $summary [format "%-20s %s" design $::env(DESIGN_NAME)]
puts $summary [format "%-20s %s" build $::env(FLOW_VARIANT)]
puts $summary [format "%-20s %s" cells [llength [get_cells *]]]

# Signal nets with two or more pins and no wire after routing
if { $signoff } {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net getSigType] in {POWER GROUND} } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    if { [$net getWire] eq "NULL" } {
      incr unrouted
    }
  }
  puts $summary [format "%-20s %s" unrouted_nets $unrouted]
}

foreach corner $::env(CORNERS) {
  puts $summary [format "%-20s %s" setup_${corner}_ps [worst_slack -path_delay max -corner $corner]]
  puts $summary [format "%-20s %s" hold_${corner}_ps [worst_slack -path_delay min -corner $corner]]
}

set classes [dict create \
  reg_to_reg [list [all_registers] [all_registers]] \
  in_to_reg  [list [all_inputs -no_clocks] [all_registers]] \
  reg_to_out [list [all_registers] [all_outputs]] \
  in_to_out  [list [all_inputs -no_clocks] [all_outputs]]]
dict for {class ends} $classes {
  set slack [worst_slack -path_delay max -from [lindex $ends 0] -to [lindex $ends 1]]
  puts $summary [format "%-20s %s" ${class}_ps $slack]
}

# Failing endpoints, grouped by register
set failing [find_timing_paths -path_delay max -group_path_count $path_limit \
  -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
set groups [dict create]
foreach path_end $failing {
  set key [list [bus_name [get_property $path_end startpoint]] \
    [bus_name [get_property $path_end endpoint]]]
  if { ![dict exists $groups $key] } {
    dict set groups $key [list [get_property $path_end slack] [path_depth $path_end] 1]
  } else {
    lassign [dict get $groups $key] slack depth count
    dict set groups $key [list $slack $depth [expr { $count + 1 }]]
  }
}
puts $summary [format "%-20s %s" failing_endpoints [llength $failing]]
puts $summary ""
puts $summary [format "%8s %6s %6s  %-56s %s" slack depth bits startpoint endpoint]
dict for {key value} $groups {
  lassign $key start end
  lassign $value slack depth count
  puts $summary [format "%8.0f %6d %6d  %-56s %s" $slack $depth $count $start $end]
}
close $summary

report_checks -path_delay max -group_path_count 30 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout cap slew} -digits 0 \
  > $out_dir/timing_${tag}_paths.txt
report_checks -path_delay max -from [all_registers] -to [all_registers] \
  -group_path_count 10 -endpoint_path_count 1 -unique_paths_to_endpoint \
  -fields {fanout cap slew} -digits 0 > $out_dir/timing_${tag}_internal.txt
report_checks -path_delay min -group_path_count 5 -digits 0 \
  > $out_dir/timing_${tag}_hold.txt
