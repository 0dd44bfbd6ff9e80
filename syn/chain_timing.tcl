# =============================================================================
# chain_timing.tcl : time paths that chain through two units
# =============================================================================
# Environment: SAW_LIBS (Liberty files), SAW_NETLISTS (unit netlists),
# SAW_CHAIN_TOP (joining top), SAW_INSTANCES (its unit instances), SAW_SDC,
# SAW_OUT (summary)
foreach lib $::env(SAW_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SAW_NETLISTS) {
  read_verilog $netlist
}
read_verilog $::env(SAW_CHAIN_TOP)
link_design saw_chain

# The unit SDC supplies the clock. Its port budgets fall on the clock and
# reset alone here, and the reset is not timed before placement.
source $::env(SAW_SDC)
set_false_path -from [get_ports i_rst_n]

# -----------------------------------------------------------------------------
# Chains
# -----------------------------------------------------------------------------
# A chain passes from an input to an output of one unit and then from an
# input to an output of another, between registers of the joined netlist. The
# worst chain is reported for every output port of the first unit.
proc output_ports { instance } {
  set result [dict create]
  foreach pin [get_pins $instance/o_*] {
    set name [lindex [split [get_full_name $pin] /] end]
    regsub {\[[0-9]+\]$} $name {} name
    dict lappend result $name $pin
  }
  return $result
}

set summary [open $::env(SAW_OUT) w]
set found 0
foreach first $::env(SAW_INSTANCES) {
  foreach second $::env(SAW_INSTANCES) {
    if { $first eq $second } {
      continue
    }
    dict for {port pins} [output_ports $first] {
      set through [list -through [get_pins $first/i_*] -through $pins \
        -through [get_pins $second/i_*] -through [get_pins $second/o_*]]
      set paths [find_timing_paths -path_delay max -sort_by_slack -group_path_count 1 {*}$through]
      if { [llength $paths] == 0 } {
        continue
      }
      incr found
      set path [lindex $paths 0]
      puts $summary [format "chain %s/%s %s slack %.0f ps from %s to %s" $first $port $second \
        [get_property $path slack] [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
      report_checks -path_delay max -digits 0 -fields {fanout cap slew} {*}$through \
        > $::env(SAW_OUT).$first.$port
    }
  }
}

set paths [find_timing_paths -path_delay max -sort_by_slack -group_path_count 1]
if { [llength $paths] > 0 } {
  puts $summary [format "worst slack %.0f ps" [get_property [lindex $paths 0] slack]]
}
puts $summary "chains $found"
close $summary
