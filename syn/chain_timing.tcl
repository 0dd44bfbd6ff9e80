# =============================================================================
# chain_timing.tcl : time unit paths across joined netlists
# =============================================================================
# Environment: SAW_LIBS (Liberty files), SAW_NETLISTS (unit netlists),
# SAW_CHAIN_TOP (joining top), SAW_INSTANCES (its unit instances), SAW_SDC,
# SAW_PATHS (listed paths, one "unit input output" a line), SAW_OUT (summary)
foreach lib $::env(SAW_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SAW_NETLISTS) {
  read_verilog $netlist
}
read_verilog $::env(SAW_CHAIN_TOP)
link_design saw_chain

# The unit SDC supplies the clock and the budgets of the block ports. The
# reset has no buffer tree before placement, so its net is made ideal and a
# reset path is timed from the input budget onward.
source $::env(SAW_SDC)
set_ideal_network -no_propagation [get_ports i_rst_n]

# -----------------------------------------------------------------------------
# Listed paths
# -----------------------------------------------------------------------------
# A listed path is timed from the register or block input behind its input
# to the register or block output after its output. Ports left open in the
# joined top have no arrival or no required time, so a path whose far ends
# are not in this group is not found here.
proc unit_pins { instance } {
  set result [dict create]
  foreach pin [get_pins $instance/*] {
    set name [lindex [split [get_full_name $pin] /] end]
    regsub {\[[0-9]+\]$} $name {} name
    dict lappend result $name $pin
  }
  return $result
}

set instances [dict create]
foreach instance $::env(SAW_INSTANCES) {
  set cell [get_property [get_cells $instance] ref_name]
  dict set instances $cell $instance
  dict set pins $instance [unit_pins $instance]
}

set listed [open $::env(SAW_PATHS) r]
set summary [open $::env(SAW_OUT) w]
set details $::env(SAW_OUT).paths
file delete $details
set timed 0
foreach line [split [string trim [read $listed]] "\n"] {
  lassign $line unit input output
  if { ![dict exists $instances $unit] } {
    continue
  }
  set instance [dict get $instances $unit]
  set through [list -through [dict get $pins $instance $input] \
    -through [dict get $pins $instance $output]]
  set paths [find_timing_paths -path_delay max -sort_by_slack -group_path_count 1 {*}$through]
  if { [llength $paths] == 0 } {
    puts $summary "open $unit $input $output"
    continue
  }
  incr timed
  set path [lindex $paths 0]
  puts $summary [format "path %s %s %s slack %.0f ps from %s to %s" $unit $input $output \
    [get_property $path slack] [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
  sta::redirect_file_append_begin $details
  puts "path $unit $input $output"
  sta::report_path_end $path
  sta::redirect_file_end
}
close $listed

set paths [find_timing_paths -path_delay max -sort_by_slack -group_path_count 1]
if { [llength $paths] > 0 } {
  puts $summary [format "worst slack %.0f ps" [get_property [lindex $paths 0] slack]]
}
puts $summary "timed $timed"
close $summary
