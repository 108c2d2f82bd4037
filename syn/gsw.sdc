# ============================================================================
# gsw.sdc : timing constraints shared by every slice
# ============================================================================

# The ASAP7 libraries give time in picoseconds and load in femtofarads.

# ----------------------------------------------------------------------------
# Budgets
# ----------------------------------------------------------------------------
set clock_period       2222
set clock_uncertainty  50
set clock_hold_margin  10
set clock_slew         20

# A slice port faces a register in the neighbouring slice: its clock to
# output, or its setup, plus the wire and repeaters between the slices.
set input_delay_max    400
set input_delay_min    40
set output_delay_max   400
set output_delay_min   -10

set port_driver        BUFx2_ASAP7_75t_R
set port_load          4.0

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_transition $clock_slew [get_clocks clk_i]

# Ports are timed against a virtual copy of the clock. Once the tree is
# built, layout gives it the arrival of the clock at this unit's registers
# at each corner, because the register in the neighbouring unit sits behind
# the same tree.
create_clock -name clk_io -period $clock_period

set_clock_uncertainty -setup $clock_uncertainty [get_clocks {clk_i clk_io}]
set_clock_uncertainty -hold $clock_hold_margin [get_clocks {clk_i clk_io}]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# The reset comes from the synchronizer register in the top level, so it has
# the same budget as a data input.
set_input_delay -clock clk_io -max $input_delay_max [all_inputs -no_clocks]
set_input_delay -clock clk_io -min $input_delay_min [all_inputs -no_clocks]
set_output_delay -clock clk_io -max $output_delay_max [all_outputs]
set_output_delay -clock clk_io -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell $port_driver -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# Until placement the reset net is one unbuffered net that reaches every
# register. Synthesis and placement run with GSW_RESET_UNBUFFERED in the
# environment and leave its recovery and removal checks untimed, and layout
# takes the exception off again before clock tree synthesis. Every other
# reading of this file times both checks.
if {[info exists ::env(GSW_RESET_UNBUFFERED)]} {
  set_false_path -from [get_ports rst_ni] -to [all_registers -async_pins]
}
