# =============================================================================
# constraints.sdc : clock and port timing for every block
# =============================================================================

# ---- Clock -------------------------------------------------------------------
# The flow reads the period from a variable of exactly this name. ASAP7 times
# are in picoseconds, and 1706.67 ps is 585.9375 MHz.
set clk_period 1706.67

create_clock -name clk -period $clk_period [get_ports clk]

# ---- Port budgets ------------------------------------------------------------
# Neighbouring logic gets 30 % of the cycle on either side. The negative
# minimum output delay stands for a 20 ps hold time at the receiving flop.
set input_delay_max  [expr {0.30 * $clk_period}]
set input_delay_min  [expr {0.05 * $clk_period}]
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min -20.0

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk $data_outputs
set_output_delay -min $output_delay_min -clock clk $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# ---- Reset -------------------------------------------------------------------
# Reset nets stay unbuffered until placement, and a single unbuffered net to
# every control flop would hide the data paths. Recovery and removal at the
# asynchronous flop pins are therefore not timed, and reset release relies on
# the two-flop synchronizer. Layout reads this file too, so reset recovery
# must be checked there on its own.
set reset_ports [get_ports -quiet rst_n]
set reset_pins  [get_pins -quiet -hierarchical {*/RESETN */SETN}]

if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
if {[llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}
