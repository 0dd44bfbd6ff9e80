# =============================================================================
# constraint.sdc : 360 MHz clock and port budgets on ASAP7
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# ASAP7 libraries are in picoseconds and femtofarads. The period is 360 MHz
# written as a literal, because the flow reads it with sed for ABC.
set clk_period     2777.78
set clk_port_name i_clk

set clk_port [get_ports $clk_port_name]
create_clock -name core_clock -period $clk_period $clk_port
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 10 [get_clocks core_clock]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# A port is budgeted as if a neighbour's flop and a short wire sat behind it,
# which holds for every registered port. The combinational paths of the
# microarchitecture document (section 3.12) run on into the next unit, so
# make chain-timing times them across the joined netlists.
set in_max  [expr {$clk_period * 0.2}]
set in_min  20
set out_max [expr {$clk_period * 0.2}]
set out_min 0

# A neighbour's register sits on the same clock tree, so every port delay
# counts from the clock at a register of the unit. Before the tree is built
# the reference adds nothing. After it, the insertion delay of the tree shifts
# both ends of a port path alike instead of showing as a hold violation at
# every input and as a setup loss at every output.
set ref_pin [lindex [all_registers -clock_pins] 0]
set inputs  [all_inputs -no_clocks]

set_input_delay -max $in_max -clock core_clock -reference_pin $ref_pin $inputs
set_input_delay -min $in_min -clock core_clock -reference_pin $ref_pin $inputs
set_output_delay -max $out_max -clock core_clock -reference_pin $ref_pin [all_outputs]
set_output_delay -min $out_min -clock core_clock -reference_pin $ref_pin [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]
